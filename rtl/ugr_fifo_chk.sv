module ugr_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               flush,
    input logic               push,
    input logic               pop,
    input logic               head_valid,
    input logic [  WIDTH-1:0] head_data,
    input logic [COUNT_W-1:0] count_q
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

  // occupancy
  ugr_fifo_no_overflow :
  assert property (push |-> 32'(count_q) < DEPTH || pop);

  ugr_fifo_no_underflow :
  assert property (pop |-> head_valid);

  ugr_fifo_count_range :
  assert property (32'(count_q) <= DEPTH);

  ugr_fifo_head_held :
  assert property (head_valid && !pop && !flush |=> head_valid && $stable(head_data));

endmodule

bind ugr_fifo ugr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count_q   (count_q)
);
