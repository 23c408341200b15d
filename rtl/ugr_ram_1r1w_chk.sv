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
  ugr_ram_1r1w_en_known :
  assert property (!$isunknown({rd_en, wr_en}));

  ugr_ram_1r1w_rd_addr_known :
  assert property (rd_en |-> !$isunknown(rd_addr));

  ugr_ram_1r1w_wr_addr_known :
  assert property (wr_en |-> !$isunknown(wr_addr));

  ugr_ram_1r1w_rd_addr_range :
  assert property (rd_en |-> 32'(rd_addr) < DEPTH);

  ugr_ram_1r1w_wr_addr_range :
  assert property (wr_en |-> 32'(wr_addr) < DEPTH);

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
