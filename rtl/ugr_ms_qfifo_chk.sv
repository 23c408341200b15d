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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !flush |-> stored_q < Q_COUNT_W'(Q_DEPTH) || rd_en);

  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> shown_q);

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
