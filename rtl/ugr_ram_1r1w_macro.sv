module ugr_ram_1r1w_macro #(
    parameter int unsigned MACRO_DEPTH = 64,
    parameter int unsigned MACRO_WIDTH = 64
) (
    input  logic                           clk,
    input  logic                           rd_en,
    input  logic [$clog2(MACRO_DEPTH)-1:0] rd_addr,
    output logic [        MACRO_WIDTH-1:0] rd_data,
    input  logic                           wr_en,
    input  logic [$clog2(MACRO_DEPTH)-1:0] wr_addr,
    input  logic [        MACRO_WIDTH-1:0] wr_data
);

  // every bit of a word is written, so the mask is tied high
  localparam logic [MACRO_WIDTH-1:0] WRITE_MASK = '1;

  if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_regfile (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (WRITE_MASK)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_regfile (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (WRITE_MASK)
    );
  end else if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_regfile (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (WRITE_MASK)
    );
  end else begin : g_no_macro
    $error("no 1R1W macro of %0d x %0d bits", MACRO_DEPTH, MACRO_WIDTH);
  end

endmodule
