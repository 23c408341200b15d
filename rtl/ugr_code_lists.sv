module ugr_code_lists
  import ugr_pkg::*;
#(
    parameter int unsigned READERS = BF_ENGINES + 2
) (
    input logic clk,
    input logic rst_n,

    // compile writes, one pair to every copy
    input logic                                         wr_en,
    input logic       [$clog2(NUM_SLOTS*PAIRS_MAX)-1:0] wr_addr,
    input pair_list_t                                   wr_data,

    // one read port per copy
    input  logic          [READERS-1:0] rd_valid,
    input  code_col_req_t [READERS-1:0] rd_req,
    output pair_list_t    [READERS-1:0] rd_data
);

  localparam int unsigned LIST_DEPTH = NUM_SLOTS * PAIRS_MAX;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned READ_STAGES = 2;

  if (CODE_LIST_LATENCY != READ_STAGES) begin : g_bad_latency
    $error("ugr_code_lists reads in %0d cycles, not %0d", READ_STAGES, CODE_LIST_LATENCY);
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_copy
    logic       [LIST_ADDR_W-1:0] rd_addr;
    logic                         rd_s1_valid_q;
    pair_list_t                   ram_rd_data;

    assign rd_addr = LIST_ADDR_W'(rd_req[reader].slot) * LIST_ADDR_W'(PAIRS_MAX) +
        LIST_ADDR_W'(rd_req[reader].pair);

    ugr_ram_1r1w #(
        .WIDTH($bits(pair_list_t)),
        .DEPTH(LIST_DEPTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_valid[reader]),
        .rd_addr(rd_addr),
        .rd_data(ram_rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rd_s1_valid_q <= 1'b0;
      else if (rd_valid[reader] || rd_s1_valid_q) rd_s1_valid_q <= rd_valid[reader];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rd_data[reader] <= '0;
      else if (rd_s1_valid_q) rd_data[reader] <= ram_rd_data;
    end
  end

endmodule
