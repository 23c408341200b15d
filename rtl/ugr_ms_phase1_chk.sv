module ugr_ms_phase1_chk
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [MS_OFFSET_W-1:0]           dec_phase1_offset,
    input logic                                    valid_s3,
    input message_t    [            1:0][LIFT-1:0] old_s3_q,
    input logic                                    phase1_summary_valid,
    input check_word_t                             phase1_summary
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

  int   message_max;
  logic message_over;
  logic minima_swapped;

  // old messages stay within the cap less the offset
  always_comb begin
    message_max  = (int'(dec_phase1_offset) < MAG_MAX) ? MAG_MAX - int'(dec_phase1_offset) : 0;
    message_over = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        if (int'(old_s3_q[h][l]) > message_max || int'(old_s3_q[h][l]) < -message_max) begin
          message_over = 1'b1;
        end
      end
    end
  end

  ugr_ms_phase1_message_cap :
  assert property (valid_s3 |-> !message_over);

  // every summary keeps min1 at or below min2
  always_comb begin
    minima_swapped = 1'b0;
    for (int unsigned l = 0; l < LIFT; l++) begin
      if (phase1_summary[l].min1 > phase1_summary[l].min2) minima_swapped = 1'b1;
    end
  end

  ugr_ms_phase1_summary_order :
  assert property (phase1_summary_valid |-> !minima_swapped);

endmodule

bind ugr_ms_phase1 ugr_ms_phase1_chk u_ms_phase1_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dec_phase1_offset   (dec_phase1_offset),
    .valid_s3            (valid_q[3]),
    .old_s3_q            (old_s3_q),
    .phase1_summary_valid(phase1_summary_valid),
    .phase1_summary      (phase1_summary)
);
