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

  ugr_ram_1r1w_en_known :
  assert property (@(posedge clk) !$isunknown({rd_en, wr_en}));

  ugr_ram_1r1w_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

  ugr_ram_1r1w_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  ugr_ram_1r1w_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH);

  ugr_ram_1r1w_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH);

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
