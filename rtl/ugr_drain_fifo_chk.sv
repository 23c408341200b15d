module ugr_drain_fifo_chk
  import ugr_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                 drain_fifo_push_valid,
    input logic                                 fifo_verify_dec_valid,
    input dec_pair_t                            fifo_verify_dec,
    input logic                                 verify_fifo_dec_ready,
    input logic      [  $clog2(FIFO_DEPTH)-1:0] head_q,
    input logic      [  $clog2(FIFO_DEPTH)-1:0] tail_q,
    input logic      [$clog2(FIFO_DEPTH+1)-1:0] count_q
);

  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_verify_dec_valid && !verify_fifo_dec_ready |=> fifo_verify_dec_valid && $stable(
      fifo_verify_dec
  ));

  // a landing read always has its reserved entry
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_fifo_push_valid |-> 32'(count_q) < FIFO_DEPTH);

  a_count_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count_q) <= FIFO_DEPTH && tail_q == head_q + FIFO_PTR_W'(count_q));

endmodule

bind ugr_drain_fifo ugr_drain_fifo_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_drain_fifo_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .drain_fifo_push_valid(drain_fifo_push_valid),
    .fifo_verify_dec_valid(fifo_verify_dec_valid),
    .fifo_verify_dec      (fifo_verify_dec),
    .verify_fifo_dec_ready(verify_fifo_dec_ready),
    .head_q               (head_q),
    .tail_q               (tail_q),
    .count_q              (count_q)
);
