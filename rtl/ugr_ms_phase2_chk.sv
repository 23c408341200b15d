module ugr_ms_phase2_chk
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               dec_phase2_start,
    input logic                               dec_phase2_flush,
    input logic                               phase1_summary_valid,
    input logic                               phase2_issue_layer_done,
    input logic                               pop,
    input logic [$clog2(SUMMARY_DEPTH+1)-1:0] summary_count_q,
    input logic                               verdict_valid_q,
    input logic [              MS_ITER_W-1:0] verdict_iter_q,
    input logic                               q_head_valid
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!armed);
  default clocking @(posedge clk);
  endclocking

  logic [MS_ITER_W-1:0] verdict_next_q;

  // summary room and order
  ugr_ms_phase2_summary_room :
  assert property (phase1_summary_valid && !dec_phase2_flush |-> summary_count_q < ($clog2(
      SUMMARY_DEPTH + 1
  ))'(SUMMARY_DEPTH) || phase2_issue_layer_done);

  ugr_ms_phase2_pop_summary :
  assert property (pop |-> q_head_valid && summary_count_q != '0);

  // one verdict per iteration, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_next_q <= '0;
    end else if (dec_phase2_start || verdict_valid_q) begin
      verdict_next_q <= dec_phase2_start ? '0 : verdict_iter_q + 1'b1;
    end
  end

  ugr_ms_phase2_verdict_order :
  assert property (verdict_valid_q |-> verdict_iter_q == verdict_next_q);

endmodule

bind ugr_ms_phase2 ugr_ms_phase2_chk u_ms_phase2_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dec_phase2_start       (dec_phase2_start),
    .dec_phase2_flush       (dec_phase2_flush),
    .phase1_summary_valid   (phase1_summary_valid),
    .phase2_issue_layer_done(phase2_issue_layer_done),
    .pop                    (pop),
    .summary_count_q        (summary_count_q),
    .verdict_valid_q        (verdict_valid_q),
    .verdict_iter_q         (verdict_iter_q),
    .q_head_valid           (q_head_valid)
);
