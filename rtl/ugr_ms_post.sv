module ugr_ms_post
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,

    // posterior banks, even columns in bank 0 and odd columns in bank 1
    input  logic       [1:0] rd_en,
    input  bank_addr_t [1:0] rd_addr,
    output post_word_t [1:0] rd_data,
    input  logic       [1:0] wr_en,
    input  bank_addr_t [1:0] wr_addr,
    input  post_word_t [1:0] wr_data,

    // rotation at which each column was last written
    input  bank_addr_t [1:0]              frame_rd_addr,
    output logic       [1:0][SHIFT_W-1:0] frame_rd_value,
    input  logic       [1:0]              frame_wr_en,
    input  bank_addr_t [1:0]              frame_wr_addr,
    input  logic       [1:0][SHIFT_W-1:0] frame_wr_value
);

  logic [SHIFT_W-1:0] frame_q[2][BANK_DEPTH_MS];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ugr_ram_1r1w #(
        .WIDTH($bits(post_word_t)),
        .DEPTH(BANK_DEPTH_MS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en[b]),
        .rd_addr(rd_addr[b]),
        .rd_data(rd_data[b]),
        .wr_en  (wr_en[b]),
        .wr_addr(wr_addr[b]),
        .wr_data(wr_data[b])
    );

    always_ff @(posedge clk) begin
      if (frame_wr_en[b]) begin
        frame_q[b][frame_wr_addr[b]] <= frame_wr_value[b];
      end
    end

    assign frame_rd_value[b] = frame_q[b][frame_rd_addr[b]];
  end

endmodule
