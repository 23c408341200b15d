module ugr_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("ugr_ram_sp needs DEPTH of at least 2, got %0d", DEPTH);
  end

  if (WIDTH * DEPTH <= ugr_ram_pkg::FLOP_BITS_MAX) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    // a write also loads the old word, as the macros do
    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= mem[addr];
      end
    end
  end else begin : g_macro
    localparam int unsigned KIND = ugr_ram_pkg::pick_macro(
        WIDTH, DEPTH, ugr_ram_pkg::SP_MACROS, ugr_ram_pkg::SP_MACRO_KINDS
    );
    localparam int unsigned MACRO_DEPTH = ugr_ram_pkg::SP_MACROS[KIND].depth;
    localparam int unsigned MACRO_WIDTH = ugr_ram_pkg::SP_MACROS[KIND].width;
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_WIDTH-1:0] wdata_padded;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [           BANKS-1:0] bank_en;
    logic [    PADDED_WIDTH-1:0] bank_rdata   [BANKS];
    logic [    PADDED_WIDTH-1:0] rdata_padded;

    assign wdata_padded = PADDED_WIDTH'(wdata);

    if (BANKS == 1) begin : g_one_bank
      assign macro_addr   = MACRO_ADDR_WIDTH'(addr);
      assign bank_en[0]   = en;
      assign rdata_padded = bank_rdata[0];
    end else begin : g_banks
      localparam int unsigned BANK_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [BANK_WIDTH-1:0] bank_sel;
      logic [BANK_WIDTH-1:0] bank_sel_s1;

      assign bank_sel   = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_en
        assign bank_en[bank] = en && (bank_sel == BANK_WIDTH'(bank));
      end

      // read mux select follows the macro output by one cycle
      always_ff @(posedge clk) begin
        if (en) begin
          bank_sel_s1 <= bank_sel;
        end
      end

      assign rdata_padded = bank_rdata[bank_sel_s1];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        ugr_ram_sp_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .en   (bank_en[bank]),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(bank_rdata[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = rdata_padded[WIDTH-1:0];
  end

endmodule
