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
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned AREA_MARGIN_PERCENT = 5;

  // single-port fakeram7 macros of the platform
  localparam int unsigned MACRO_KINDS = 9;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 128;
      3: return 256;
      4: return 256;
      5: return 2048;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      4: return 34;
      5: return 39;
      6: return 28;
      7: return 25;
      default: return 21;
    endcase
  endfunction

  // liberty cell area in thousandths of a square micron
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 2751883;
      1: return 1517411;
      2: return 343985;
      3: return 343985;
      4: return 365484;
      5: return 3353857;
      6: return 75247;
      7: return 67185;
      default: return 56435;
    endcase
  endfunction

  // Of the tilings within AREA_MARGIN_PERCENT of the least area, take the one with the fewest
  // macros, then the smaller. Fewer large macros place and route more easily than many small ones
  // of nearly the same area.
  function automatic int unsigned pick_macro();
    int unsigned least_area = '1;
    int unsigned best_area = '1;
    int unsigned best_tiles = '1;
    int unsigned best_kind = 0;
    longint area_limit;
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      int unsigned columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      int unsigned banks = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      int unsigned area = columns * banks * macro_area(kind);
      if (area < least_area) begin
        least_area = area;
      end
    end
    area_limit = longint'(least_area) * (100 + longint'(AREA_MARGIN_PERCENT));

    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      int unsigned columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      int unsigned banks = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      int unsigned tiles = columns * banks;
      int unsigned area = tiles * macro_area(kind);
      bit near_least = longint'(area) * 100 <= area_limit;
      if (near_least && (tiles < best_tiles || (tiles == best_tiles && area < best_area))) begin
        best_area  = area;
        best_tiles = tiles;
        best_kind  = kind;
      end
    end
    return best_kind;
  endfunction

  if (DEPTH < 2) begin : g_bad_depth
    $error("ugr_ram_sp needs DEPTH of at least 2, got %0d", DEPTH);
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flop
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
    localparam int unsigned KIND = pick_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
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
