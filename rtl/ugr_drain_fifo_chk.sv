module ugr_drain_fifo_chk
  import ugr_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH   = 2,
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         drain_fifo_push_valid,
    input logic                         fifo_drain_room,
    input logic                         fifo_verify_dec_valid,
    input dec_pair_t                    fifo_verify_dec,
    input logic                         verify_fifo_dec_ready,
    input logic      [FIFO_COUNT_W-1:0] count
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

  ugr_drain_fifo_dec_held :
  assert property (fifo_verify_dec_valid && !verify_fifo_dec_ready |=> fifo_verify_dec_valid &&
      $stable(
      fifo_verify_dec
  ));

  // a landing read always has its reserved entry
  ugr_drain_fifo_push_has_entry :
  assert property (drain_fifo_push_valid |-> 32'(count) < FIFO_DEPTH);

  ugr_drain_fifo_room_reserves :
  assert property (fifo_drain_room |-> 32'(count) + 32'(drain_fifo_push_valid) < FIFO_DEPTH ||
      fifo_verify_dec_valid && verify_fifo_dec_ready);

endmodule

bind ugr_drain_fifo ugr_drain_fifo_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_drain_fifo_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .drain_fifo_push_valid(drain_fifo_push_valid),
    .fifo_drain_room      (fifo_drain_room),
    .fifo_verify_dec_valid(fifo_verify_dec_valid),
    .fifo_verify_dec      (fifo_verify_dec),
    .verify_fifo_dec_ready(verify_fifo_dec_ready),
    .count                (count)
);
