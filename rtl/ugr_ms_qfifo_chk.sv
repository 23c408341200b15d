module ugr_ms_qfifo_chk
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 wr_valid,
    input logic                 rd_en,
    input logic                 pop,
    input logic                 shown_q,
    input logic [Q_COUNT_W-1:0] stored_q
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

  ugr_ms_qfifo_no_overflow :
  assert property (wr_valid && !flush |-> stored_q < Q_COUNT_W'(Q_DEPTH) || rd_en);

  ugr_ms_qfifo_pop_shown :
  assert property (pop |-> shown_q);

endmodule

bind ugr_ms_qfifo ugr_ms_qfifo_chk u_ms_qfifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .wr_valid(wr_valid),
    .rd_en   (rd_en),
    .pop     (pop),
    .shown_q (shown_q),
    .stored_q(stored_q)
);
