module ugr_ram_1r1w_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data
);

  // The wrappers have no reset. A synchronized reset that starts low never falls, so the unit
  // around the ram keeps its random initial state until the first clock edge. The checks start
  // at the second edge, and the initial value that arms them exists in simulation only.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) armed <= 1'b1;

  ugr_ram_1r1w_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({rd_en, wr_en}));

  ugr_ram_1r1w_rd_addr_known :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> !$isunknown(rd_addr));

  ugr_ram_1r1w_wr_addr_known :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> !$isunknown(wr_addr));

  ugr_ram_1r1w_rd_addr_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> 32'(rd_addr) < DEPTH);

  ugr_ram_1r1w_wr_addr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> 32'(wr_addr) < DEPTH);

  logic unused;
  assign unused = ^{rd_data, wr_data};

endmodule

bind ugr_ram_1r1w ugr_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ugr_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
