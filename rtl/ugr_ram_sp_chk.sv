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

  // the wrappers have no reset, so only the first edge arms the checks
  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(1'b1),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // access checks
  ugr_ram_sp_en_known :
  assert property (!$isunknown(en));

  ugr_ram_sp_access_known :
  assert property (en |-> !$isunknown({we, addr}));

  ugr_ram_sp_addr_range :
  assert property (en |-> 32'(addr) < DEPTH);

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
