module ugr_llr_chk
  import ugr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sbuf_llr_rd_valid,
    input sbuf_rd_rsp_t sbuf_llr_rd_rsp,
    input logic         llr_bf_pair_valid,
    input hard_pair_t   llr_bf_pair,
    input logic         llr_bf_count_valid,

    input logic                            sbuf_llr_soft_rsp_valid,
    input logic     [COL_W+TAG_W+LINE_W:0] sbuf_llr_soft_rsp_fields,
    input logic                            llr_ms_col_valid,
    input logic     [COL_W+TAG_W+LINE_W:0] llr_ms_col_fields,
    input logic     [        2*LINE_W-1:0] sbuf_llr_soft_rsp_diff,
    input logic                            llr_cal_col_valid,
    input cal_col_t                        llr_cal_col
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

  localparam int unsigned COUNT_LATENCY = 5;
  localparam int unsigned SOFT_LATENCY = 1 + XOR_RD_LATENCY;

  ugr_llr_pair_passed :
  assert property (sbuf_llr_rd_valid |=> llr_bf_pair_valid && llr_bf_pair == $past(
      sbuf_llr_rd_rsp
  ));

  ugr_llr_pair_only_passed :
  assert property (llr_bf_pair_valid |-> $past(sbuf_llr_rd_valid));

  // the count of a page follows its last pair after a fixed number of cycles
  ugr_llr_count_after_last :
  assert property (llr_bf_pair_valid && llr_bf_pair.last |-> ##COUNT_LATENCY llr_bf_count_valid);

  ugr_llr_count_only_after_last :
  assert property (llr_bf_count_valid |-> $past(
      llr_bf_pair_valid && llr_bf_pair.last, COUNT_LATENCY
  ));

  // soft columns leave after the accumulator read, in order
  ugr_llr_col_passed :
  assert property (sbuf_llr_soft_rsp_valid |-> ##SOFT_LATENCY llr_ms_col_valid &&
      llr_ms_col_fields == $past(
      sbuf_llr_soft_rsp_fields, SOFT_LATENCY
  ));

  ugr_llr_col_only_passed :
  assert property (llr_ms_col_valid |-> $past(sbuf_llr_soft_rsp_valid, SOFT_LATENCY));

  // the calibration column leaves with the llr column and carries the whole response
  ugr_llr_cal_col_with_ms_col :
  assert property (llr_cal_col_valid == llr_ms_col_valid);

  ugr_llr_cal_col_passed :
  assert property (sbuf_llr_soft_rsp_valid |-> ##SOFT_LATENCY llr_cal_col_valid &&
      {llr_cal_col.tag, llr_cal_col.col, llr_cal_col.last, llr_cal_col.hard} == $past(
      sbuf_llr_soft_rsp_fields, SOFT_LATENCY
  ) && llr_cal_col.diff == $past(
      sbuf_llr_soft_rsp_diff, SOFT_LATENCY
  ));

endmodule

bind ugr_llr ugr_llr_chk u_ugr_llr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sbuf_llr_rd_valid(sbuf_llr_rd_valid),
    .sbuf_llr_rd_rsp(sbuf_llr_rd_rsp),
    .llr_bf_pair_valid(llr_bf_pair_valid),
    .llr_bf_pair(llr_bf_pair),
    .llr_bf_count_valid(llr_bf_count_valid),
    .sbuf_llr_soft_rsp_valid(sbuf_llr_soft_rsp_valid),
    .sbuf_llr_soft_rsp_fields({
      sbuf_llr_soft_rsp.tag, sbuf_llr_soft_rsp.col, sbuf_llr_soft_rsp.last, sbuf_llr_soft_rsp.hard
    }),
    .llr_ms_col_valid(llr_ms_col_valid),
    .llr_ms_col_fields({llr_ms_col.tag, llr_ms_col.col, llr_ms_col.last, llr_ms_col.hard}),
    .sbuf_llr_soft_rsp_diff(sbuf_llr_soft_rsp.diff),
    .llr_cal_col_valid(llr_cal_col_valid),
    .llr_cal_col(llr_cal_col)
);
