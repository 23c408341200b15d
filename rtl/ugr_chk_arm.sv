module ugr_chk_arm (
    input logic clk,
    input logic rst_n,

    output logic armed
);

  // A synchronized reset that starts low never falls, so the flops keep their random initial
  // state until the first clock edge. The checks start after that edge, and the initial value
  // that holds them off exists in simulation only.
  /* verilator lint_off PROCASSINIT */
  logic edge_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) edge_seen <= 1'b1;

  assign armed = rst_n && edge_seen;

endmodule
