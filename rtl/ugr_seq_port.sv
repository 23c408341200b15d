module ugr_seq_port
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // flush of the channel
    input  logic flush_now,
    input  logic flush_marker,
    output logic flush_done,
    output logic synced,

    // reads from the issue pipeline
    input  logic    read_load_valid,
    input  rd_req_t read_load,
    output logic    port_free,

    // read port
    output logic    rd_valid,
    input  logic    rd_ready,
    output rd_req_t rd_data,

    // accepted reads
    output logic read_accept_valid,
    output tag_t read_accept_tag,
    output logic read_accept_flushed,

    // cancels
    input  logic     cancel_load_valid,
    input  read_id_t cancel_load_id,
    output logic     cancel_free,
    output logic     rd_cancel_valid,
    input  logic     rd_cancel_ready,
    output read_id_t rd_cancel_id,
    output logic     cancel_accept_valid,
    output read_id_t cancel_accept_id
);

  localparam int unsigned FLUSH_COUNT_W = 3;

  logic                         rd_valid_q;
  rd_req_t                      rd_data_q;
  logic                         rd_fire;
  logic                         read_fire;
  logic                         flush_fire;
  logic                         flush_load;
  logic                         rd_en;
  logic                         port_flushed_q;
  logic                         port_flushed_en;
  logic     [FLUSH_COUNT_W-1:0] owed_q;
  logic                         owed_en;
  logic     [FLUSH_COUNT_W-1:0] waiting_q;
  logic                         waiting_en;
  logic                         synced_q;
  logic                         synced_en;
  logic                         flush_done_q;
  logic                         cancel_valid_q;
  read_id_t                     cancel_id_q;
  logic                         cancel_fire;
  logic                         cancel_en;

  assign rd_fire    = rd_valid_q && rd_ready;
  assign read_fire  = rd_fire && rd_data_q.cmd == RD_READ;
  assign flush_fire = rd_fire && rd_data_q.cmd == RD_FLUSH;

  // a flush request waits behind a read already at the port
  assign flush_load = !rd_valid_q && owed_q != '0;
  assign rd_en      = rd_fire || read_load_valid || flush_load;
  assign port_free  = !rd_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_data_q  <= '0;
    end else if (rd_en) begin
      rd_valid_q <= read_load_valid || flush_load;
      if (read_load_valid) begin
        rd_data_q <= read_load;
      end else if (flush_load) begin
        rd_data_q     <= '0;
        rd_data_q.cmd <= RD_FLUSH;
      end
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_data = rd_data_q;

  // A read still waiting at the port when the channel is flushed goes out ahead of the flush,
  // so it is failed as soon as the sequencer takes it.
  assign port_flushed_en = read_fire || (flush_now && rd_valid_q && rd_data_q.cmd == RD_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_flushed_q <= 1'b0;
    end else if (port_flushed_en) begin
      port_flushed_q <= !read_fire;
    end
  end

  assign read_accept_valid   = read_fire;
  assign read_accept_tag     = rd_data_q.id.tag;
  assign read_accept_flushed = port_flushed_q || flush_now;

  // flush requests still to send and markers still to come
  assign owed_en             = flush_now || flush_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (owed_en) begin
      owed_q <= owed_q + FLUSH_COUNT_W'(flush_now) - FLUSH_COUNT_W'(flush_fire);
    end
  end

  assign waiting_en = flush_now || flush_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (waiting_en) begin
      waiting_q <= waiting_q + FLUSH_COUNT_W'(flush_now) - FLUSH_COUNT_W'(flush_marker);
    end
  end

  assign synced_en = flush_now || (flush_marker && waiting_q == FLUSH_COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q <= 1'b0;
    end else if (synced_en) begin
      synced_q <= !flush_now;
    end
  end

  assign synced = synced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else if (flush_marker || flush_done_q) begin
      flush_done_q <= flush_marker;
    end
  end

  assign flush_done  = flush_done_q;

  // cancel port
  assign cancel_fire = cancel_valid_q && rd_cancel_ready;
  assign cancel_en   = cancel_fire || cancel_load_valid;
  assign cancel_free = !cancel_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
      cancel_id_q    <= '0;
    end else if (cancel_en) begin
      cancel_valid_q <= cancel_load_valid;
      if (cancel_load_valid) begin
        cancel_id_q <= cancel_load_id;
      end
    end
  end

  assign rd_cancel_valid     = cancel_valid_q;
  assign rd_cancel_id        = cancel_id_q;
  assign cancel_accept_valid = cancel_fire;
  assign cancel_accept_id    = cancel_id_q;

endmodule
