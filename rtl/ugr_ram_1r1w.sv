module ugr_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("ugr_ram_1r1w needs DEPTH of at least 2, got %0d", DEPTH);
  end

  if (WIDTH * DEPTH <= ugr_ram_pkg::FLOP_BITS_MAX) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end else begin : g_macro
    localparam int unsigned KIND = ugr_ram_pkg::pick_macro(
        WIDTH, DEPTH, ugr_ram_pkg::RF_MACROS, ugr_ram_pkg::RF_MACRO_KINDS
    );
    localparam int unsigned MACRO_DEPTH = ugr_ram_pkg::RF_MACROS[KIND].depth;
    localparam int unsigned MACRO_WIDTH = ugr_ram_pkg::RF_MACROS[KIND].width;
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_WIDTH-1:0] wr_data_padded;
    logic [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
    logic [           BANKS-1:0] bank_rd_en;
    logic [           BANKS-1:0] bank_wr_en;
    logic [    PADDED_WIDTH-1:0] bank_rd_data   [BANKS];
    logic [    PADDED_WIDTH-1:0] rd_data_padded;

    assign wr_data_padded = PADDED_WIDTH'(wr_data);

    if (BANKS == 1) begin : g_one_bank
      assign macro_rd_addr  = MACRO_ADDR_WIDTH'(rd_addr);
      assign macro_wr_addr  = MACRO_ADDR_WIDTH'(wr_addr);
      assign bank_rd_en[0]  = rd_en;
      assign bank_wr_en[0]  = wr_en;
      assign rd_data_padded = bank_rd_data[0];
    end else begin : g_banks
      localparam int unsigned BANK_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [BANK_WIDTH-1:0] rd_bank;
      logic [BANK_WIDTH-1:0] rd_bank_s1;
      logic [BANK_WIDTH-1:0] wr_bank;

      assign rd_bank       = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign wr_bank       = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_WIDTH-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_WIDTH-1:0];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_en
        assign bank_rd_en[bank] = rd_en && (rd_bank == BANK_WIDTH'(bank));
        assign bank_wr_en[bank] = wr_en && (wr_bank == BANK_WIDTH'(bank));
      end

      // read mux select follows the macro output by one cycle
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_bank_s1 <= rd_bank;
        end
      end

      assign rd_data_padded = bank_rd_data[rd_bank_s1];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        ugr_ram_1r1w_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .rd_en  (bank_rd_en[bank]),
            .rd_addr(macro_rd_addr),
            .rd_data(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wr_en  (bank_wr_en[bank]),
            .wr_addr(macro_wr_addr),
            .wr_data(wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rd_data = rd_data_padded[WIDTH-1:0];
  end

endmodule
