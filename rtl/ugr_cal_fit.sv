module ugr_cal_fit
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apply command and its inputs
    input logic                              regs_cal_apply_valid,
    input logic            [ NUM_PTYPES-1:0] regs_cal_apply_mask,
    input logic            [CAL_SCALE_W-1:0] regs_cal_scale,
    input logic            [  CAL_MIN_W-1:0] regs_cal_min,
    input cal_record_vec_t                   cal_record,
    input soft_cfg_t       [ NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg,

    // row reads through the histogram port
    output logic                                fit_rd_valid,
    output logic [CAL_ROW_W-1:0]                fit_rd_row,
    input  logic                                fit_rd_ready,
    input  logic                                fit_row_valid,
    input  logic [ CAL_BINS-1:0][CAL_BIN_W-1:0] fit_row,

    // shadow row writes
    output logic        cal_regs_llr_wr_valid,
    output cal_llr_wr_t cal_regs_llr_wr,

    // status of the last apply
    output logic                       fit_busy,
    output logic [CAL_ROW_COUNT_W-1:0] fit_rows_written,
    output logic [CAL_ROW_COUNT_W-1:0] fit_rows_skipped,
    output logic [     NUM_PTYPES-1:0] fit_ptypes_skipped
);

  localparam int unsigned LOG_K_W = CAL_LOG_W - CAL_LOG_FRAC;
  localparam int unsigned SUM_W = CAL_BIN_W + 1;
  localparam int unsigned HALF_W = CAL_BIN_W + 2;
  localparam int unsigned DIFF_W = CAL_LOG_W + 1;
  localparam int unsigned DELTA_W = CAL_LOG_W + 2;
  localparam int unsigned PRODUCT_FRAC = CAL_LOG_FRAC + 6;
  localparam int unsigned PRODUCT_W = DELTA_W + CAL_SCALE_W + 1;
  localparam int unsigned ROUNDED_W = PRODUCT_W - PRODUCT_FRAC;
  localparam int unsigned REGION_W = $clog2(NUM_REGIONS);
  localparam int unsigned DIFF_BITS = 2;

  typedef logic [CAL_BIN_W-1:0] bin_t;
  typedef logic [CAL_LOG_W-1:0] log_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  if (LOG_K_W != $clog2(CAL_BIN_W) || NUM_REGIONS != 8) begin : g_bad_widths
    $error("ugr_cal_fit expects 32-bit bins and eight regions");
  end

  // leading one and the six bits below it
  function automatic logic [LOG_K_W+CAL_LOG_INDEX_W-1:0] log_index(bin_t value);
    bin_t               shifted;
    logic [LOG_K_W-1:0] lead;
    shifted = value;
    lead = '1;
    for (int step = LOG_K_W - 1; step >= 0; step--) begin
      if ((shifted >> (CAL_BIN_W - (1 << step))) == '0) begin
        shifted = shifted << (1 << step);
        lead = lead - LOG_K_W'(1 << step);
      end
    end
    return {lead, shifted[CAL_BIN_W-2-:CAL_LOG_INDEX_W]};
  endfunction

  // apply start
  logic                                     busy_q;
  logic                                     start;
  logic [ NUM_PTYPES-1:0]                   ptype_fits;
  logic [ NUM_PTYPES-1:0]                   fit_ptypes_q;
  logic [ NUM_PTYPES-1:0][SOFT_PAIRS_W-1:0] fit_pairs_q;
  logic [CAL_SCALE_W-1:0]                   scale_q;
  logic [  CAL_MIN_W-1:0]                   min_q;
  logic                                     finish;

  assign start = regs_cal_apply_valid && (regs_cal_apply_mask != '0) && !busy_q;

  always_comb begin
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      ptype_fits[ptype] = cal_record[ptype].valid &&
          (cal_record[ptype].pairs == regs_cal_shadow_soft_cfg[ptype].pairs) &&
          (cal_record[ptype].step == regs_cal_shadow_soft_cfg[ptype].step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || finish) begin
      busy_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_ptypes_q <= '0;
      fit_ptypes_skipped <= '0;
      fit_pairs_q <= '0;
      scale_q <= '0;
      min_q <= '0;
    end else if (start) begin
      fit_ptypes_q <= regs_cal_apply_mask & ptype_fits;
      fit_ptypes_skipped <= regs_cal_apply_mask & ~ptype_fits;
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        fit_pairs_q[ptype] <= regs_cal_shadow_soft_cfg[ptype].pairs;
      end
      scale_q <= regs_cal_scale;
      min_q   <= regs_cal_min;
    end
  end

  // row reads, page types in ascending order, one row ahead of the fit
  logic                read_active_q;
  logic [ PTYPE_W-1:0] read_ptype_q;
  logic [BUCKET_W-1:0] read_bucket_q;
  logic                read_fire;
  logic                read_skip;
  logic                read_step;
  logic                slot_taken_q;
  logic                ctx_load;

  assign read_skip = read_active_q && !fit_ptypes_q[read_ptype_q];
  assign fit_rd_valid = read_active_q && fit_ptypes_q[read_ptype_q] && !slot_taken_q;
  assign fit_rd_row = {read_ptype_q, read_bucket_q};
  assign read_fire = fit_rd_valid && fit_rd_ready;
  assign read_step = read_skip || read_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_ptype_q  <= '0;
      read_bucket_q <= '0;
    end else if (start) begin
      read_active_q <= 1'b1;
      read_ptype_q  <= '0;
      read_bucket_q <= '0;
    end else if (read_step) begin
      if (read_skip || read_bucket_q == BUCKET_W'(NUM_BUCKETS - 1)) begin
        read_active_q <= read_ptype_q != PTYPE_W'(NUM_PTYPES - 1);
        read_ptype_q  <= read_ptype_q + 1'b1;
        read_bucket_q <= '0;
      end else begin
        read_bucket_q <= read_bucket_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken_q <= 1'b0;
    end else if (read_fire || ctx_load) begin
      slot_taken_q <= read_fire;
    end
  end

  // row totals and their logarithms
  logic                                                          front_valid_f1;
  logic                                                          front_valid_f2;
  logic                                                          front_valid_f3;
  logic                                                          next_valid_q;
  logic [CAL_ROW_W-1:0]                                          front_row_q;
  logic [ CAL_BINS-1:0][              CAL_BIN_W-1:0]             front_bins_q;
  logic [          1:0][                        1:0][HALF_W-1:0] half_f2;
  logic [          1:0][              CAL_BIN_W-1:0]             total_f3;
  logic [          1:0][              CAL_LOG_W-1:0]             total_log_q;
  logic [          1:0][LOG_K_W+CAL_LOG_INDEX_W-1:0]             total_index;
  logic [          1:0][           CAL_LOG_FRAC-1:0]             total_fraction;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_row_q <= '0;
    end else if (read_fire) begin
      front_row_q <= fit_rd_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_f1 <= 1'b0;
      front_valid_f2 <= 1'b0;
      front_valid_f3 <= 1'b0;
    end else begin
      front_valid_f1 <= fit_row_valid;
      front_valid_f2 <= front_valid_f1;
      front_valid_f3 <= front_valid_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (fit_row_valid) begin
      front_bins_q <= fit_row;
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid_f1) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        for (int half = 0; half < 2; half++) begin
          int unsigned base;
          base = bit_value * NUM_REGIONS + half * 4;
          half_f2[bit_value][half] <=
              (HALF_W'(front_bins_q[base]) + HALF_W'(front_bins_q[base+1])) +
              (HALF_W'(front_bins_q[base+2]) + HALF_W'(front_bins_q[base+3]));
        end
      end
    end
  end

  // a row total never reaches 2^32, the aging halves the row before
  always_ff @(posedge clk) begin
    if (front_valid_f2) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        total_f3[bit_value] <= CAL_BIN_W'(half_f2[bit_value][0] + half_f2[bit_value][1]);
      end
    end
  end

  for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_total_log
    assign total_index[bit_value] = log_index(total_f3[bit_value]);

    ugr_cal_log_rom u_rom (
        .rom_index(total_index[bit_value][CAL_LOG_INDEX_W-1:0]),
        .rom_value(total_fraction[bit_value])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (front_valid_f3 || ctx_load) begin
      next_valid_q <= front_valid_f3;
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid_f3) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        total_log_q[bit_value] <= {
          total_index[bit_value][CAL_LOG_INDEX_W+:LOG_K_W], total_fraction[bit_value]
        };
      end
    end
  end

  // row being fitted, one region per cycle
  logic                                ctx_valid_q;
  logic [ REGION_W-1:0]                ctx_region_q;
  logic [CAL_ROW_W-1:0]                ctx_row_q;
  logic [ CAL_BINS-1:0][CAL_BIN_W-1:0] ctx_bins_q;
  logic [          1:0][CAL_LOG_W-1:0] ctx_total_log_q;
  logic                                ctx_last;

  assign ctx_last = ctx_region_q == REGION_W'(NUM_REGIONS - 1);
  assign ctx_load = next_valid_q && (!ctx_valid_q || ctx_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q  <= 1'b0;
      ctx_region_q <= '0;
      ctx_row_q    <= '0;
    end else if (ctx_valid_q || ctx_load) begin
      ctx_valid_q  <= ctx_load || !ctx_last;
      ctx_region_q <= ctx_load ? '0 : ctx_region_q + 1'b1;
      if (ctx_load) begin
        ctx_row_q <= front_row_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_load) begin
      ctx_bins_q <= front_bins_q;
      ctx_total_log_q <= total_log_q;
    end
  end

  // region stage 1: bins of the region
  typedef struct packed {
    logic [CAL_ROW_W-1:0] row;
    logic [REGION_W-1:0]  region;
    logic                 last;
    logic                 beyond;
  } region_tag_t;

  logic                                       valid_r1;
  region_tag_t                                tag_r1;
  bin_t                                       n0_r1;
  bin_t                                       n1_r1;
  logic        [          1:0][CAL_LOG_W-1:0] total_log_r1;
  logic        [DIFF_BITS-1:0]                region_diff;

  assign region_diff = ctx_region_q[DIFF_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      tag_r1   <= '0;
    end else if (valid_r1 || ctx_valid_q) begin
      valid_r1 <= ctx_valid_q;
      tag_r1 <= '{
          row: ctx_row_q,
          region: ctx_region_q,
          last: ctx_last,
          beyond: region_diff > fit_pairs_q[ctx_row_q[CAL_ROW_W-1-:PTYPE_W]]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_valid_q) begin
      n0_r1 <= ctx_bins_q[ctx_region_q];
      n1_r1 <= ctx_bins_q[{1'b1, ctx_region_q}];
      total_log_r1 <= ctx_total_log_q;
    end
  end

  // region stage 2: logarithms, the sum and the empty bins
  logic        [      1:0][LOG_K_W+CAL_LOG_INDEX_W-1:0] region_index;
  logic        [      1:0][           CAL_LOG_FRAC-1:0] region_fraction;
  logic                                                 valid_r2;
  region_tag_t                                          tag_r2;
  logic        [      1:0][              CAL_LOG_W-1:0] log_r2;
  logic        [      1:0][              CAL_LOG_W-1:0] total_log_r2;
  logic        [SUM_W-1:0]                              sum_r2;
  logic                                                 n0_zero_r2;
  logic                                                 n1_zero_r2;

  assign region_index[0] = log_index(n0_r1);
  assign region_index[1] = log_index(n1_r1);

  for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_region_log
    ugr_cal_log_rom u_rom (
        .rom_index(region_index[bit_value][CAL_LOG_INDEX_W-1:0]),
        .rom_value(region_fraction[bit_value])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2 <= 1'b0;
      tag_r2   <= '0;
    end else if (valid_r2 || valid_r1) begin
      valid_r2 <= valid_r1;
      tag_r2   <= tag_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        log_r2[bit_value] <= {
          region_index[bit_value][CAL_LOG_INDEX_W+:LOG_K_W], region_fraction[bit_value]
        };
      end
      total_log_r2 <= total_log_r1;
      sum_r2 <= SUM_W'(n0_r1) + SUM_W'(n1_r1);
      n0_zero_r2 <= n0_r1 == '0;
      n1_zero_r2 <= n1_r1 == '0;
    end
  end

  // region stage 3: logarithms against the row totals, and the minimum
  logic              valid_r3;
  region_tag_t       tag_r3;
  diff_t       [1:0] diff_r3;
  logic              low_r3;
  logic              n0_zero_r3;
  logic              n1_zero_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r3 <= 1'b0;
      tag_r3   <= '0;
    end else if (valid_r3 || valid_r2) begin
      valid_r3 <= valid_r2;
      tag_r3   <= tag_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r2) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        diff_r3[bit_value] <= diff_t'({1'b0, log_r2[bit_value]}) -
            diff_t'({1'b0, total_log_r2[bit_value]});
      end
      low_r3 <= sum_r2 < SUM_W'(min_q);
      n0_zero_r3 <= n0_zero_r2;
      n1_zero_r3 <= n1_zero_r2;
    end
  end

  // region stage 4: the log ratio D
  logic        valid_r4;
  region_tag_t tag_r4;
  delta_t      delta_r4;
  logic        low_r4;
  logic        n0_zero_r4;
  logic        n1_zero_r4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r4 <= 1'b0;
      tag_r4   <= '0;
    end else if (valid_r4 || valid_r3) begin
      valid_r4 <= valid_r3;
      tag_r4   <= tag_r3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r3) begin
      delta_r4 <= DELTA_W'(diff_r3[0]) - DELTA_W'(diff_r3[1]);
      low_r4 <= low_r3;
      n0_zero_r4 <= n0_zero_r3;
      n1_zero_r4 <= n1_zero_r3;
    end
  end

  // region stage 5: S x D
  logic        valid_r5;
  region_tag_t tag_r5;
  product_t    product_r5;
  logic        low_r5;
  logic        n0_zero_r5;
  logic        n1_zero_r5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r5 <= 1'b0;
      tag_r5   <= '0;
    end else if (valid_r5 || valid_r4) begin
      valid_r5 <= valid_r4;
      tag_r5   <= tag_r4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r4) begin
      product_r5 <= product_t'($signed({1'b0, scale_q})) * product_t'(delta_r4);
      low_r5 <= low_r4;
      n0_zero_r5 <= n0_zero_r4;
      n1_zero_r5 <= n1_zero_r4;
    end
  end

  // region stage 6: rounding, clamp and the rules of empty bins
  product_t rounding;
  rounded_t rounded;
  llr_t     entry;

  assign rounding = product_r5 + product_t'(1 << (PRODUCT_FRAC - 1));
  assign rounded  = rounded_t'(rounding >>> PRODUCT_FRAC);

  always_comb begin
    if (tag_r5.beyond) begin
      entry = '0;
    end else if (n1_zero_r5) begin
      entry = llr_t'(CAL_LLR_MAX);
    end else if (n0_zero_r5) begin
      entry = -llr_t'(CAL_LLR_MAX);
    end else if (rounded > rounded_t'(CAL_LLR_MAX)) begin
      entry = llr_t'(CAL_LLR_MAX);
    end else if (rounded < -rounded_t'(CAL_LLR_MAX)) begin
      entry = -llr_t'(CAL_LLR_MAX);
    end else begin
      entry = llr_t'(rounded);
    end
  end

  // row assembly and write
  llr_row_t row_entries_q;
  llr_row_t row_entries;
  logic     row_low_q;
  logic     row_low;

  always_comb begin
    row_entries = row_entries_q;
    row_entries[tag_r5.region] = entry;
  end

  assign row_low = (tag_r5.region != '0 && row_low_q) || (low_r5 && !tag_r5.beyond);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_entries_q <= '0;
      row_low_q <= 1'b0;
    end else if (valid_r5) begin
      row_entries_q <= row_entries;
      row_low_q <= row_low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_llr_wr_valid <= 1'b0;
    end else if (cal_regs_llr_wr_valid || valid_r5) begin
      cal_regs_llr_wr_valid <= valid_r5 && tag_r5.last && !row_low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_llr_wr <= '0;
    end else if (valid_r5 && tag_r5.last) begin
      cal_regs_llr_wr <= '{
          ptype: tag_r5.row[CAL_ROW_W-1-:PTYPE_W],
          bucket: tag_r5.row[BUCKET_W-1:0],
          row: row_entries
      };
    end
  end

  // status of the last apply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_rows_written <= '0;
      fit_rows_skipped <= '0;
    end else if (start) begin
      fit_rows_written <= '0;
      fit_rows_skipped <= '0;
    end else if (valid_r5 && tag_r5.last) begin
      if (row_low) begin
        fit_rows_skipped <= fit_rows_skipped + 1'b1;
      end else begin
        fit_rows_written <= fit_rows_written + 1'b1;
      end
    end
  end

  // busy ends in the cycle of the last row write
  assign finish = busy_q && !read_active_q && !slot_taken_q && !ctx_valid_q &&
      !(valid_r1 || valid_r2 || valid_r3 || valid_r4 || valid_r5);
  assign fit_busy = busy_q;

endmodule
