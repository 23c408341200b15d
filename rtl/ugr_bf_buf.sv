module ugr_bf_buf
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
(
    input logic clk,

    // read page and load syndrome
    input  logic                 y_en,
    input  logic                 y_we,
    input  logic  [Y_ADDR_W-1:0] y_addr,
    input  line_t [         1:0] y_wr_data,
    output line_t [         1:0] y_rd_data,

    // decisions
    input  logic                      d_rd_en,
    input  logic       [D_ADDR_W-1:0] d_rd_addr,
    output diff_pair_t                d_rd_data,
    input  logic                      d_wr_en,
    input  logic       [D_ADDR_W-1:0] d_wr_addr,
    input  diff_pair_t                d_wr_data
);

  // even and odd columns in separate macros
  for (genvar h = 0; h < 2; h++) begin : g_half
    ugr_ram_sp #(
        .WIDTH(LIFT),
        .DEPTH(Y_DEPTH)
    ) u_y_ram (
        .clk  (clk),
        .en   (y_en),
        .we   (y_we),
        .addr (y_addr),
        .wdata(y_wr_data[h]),
        .rdata(y_rd_data[h])
    );

    ugr_ram_1r1w #(
        .WIDTH($bits(diff_word_t)),
        .DEPTH(D_DEPTH)
    ) u_d_ram (
        .clk    (clk),
        .rd_en  (d_rd_en),
        .rd_addr(d_rd_addr),
        .rd_data(d_rd_data[h]),
        .wr_en  (d_wr_en),
        .wr_addr(d_wr_addr),
        .wr_data(d_wr_data[h])
    );
  end

endmodule
