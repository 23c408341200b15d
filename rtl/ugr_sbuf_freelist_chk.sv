module ugr_sbuf_freelist_chk
  import ugr_pkg::*;
#(
    parameter int unsigned WORD_IDS     = 6,
    parameter int unsigned WORD_COUNT_W = 8,
    parameter int unsigned ID_COUNT_W   = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                    init_done,
    input logic                    pop_valid,
    input logic                    pop,
    input logic                    push,
    input logic [WORD_COUNT_W-1:0] words,
    input logic [  ID_COUNT_W-1:0] out_count,
    input logic [  ID_COUNT_W-1:0] in_count,
    input logic                    refill_inflight
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // one bit of headroom, so that an overcount cannot wrap to the expected value
  localparam int unsigned COUNT_W = $clog2(NUM_SEGS + 1) + 1;

  logic [COUNT_W-1:0] expected;
  logic [COUNT_W-1:0] stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= COUNT_W'(NUM_SEGS);
    end else if (pop || push) begin
      expected <= expected + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign stored = COUNT_W'(words) * COUNT_W'(WORD_IDS) + COUNT_W'(out_count) +
      COUNT_W'(in_count) + (refill_inflight ? COUNT_W'(WORD_IDS) : '0);

  // no id is lost or made up between the word RAM and the two stages
  ugr_sbuf_freelist_count :
  assert property (init_done |-> stored == expected);

  ugr_sbuf_freelist_pop_valid :
  assert property (pop |-> pop_valid && init_done);

  ugr_sbuf_freelist_no_overflow :
  assert property (push |-> expected < COUNT_W'(NUM_SEGS));

  ugr_sbuf_freelist_stage_range :
  assert property (32'(out_count) <= WORD_IDS && 32'(in_count) <= WORD_IDS);

endmodule

bind ugr_sbuf_freelist ugr_sbuf_freelist_chk #(
    .WORD_IDS    (WORD_IDS),
    .WORD_COUNT_W(WORD_COUNT_W),
    .ID_COUNT_W  (ID_COUNT_W)
) u_ugr_sbuf_freelist_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .pop_valid      (pop_valid),
    .pop            (pop),
    .push           (push),
    .words          (words_q),
    .out_count      (out_count_q),
    .in_count       (in_count_q),
    .refill_inflight(refill_inflight_q)
);
