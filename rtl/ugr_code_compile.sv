module ugr_code_compile
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request and shadow settings
    input logic                                       start,
    input slot_t                                      slot,
    input logic  [        ROW_W-1:0]                  rows,
    input logic  [  BF_WEIGHT_W-1:0]                  bf_weight,
    input logic  [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] bf_thresh,
    input logic  [    MS_ITER_W-1:0]                  ms_iter_limit,

    // shadow matrix reads
    output logic                               shadow_en,
    output logic        [$clog2(COLS_MAX)-1:0] shadow_addr,
    input  circ_entry_t [        ROWS_MAX-1:0] shadow_rdata,

    // column list writes
    output logic                                         list_wr_en,
    output logic       [$clog2(NUM_SLOTS*PAIRS_MAX)-1:0] list_wr_addr,
    output pair_list_t                                   list_wr_data,

    // result
    output logic                   done,
    output code_err_e              error,
    output logic      [CIRC_W-1:0] circs
);

  localparam int unsigned LIST_ADDR_W = $clog2(NUM_SLOTS * PAIRS_MAX);
  localparam int unsigned WEIGHT_W = $clog2(ROWS_MAX + 1);
  localparam int unsigned TOTAL_W = $clog2(ROWS_MAX * COLS_MAX + 1);
  localparam int unsigned LAYER_COUNT_W = $clog2(COLS_MAX + 1);
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = ROWS_MAX / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);

  // five-group check
  if (GROUPS != 5 || GROUPS * GROUP != ROWS_MAX) begin : g_bad_groups
    $error("ugr_code_compile adds the bases of five groups, got %0d", GROUPS);
  end

  typedef struct packed {
    logic [ROWS_MAX-1:0]              valid;
    logic [ROWS_MAX-1:0][SHIFT_W-1:0] shift;
    logic [COL_W-1:0]                 col;
  } walk_col_t;

  // rows check and column walk
  logic                   rows_ok;
  logic                   walk_q;
  logic [      COL_W-1:0] walk_col_q;
  logic                   walk_last;
  logic                   walk_en;
  logic                   rows_error_q;
  logic [LIST_ADDR_W-1:0] slot_base_q;
  logic [      COL_W-1:0] cols_q;
  logic [   ROWS_MAX-1:0] row_mask_q;

  assign rows_ok   = rows >= ROW_W'(ROWS_MIN) && rows <= ROW_W'(ROWS_MAX);
  assign walk_last = walk_col_q == COL_W'(COLS_MAX - 1);
  assign walk_en   = start || walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q     <= 1'b0;
      walk_col_q <= '0;
    end else if (walk_en) begin
      walk_q     <= start ? rows_ok : !walk_last;
      walk_col_q <= start ? '0 : walk_col_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rows_error_q <= 1'b0;
    else if (start || rows_error_q) rows_error_q <= start && !rows_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_base_q <= '0;
      cols_q      <= '0;
      row_mask_q  <= '0;
    end else if (start) begin
      slot_base_q <= LIST_ADDR_W'(slot) * LIST_ADDR_W'(PAIRS_MAX);
      cols_q      <= COL_W'(rows) + COL_W'(INFO_COLS);
      for (int row = 0; row < ROWS_MAX; row++) begin
        row_mask_q[row] <= ROW_W'(row) < rows;
      end
    end
  end

  assign shadow_en   = walk_q;
  assign shadow_addr = walk_col_q;

  // s1: shadow word masked to the code's rows and columns
  logic                  s1_valid_q;
  logic      [COL_W-1:0] s1_col_q;
  walk_col_t             s1_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_col_q   <= '0;
    end else if (walk_q || s1_valid_q) begin
      s1_valid_q <= walk_q;
      s1_col_q   <= walk_col_q;
    end
  end

  always_comb begin
    s1_word.col = s1_col_q;
    for (int row = 0; row < ROWS_MAX; row++) begin
      s1_word.valid[row] = shadow_rdata[row].valid && row_mask_q[row] && s1_col_q < cols_q;
      s1_word.shift[row] = shadow_rdata[row].shift;
    end
  end

  // s2: circulant counts within groups of rows
  logic                                  s2_valid_q;
  walk_col_t                             s2_word_q;
  logic      [ROWS_MAX-1:0][GROUP_W-1:0] s2_prefix;
  logic      [  GROUPS-1:0][  GROUP_W:0] s2_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid_q <= 1'b0;
    else if (s1_valid_q || s2_valid_q) s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) s2_word_q <= s1_word;
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      s2_total[group] = '0;
      for (int member = 0; member < GROUP; member++) begin
        s2_prefix[group*GROUP+member] = GROUP_W'(s2_total[group]);
        s2_total[group] = s2_total[group] + (GROUP_W + 1)'(s2_word_q.valid[group*GROUP+member]);
      end
    end
  end

  // s3: rank of every circulant and the column weight
  logic                                   s3_valid_q;
  walk_col_t                              s3_word_q;
  logic      [ROWS_MAX-1:0][ GROUP_W-1:0] s3_prefix_q;
  logic      [  GROUPS-1:0][   GROUP_W:0] s3_total_q;
  logic      [  GROUPS-1:0][WEIGHT_W-1:0] s3_base;
  logic      [ROWS_MAX-1:0][WEIGHT_W-1:0] s3_rank;
  logic      [WEIGHT_W-1:0]               s3_weight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid_q <= 1'b0;
    else if (s2_valid_q || s3_valid_q) s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_word_q   <= s2_word_q;
      s3_prefix_q <= s2_prefix;
      s3_total_q  <= s2_total;
    end
  end

  // group bases as a tree of adds rather than a chain
  logic [WEIGHT_W-1:0] s3_pair_low;
  logic [WEIGHT_W-1:0] s3_pair_high;

  assign s3_pair_low  = WEIGHT_W'(s3_total_q[0]) + WEIGHT_W'(s3_total_q[1]);
  assign s3_pair_high = WEIGHT_W'(s3_total_q[2]) + WEIGHT_W'(s3_total_q[3]);
  assign s3_base[0]   = '0;
  assign s3_base[1]   = WEIGHT_W'(s3_total_q[0]);
  assign s3_base[2]   = s3_pair_low;
  assign s3_base[3]   = s3_pair_low + WEIGHT_W'(s3_total_q[2]);
  assign s3_base[4]   = s3_pair_low + s3_pair_high;
  assign s3_weight    = s3_base[GROUPS-1] + WEIGHT_W'(s3_total_q[GROUPS-1]);

  always_comb begin
    for (int row = 0; row < ROWS_MAX; row++) begin
      s3_rank[row] = s3_base[row/GROUP] + WEIGHT_W'(s3_prefix_q[row]);
    end
  end

  logic                                   layer_en;
  logic [ROWS_MAX-1:0][LAYER_COUNT_W-1:0] layer_count_q;

  assign layer_en = start || s2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) layer_count_q <= '0;
    else if (layer_en) begin
      for (int row = 0; row < ROWS_MAX; row++) begin
        layer_count_q[row] <= start ? '0 :
            layer_count_q[row] + LAYER_COUNT_W'(s2_word_q.valid[row]);
      end
    end
  end

  // s4: circulants packed in row order
  logic                                   s4_valid_q;
  walk_col_t                              s4_word_q;
  logic      [ROWS_MAX-1:0][WEIGHT_W-1:0] s4_rank_q;
  logic      [WEIGHT_W-1:0]               s4_weight_q;
  col_list_t                              s4_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid_q <= 1'b0;
    else if (s3_valid_q || s4_valid_q) s4_valid_q <= s3_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_word_q   <= s3_word_q;
      s4_rank_q   <= s3_rank;
      s4_weight_q <= s3_weight;
    end
  end

  always_comb begin
    s4_list = '0;
    for (int entry = 0; entry < COL_WEIGHT_MAX; entry++) begin
      for (int row = 0; row < ROWS_MAX; row++) begin
        if (s4_word_q.valid[row] && s4_rank_q[row] == WEIGHT_W'(entry)) begin
          s4_list[entry] = '{valid: 1'b1, row: ROW_W'(row), shift: s4_word_q.shift[row]};
        end
      end
    end
  end

  logic               col_weight_error_q;
  logic [TOTAL_W-1:0] total_q;
  logic               totals_en;

  assign totals_en = start || s4_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_weight_error_q <= 1'b0;
      total_q            <= '0;
    end else if (totals_en) begin
      col_weight_error_q <= !start &&
          (col_weight_error_q || s4_weight_q > WEIGHT_W'(COL_WEIGHT_MAX));
      total_q <= start ? '0 : total_q + TOTAL_W'(s4_weight_q);
    end
  end

  // s5: pairs written to every copy
  logic                  s5_valid_q;
  logic      [COL_W-1:0] s5_col_q;
  col_list_t             s5_list_q;
  col_list_t             even_list_q;
  logic                  s5_even;
  logic                  s5_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s5_valid_q <= 1'b0;
    else if (s4_valid_q || s5_valid_q) s5_valid_q <= s4_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_col_q  <= s4_word_q.col;
      s5_list_q <= s4_list;
    end
  end

  assign s5_even = !s5_col_q[0];
  assign s5_last = s5_col_q == COL_W'(COLS_MAX - 1);

  logic even_en;
  assign even_en = s5_valid_q && s5_even;

  always_ff @(posedge clk) begin
    if (even_en) even_list_q <= s5_list_q;
  end

  assign list_wr_en   = s5_valid_q && (!s5_even || s5_last);
  assign list_wr_addr = slot_base_q + LIST_ADDR_W'(s5_col_q[COL_W-1:1]);
  assign list_wr_data = s5_even ? {col_list_t'('0), s5_list_q} : {s5_list_q, even_list_q};

  // limits
  logic      layer_error;
  logic      circs_error;
  logic      thresh_error;
  logic      ms_limit_error;
  logic      walk_done;
  code_err_e walk_error;

  assign walk_done = s5_valid_q && s5_last;
  assign circs_error = total_q > TOTAL_W'(CIRCS_MAX);
  assign ms_limit_error = ms_iter_limit == '0;

  always_comb begin
    layer_error = 1'b0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      layer_error |= layer_count_q[row] > LAYER_COUNT_W'(LAYER_WEIGHT_MAX);
    end
    thresh_error = 1'b0;
    for (int k = 0; k < BF_THRESHOLDS; k++) begin
      thresh_error |= bf_thresh[k] <= BF_THRESH_W'(bf_weight);
    end
  end

  // A code over 768 circulants always breaks the column weight too, so the count is
  // reported first to keep its cause reachable.
  always_comb begin
    if (circs_error) walk_error = CODE_ERR_CIRCS;
    else if (col_weight_error_q) walk_error = CODE_ERR_COL_WEIGHT;
    else if (layer_error) walk_error = CODE_ERR_LAYER_WEIGHT;
    else if (thresh_error) walk_error = CODE_ERR_THRESH;
    else if (ms_limit_error) walk_error = CODE_ERR_MS_LIMIT;
    else walk_error = CODE_ERR_NONE;
  end

  logic result_en;
  assign result_en = walk_done || rows_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done <= 1'b0;
    else if (result_en || done) done <= result_en;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error <= CODE_ERR_NONE;
      circs <= '0;
    end else if (result_en) begin
      error <= rows_error_q ? CODE_ERR_ROWS : walk_error;
      circs <= CIRC_W'(total_q);
    end
  end

endmodule
