module ugr_ram_sp_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata
);

  // The wrappers have no reset. A synchronized reset that starts low never falls, so the unit
  // around the ram keeps its random initial state until the first clock edge. The checks start
  // at the second edge, and the initial value that arms them exists in simulation only.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) armed <= 1'b1;

  ugr_ram_sp_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(en));

  ugr_ram_sp_access_known :
  assert property (@(posedge clk) disable iff (!armed) en |-> !$isunknown({we, addr}));

  ugr_ram_sp_addr_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> 32'(addr) < DEPTH);

  logic unused;
  assign unused = ^{wdata, rdata};

endmodule

bind ugr_ram_sp ugr_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ugr_ram_sp_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
