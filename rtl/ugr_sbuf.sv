module ugr_sbuf
  import ugr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic top_init_done,
    output logic sbuf_init_done,

    // sense ports
    input  logic        [NUM_CHANS-1:0]                   sense_tvalid,
    output logic        [NUM_CHANS-1:0]                   sense_tready,
    input  logic        [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata,
    input  read_id_t    [NUM_CHANS-1:0]                   sense_tid,
    input  sense_user_t [NUM_CHANS-1:0]                   sense_tuser,
    input  logic        [NUM_CHANS-1:0]                   sense_tlast,

    // reservation
    output logic          [SEG_COUNT_W-1:0] sbuf_intake_free_segs,
    input  logic                            intake_sbuf_reserve_valid,
    input  sbuf_reserve_t                   intake_sbuf_reserve,
    input  tag_vec_t                        intake_abort_vec,

    // reads issued, read ends, flush and release
    input  logic                       seq_sbuf_read_valid,
    input  sbuf_read_t                 seq_sbuf_read,
    input  logic       [NUM_CHANS-1:0] seq_sbuf_flush,
    output logic       [NUM_CHANS-1:0] sbuf_seq_read_end_valid,
    output read_end_t  [NUM_CHANS-1:0] sbuf_seq_read_end,
    output logic       [NUM_CHANS-1:0] sbuf_seq_flush_done,
    input  logic                       seq_sbuf_release_valid,
    input  tag_t                       seq_sbuf_release_tag,
    output tag_vec_t                   sbuf_seq_plane_ready,

    // hard plane reads for the ugr_bf load engine, returned through ugr_llr
    input  logic         bf_sbuf_rd_valid,
    input  sbuf_rd_req_t bf_sbuf_rd_req,
    output logic         sbuf_bf_rd_ready,
    output logic         sbuf_llr_rd_valid,
    output sbuf_rd_rsp_t sbuf_llr_rd_rsp,

    // error events
    output logic [NUM_CHANS-1:0] sbuf_regs_stale,
    output logic [NUM_CHANS-1:0] sbuf_regs_malformed
);

  localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W;
  localparam int unsigned BANK_W = $clog2(GEN_BANKS + SOFT_BANKS);
  localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH);

  // segments
  logic                                   segs_init_done;
  tag_t                                   drain_tag;
  logic                                   drain_busy;
  logic  [ NUM_CHANS-1:0]                 row_req;
  tag_t  [ NUM_CHANS-1:0]                 row_tag;
  logic  [ NUM_CHANS-1:0]                 row_gnt;
  logic  [     MAP_W-1:0]                 row_data;
  logic                                   map_rd_en;
  tag_t                                   map_rd_tag;
  logic  [     MAP_W-1:0]                 map_rd_data;

  // sense ports
  logic  [ NUM_CHANS-1:0]                 port_read_valid;
  logic  [ NUM_CHANS-1:0]                 line_req;
  logic  [ NUM_CHANS-1:0][    BANK_W-1:0] line_bank;
  logic  [ NUM_CHANS-1:0][ROW_ADDR_W-1:0] line_row;
  tag_t  [ NUM_CHANS-1:0]                 line_tag;
  line_t [ NUM_CHANS-1:0]                 line_data;
  logic  [ NUM_CHANS-1:0]                 lane_gnt;
  logic  [ NUM_CHANS-1:0]                 port_drain_busy;

  // write lane
  logic  [    CHAN_W-1:0]                 lane_priority;
  logic                                   write_valid;
  chan_t                                  write_port;
  logic  [    BANK_W-1:0]                 write_bank;
  logic  [ROW_ADDR_W-1:0]                 write_row;
  tag_t                                   write_tag;
  line_t                                  write_data;

  // banks
  logic  [ GEN_BANKS-1:0]                 bank_write_en;
  logic  [ GEN_BANKS-1:0]                 rd_bank_en;
  logic  [ROW_ADDR_W-1:0]                 rd_bank_row;
  line_t [ GEN_BANKS-1:0]                 bank_rdata;

  assign sbuf_init_done = segs_init_done;

  ugr_sbuf_segs u_segs (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (segs_init_done),
      .free_segs    (sbuf_intake_free_segs),
      .reserve_valid(intake_sbuf_reserve_valid),
      .reserve      (intake_sbuf_reserve),
      .release_valid(seq_sbuf_release_valid),
      .release_tag  (seq_sbuf_release_tag),
      .drain_tag    (drain_tag),
      .drain_busy   (drain_busy),
      .row_req      (row_req),
      .row_tag      (row_tag),
      .row_gnt      (row_gnt),
      .row_data     (row_data),
      .map_rd_en    (map_rd_en),
      .map_rd_tag   (map_rd_tag),
      .map_rd_data  (map_rd_data),
      .plane_ready  (sbuf_seq_plane_ready)
  );

  // sense ports
  for (genvar port = 0; port < NUM_CHANS; port++) begin : g_port
    assign port_read_valid[port] = seq_sbuf_read_valid && seq_sbuf_read.chan == CHAN_W'(port);

    ugr_sbuf_port u_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .top_init_done (top_init_done),
        .sense_tvalid  (sense_tvalid[port]),
        .sense_tready  (sense_tready[port]),
        .sense_tdata   (sense_tdata[port]),
        .sense_tid     (sense_tid[port]),
        .sense_tuser   (sense_tuser[port]),
        .sense_tlast   (sense_tlast[port]),
        .read_valid    (port_read_valid[port]),
        .read_id       (seq_sbuf_read.id),
        .read_strobes  (seq_sbuf_read.strobes),
        .read_cols     (seq_sbuf_read.cols),
        .read_to_soft  (seq_sbuf_read.to_soft),
        .flush         (seq_sbuf_flush[port]),
        .abort_vec     (intake_abort_vec),
        .row_req       (row_req[port]),
        .row_tag       (row_tag[port]),
        .row_gnt       (row_gnt[port]),
        .row_data      (row_data),
        .line_req      (line_req[port]),
        .line_bank     (line_bank[port]),
        .line_row      (line_row[port]),
        .line_tag      (line_tag[port]),
        .lane_gnt      (lane_gnt[port]),
        .line_data     (line_data[port]),
        .drain_tag     (drain_tag),
        .drain_busy    (port_drain_busy[port]),
        .read_end_valid(sbuf_seq_read_end_valid[port]),
        .read_end      (sbuf_seq_read_end[port]),
        .flush_done    (sbuf_seq_flush_done[port]),
        .stale         (sbuf_regs_stale[port]),
        .malformed     (sbuf_regs_malformed[port])
    );
  end

  assign drain_busy = port_drain_busy != '0 || (write_valid && write_tag == drain_tag);

  // Sense input peaks at one line per cycle over the four ports, so a single write lane,
  // shared round-robin, keeps up and every bank takes its write data from the same bus.
  always_comb begin
    lane_gnt = '0;
    for (int step = NUM_CHANS - 1; step >= 0; step--) begin
      chan_t port;
      port = lane_priority + CHAN_W'(step);
      if (line_req[port]) begin
        lane_gnt = '0;
        lane_gnt[port] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_priority <= '0;
    end else if (lane_gnt != '0) begin
      for (int port = 0; port < NUM_CHANS; port++) begin
        if (lane_gnt[port]) begin
          lane_priority <= CHAN_W'(port + 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_port  <= '0;
      write_bank  <= '0;
      write_row   <= '0;
      write_tag   <= '0;
    end else if (lane_gnt != '0 || write_valid) begin
      write_valid <= lane_gnt != '0;
      for (int port = 0; port < NUM_CHANS; port++) begin
        if (lane_gnt[port]) begin
          write_port <= CHAN_W'(port);
          write_bank <= line_bank[port];
          write_row  <= line_row[port];
          write_tag  <= line_tag[port];
        end
      end
    end
  end

  assign write_data = line_data[write_port];

  // general banks
  for (genvar bank = 0; bank < GEN_BANKS; bank++) begin : g_bank
    assign bank_write_en[bank] = write_valid && write_bank == BANK_W'(bank);

    ugr_ram_sp #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_write_en[bank] || rd_bank_en[bank]),
        .we   (bank_write_en[bank]),
        .addr (bank_write_en[bank] ? write_row : rd_bank_row),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  // hard plane reads
  ugr_sbuf_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .bf_sbuf_rd_valid (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req   (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready (sbuf_bf_rd_ready),
      .map_rd_en        (map_rd_en),
      .map_rd_tag       (map_rd_tag),
      .map_rd_data      (map_rd_data),
      .write_valid      (write_valid),
      .write_bank_pair  (write_bank[BANK_W-1:1]),
      .bank_rd_en       (rd_bank_en),
      .bank_rd_row      (rd_bank_row),
      .bank_rd_data     (bank_rdata),
      .sbuf_llr_rd_valid(sbuf_llr_rd_valid),
      .sbuf_llr_rd_rsp  (sbuf_llr_rd_rsp)
  );

endmodule
