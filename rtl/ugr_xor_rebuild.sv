module ugr_xor_rebuild
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         seq_xor_rebuild_valid,
    input  rebuild_req_t seq_xor_rebuild,
    output logic         xor_seq_rebuild_ready,

    // slot view
    input logic [STRIPES-1:0]            slot_sealed,
    input logic [STRIPES-1:0][COL_W-1:0] slot_cols,

    // accumulator reads, data one cycle after the enable
    output logic                       rebuild_rd_en,
    output stripe_slot_t               rebuild_rd_slot,
    output pair_t                      rebuild_rd_pair,
    output logic                       rebuild_rd_odd,
    input  pair_data_t   [STRIPES-1:0] ram_rebuild_data,

    output logic      xor_verify_dec_valid,
    output dec_pair_t xor_verify_dec,
    input  logic      verify_xor_dec_ready
);

  localparam int unsigned QUEUE_DEPTH = STRIPES;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        last;
    pair_data_t  data;
  } out_entry_t;

  // pending requests
  logic                             queue_push;
  logic                             queue_head_valid;
  rebuild_req_t                     queue_head;
  logic                             queue_pop;
  logic         [QUEUE_COUNT_W-1:0] queue_count;

  assign xor_seq_rebuild_ready = (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
      slot_sealed[seq_xor_rebuild.stripe];
  assign queue_push = seq_xor_rebuild_valid && xor_seq_rebuild_ready;

  ugr_fifo #(
      .WIDTH($bits(rebuild_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (queue_push),
      .push_data (seq_xor_rebuild),
      .head_valid(queue_head_valid),
      .head_data (queue_head),
      .pop       (queue_pop),
      .count     (queue_count)
  );

  // stream in progress
  logic                     busy_q;
  rebuild_req_t             req_q;
  pair_t                    last_pair_q;
  logic                     cols_odd_q;
  pair_t                    rd_pair_q;
  logic                     rd_done_q;
  logic                     out_room;
  logic                     rd_issue;
  logic                     done;
  logic         [COL_W-1:0] start_cols;

  assign queue_pop  = queue_head_valid && !busy_q;
  assign start_cols = slot_cols[queue_head.stripe];
  assign rd_issue   = busy_q && !rd_done_q && out_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (queue_pop || done) begin
      busy_q <= queue_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= '0;
      last_pair_q <= '0;
      cols_odd_q  <= 1'b0;
    end else if (queue_pop) begin
      req_q       <= queue_head;
      last_pair_q <= pair_t'((start_cols - 1'b1) >> 1);
      cols_odd_q  <= start_cols[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pair_q <= '0;
      rd_done_q <= 1'b0;
    end else if (queue_pop) begin
      rd_pair_q <= '0;
      rd_done_q <= 1'b0;
    end else if (rd_issue) begin
      rd_pair_q <= rd_pair_q + 1'b1;
      rd_done_q <= (rd_pair_q == last_pair_q);
    end
  end

  assign rebuild_rd_en   = rd_issue;
  assign rebuild_rd_slot = req_q.stripe;
  assign rebuild_rd_pair = rd_pair_q;
  assign rebuild_rd_odd  = !(cols_odd_q && (rd_pair_q == last_pair_q));

  // landing
  logic        land_valid_q;
  pair_t       land_pair_q;
  pair_valid_t land_cols_valid_q;
  logic        land_last_q;
  out_entry_t  land_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else if (land_valid_q || rd_issue) begin
      land_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_pair_q       <= '0;
      land_cols_valid_q <= '0;
      land_last_q       <= 1'b0;
    end else if (rd_issue) begin
      land_pair_q       <= rd_pair_q;
      land_cols_valid_q <= {rebuild_rd_odd, 1'b1};
      land_last_q       <= (rd_pair_q == last_pair_q);
    end
  end

  // an odd column past C is not read, so its word is sent as zero
  always_comb begin
    land_entry.pair = land_pair_q;
    land_entry.cols_valid = land_cols_valid_q;
    land_entry.last = land_last_q;
    land_entry.data[0] = ram_rebuild_data[req_q.stripe][0];
    land_entry.data[1] = land_cols_valid_q[1] ? ram_rebuild_data[req_q.stripe][1] : '0;
  end

  // output
  logic                         out_head_valid;
  out_entry_t                   out_head;
  logic                         out_pop;
  logic       [OUT_COUNT_W-1:0] out_count;
  logic       [  OUT_COUNT_W:0] out_reserved;

  assign out_pop = out_head_valid && verify_xor_dec_ready;
  assign out_reserved = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(land_valid_q) -
      (OUT_COUNT_W + 1)'(out_pop);
  assign out_room = out_reserved < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign done = out_pop && out_head.last;

  ugr_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (land_valid_q),
      .push_data (land_entry),
      .head_valid(out_head_valid),
      .head_data (out_head),
      .pop       (out_pop),
      .count     (out_count)
  );

  assign xor_verify_dec_valid = out_head_valid;

  always_comb begin
    xor_verify_dec.tag = req_q.tag;
    xor_verify_dec.slot = req_q.slot;
    xor_verify_dec.age = req_q.age;
    xor_verify_dec.stripe = '0;
    xor_verify_dec.converged = 1'b1;
    xor_verify_dec.pair = out_head.pair;
    xor_verify_dec.cols_valid = out_head.cols_valid;
    xor_verify_dec.last = out_head.last;
    xor_verify_dec.data = out_head.data;
  end

endmodule
