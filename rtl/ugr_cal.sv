module ugr_cal
  import ugr_pkg::*;
#(
    parameter int unsigned COLS = COLS_MAX
) (
    input  logic clk,
    input  logic rst_n,
    output logic cal_init_done,

    // registers
    input  cal_cfg_t                         regs_cal_cfg,
    input  logic                             regs_cal_apply_valid,
    input  logic            [NUM_PTYPES-1:0] regs_cal_apply_mask,
    input  logic                             regs_cal_clear_valid,
    input  logic            [NUM_PTYPES-1:0] regs_cal_clear_mask,
    input  logic                             regs_cal_samples_clear,
    input  soft_cfg_t       [NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg,
    input  epoch_t                           regs_epoch_active,
    input  soft_cfg_vec_t                    regs_seq_soft_cfg,
    output cal_status_t                      cal_regs_status,
    output cal_record_vec_t                  cal_regs_record,

    // bin reads
    input  logic                        regs_cal_bin_rd_valid,
    input  cal_bin_rd_t                 regs_cal_bin_rd,
    output logic                        cal_regs_bin_rd_ready,
    output logic                        cal_regs_bin_rvalid,
    output logic        [CAL_BIN_W-1:0] cal_regs_bin_rdata,

    // fitted rows into the llr shadow
    output logic        cal_regs_llr_wr_valid,
    output cal_llr_wr_t cal_regs_llr_wr,

    // loads, columns, drains, verdicts and completions
    input logic      seq_ms_req_valid,
    input logic      ms_seq_req_ready,
    input ms_req_t   seq_ms_req,
    input logic      llr_cal_col_valid,
    input cal_col_t  llr_cal_col,
    input logic      verify_cal_pair_valid,
    input dec_pair_t verify_cal_pair,
    input logic      verify_seq_verdict_valid,
    input verdict_t  verify_seq_verdict,
    input logic      seq_out_cmd_valid,
    input logic      out_seq_cmd_ready,
    input out_cmd_t  seq_out_cmd,

    output logic cal_seq_calibrated_valid,
    output tag_t cal_seq_calibrated_tag
);

  localparam int unsigned EVEN_WORDS = (COLS + 1) / 2;
  localparam int unsigned ODD_WORDS = COLS / 2;
  localparam int unsigned EVEN_ADDR_W = $clog2(EVEN_WORDS);
  localparam int unsigned ODD_ADDR_W = $clog2(ODD_WORDS);
  localparam int unsigned REGION_WORD_W = LIFT * CAL_REGION_W;

  if (COLS == COLS_MAX &&
      (EVEN_WORDS != CAL_REGION_WORDS_EVEN || ODD_WORDS != CAL_REGION_WORDS_ODD)) begin : g_bad_words
    $error("ugr_cal region memory of %0d and %0d words", EVEN_WORDS, ODD_WORDS);
  end

  typedef struct packed {
    tag_t                     tag;
    slot_t                    slot;
    logic [PTYPE_W-1:0]       ptype;
    logic [BUCKET_W-1:0]      bucket;
    logic [SOFT_PAIRS_W-1:0]  pairs;
    logic [STROBE_STEP_W-1:0] step;
  } sample_t;

  typedef enum logic [1:0] {
    COUNTS_FREE = 2'd0,
    COUNTS_WAIT = 2'd1
  } counts_state_e;

  // sample selection
  logic                  load;
  logic                  sample_take;
  logic    [CAL_K_W-1:0] skip_q;
  logic                  held_q;
  logic                  drain_q;
  sample_t               held_sample_q;

  assign load = seq_ms_req_valid && ms_seq_req_ready;
  assign sample_take = load && regs_cal_cfg.enable && !held_q && (skip_q >= regs_cal_cfg.k);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else if (load && regs_cal_cfg.enable) begin
      if (sample_take) begin
        skip_q <= '0;
      end else if (skip_q != '1) begin
        skip_q <= skip_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sample_q <= '0;
    end else if (sample_take) begin
      held_sample_q <= '{
          tag: seq_ms_req.tag,
          slot: seq_ms_req.slot,
          ptype: seq_ms_req.ptype,
          bucket: seq_ms_req.bucket,
          pairs: regs_seq_soft_cfg[seq_ms_req.slot][seq_ms_req.ptype].pairs,
          step: regs_seq_soft_cfg[seq_ms_req.slot][seq_ms_req.ptype].step
      };
    end
  end

  // column writes during the load, pair reads during the drain
  logic col_write;
  logic pair_read;
  logic pair_first;
  logic held_done;
  logic held_ended;

  assign pair_read = verify_cal_pair_valid && held_q && (verify_cal_pair.tag == held_sample_q.tag);
  assign col_write = llr_cal_col_valid && held_q && !drain_q && !pair_read &&
      (llr_cal_col.tag == held_sample_q.tag);
  assign pair_first = pair_read && !drain_q;
  assign held_done = pair_read && verify_cal_pair.last;
  assign held_ended = seq_out_cmd_valid && out_seq_cmd_ready && held_q && !drain_q &&
      (seq_out_cmd.cpl.tag == held_sample_q.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      drain_q <= 1'b0;
    end else if (sample_take || held_done || held_ended || pair_first) begin
      held_q  <= sample_take || !(held_done || held_ended);
      drain_q <= !sample_take && !held_done && !held_ended;
    end
  end

  // region memory, column c in word c/2 of the RAM of its parity
  logic [REGION_WORD_W-1:0]                    col_regions;
  logic [              1:0]                    region_en;
  logic                                        region_we;
  logic [  EVEN_ADDR_W-1:0]                    even_addr;
  logic [   ODD_ADDR_W-1:0]                    odd_addr;
  logic [              1:0][REGION_WORD_W-1:0] region_rdata;

  always_comb begin
    for (int lane = 0; lane < LIFT; lane++) begin
      col_regions[lane*CAL_REGION_W+:CAL_REGION_W] = {
        llr_cal_col.hard[lane], llr_cal_col.diff[2*lane+:2]
      };
    end
  end

  assign region_we = col_write;
  assign region_en[0] = (col_write && !llr_cal_col.col[0]) ||
      (pair_read && verify_cal_pair.cols_valid[0]);
  assign region_en[1] = (col_write && llr_cal_col.col[0]) ||
      (pair_read && verify_cal_pair.cols_valid[1]);
  assign even_addr = col_write ? EVEN_ADDR_W'(llr_cal_col.col >> 1) :
      EVEN_ADDR_W'(verify_cal_pair.pair);
  assign odd_addr = col_write ? ODD_ADDR_W'(llr_cal_col.col >> 1) :
      ODD_ADDR_W'(verify_cal_pair.pair);

  ugr_ram_sp #(
      .WIDTH(REGION_WORD_W),
      .DEPTH(EVEN_WORDS)
  ) u_regions_even (
      .clk  (clk),
      .en   (region_en[0]),
      .we   (region_we),
      .addr (even_addr),
      .wdata(col_regions),
      .rdata(region_rdata[0])
  );

  ugr_ram_sp #(
      .WIDTH(REGION_WORD_W),
      .DEPTH(ODD_WORDS)
  ) u_regions_odd (
      .clk  (clk),
      .en   (region_en[1]),
      .we   (region_we),
      .addr (odd_addr),
      .wdata(col_regions),
      .rdata(region_rdata[1])
  );

  // decoded pair beside its region words
  logic        pair_valid_s1;
  logic        pair_first_s1;
  pair_valid_t pair_cols_valid_s1;
  pair_data_t  pair_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1      <= 1'b0;
      pair_first_s1      <= 1'b0;
      pair_cols_valid_s1 <= '0;
    end else if (pair_valid_s1 || pair_read) begin
      pair_valid_s1      <= pair_read;
      pair_first_s1      <= pair_first;
      pair_cols_valid_s1 <= verify_cal_pair.cols_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_read) begin
      pair_data_s1 <= verify_cal_pair.data;
    end
  end

  logic [         2:0]                  count_valid;
  logic                                 count_restart;
  logic [CAL_BINS-1:0][CAL_COUNT_W-1:0] count_q;

  ugr_cal_count u_count (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_valid     (pair_valid_s1),
      .pair_first     (pair_first_s1),
      .pair_cols_valid(pair_cols_valid_s1),
      .pair_data      (pair_data_s1),
      .pair_regions   (region_rdata),
      .count_valid    (count_valid),
      .count_restart  (count_restart),
      .count_q        (count_q)
  );

  // counts of the drained sample until its verdict
  counts_state_e   counts_state_q;
  sample_t         counts_sample_q;
  cal_record_vec_t record_q;
  cal_record_t     counts_record;
  logic            verdict_success;
  logic            verdict_hit;
  logic            record_same;
  logic            epoch_active;
  logic            add_take;
  logic            add_reset;
  logic            sample_drop;
  logic            counts_ended;

  assign verdict_success = verify_seq_verdict.success;

  assign verdict_hit = verify_seq_verdict_valid && (counts_state_q == COUNTS_WAIT) &&
      (verify_seq_verdict.tag == counts_sample_q.tag);
  assign counts_record = record_q[counts_sample_q.ptype];
  assign record_same = counts_record.valid && (counts_record.pairs == counts_sample_q.pairs) &&
      (counts_record.step == counts_sample_q.step);
  assign epoch_active = counts_sample_q.slot == regs_epoch_active.slot;
  assign add_take = verdict_hit && verdict_success &&
      (!counts_record.valid || record_same || epoch_active);
  assign add_reset = counts_record.valid && !record_same;
  assign sample_drop = verdict_hit && !add_take;
  assign counts_ended = seq_out_cmd_valid && out_seq_cmd_ready &&
      (counts_state_q == COUNTS_WAIT) && (seq_out_cmd.cpl.tag == counts_sample_q.tag) &&
      !verdict_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_state_q <= COUNTS_FREE;
    end else if (pair_first) begin
      counts_state_q <= COUNTS_WAIT;
    end else if (verdict_hit || counts_ended) begin
      counts_state_q <= COUNTS_FREE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_sample_q <= '0;
    end else if (pair_first) begin
      counts_sample_q <= held_sample_q;
    end
  end

  // handover of the counts to the addition
  // Pairs read just before the verdict can still be in the count pipeline. Their stages are
  // followed, and the copy is taken once the last of them is in the counts and the previous
  // addition has written its row.
  logic [          3:0]                  count_stages;
  logic [          3:0]                  hand_stages;
  logic [          3:0]                  hand_stages_q;
  logic                                  hand_pending_q;
  logic                                  hand_request;
  logic                                  hand;
  logic [CAL_ROW_W-1:0]                  hand_row_q;
  logic                                  hand_reset_q;
  logic [ CAL_BINS-1:0][CAL_COUNT_W-1:0] add_counts_q;
  logic [CAL_ROW_W-1:0]                  add_row_q;
  logic                                  add_reset_q;
  logic                                  add_queued_q;
  logic                                  add_valid;
  logic                                  add_ready;
  logic                                  add_fire;
  logic                                  add_done;
  logic                                  add_sent_q;
  logic                                  add_pending;

  assign count_stages = {pair_valid_s1, count_valid};
  assign hand_stages = add_take ? count_stages : hand_stages_q;
  assign hand_request = add_take || hand_pending_q;
  assign hand = hand_request && (hand_stages == '0) && !add_queued_q && (!add_sent_q || add_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_stages_q <= '0;
    end else if (add_take || hand_stages_q != '0) begin
      hand_stages_q <= hand_stages >> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_pending_q <= 1'b0;
    end else if (hand_request) begin
      hand_pending_q <= !hand;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_row_q   <= '0;
      hand_reset_q <= 1'b0;
    end else if (add_take) begin
      hand_row_q   <= {counts_sample_q.ptype, counts_sample_q.bucket};
      hand_reset_q <= add_reset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_counts_q <= '0;
      add_row_q    <= '0;
      add_reset_q  <= 1'b0;
    end else if (hand) begin
      add_counts_q <= count_q;
      add_row_q    <= add_take ? {counts_sample_q.ptype, counts_sample_q.bucket} : hand_row_q;
      add_reset_q  <= add_take ? add_reset : hand_reset_q;
    end
  end

  // addition queued until the histogram port takes it, copy held until its row is written
  assign add_valid = add_queued_q;
  assign add_fire = add_valid && add_ready;
  assign add_pending = hand_pending_q || add_queued_q || add_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_queued_q <= 1'b0;
    end else if (hand || add_fire) begin
      add_queued_q <= hand;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_sent_q <= 1'b0;
    end else if (add_fire || add_done) begin
      add_sent_q <= add_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_seq_calibrated_valid <= 1'b0;
    end else if (cal_seq_calibrated_valid || add_take) begin
      cal_seq_calibrated_valid <= add_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_seq_calibrated_tag <= '0;
    end else if (add_take) begin
      cal_seq_calibrated_tag <= counts_sample_q.tag;
    end
  end

  // P and step record per page type; a clear in the same cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (regs_cal_clear_valid || (add_take && !record_same)) begin
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        if (regs_cal_clear_valid && regs_cal_clear_mask[ptype]) begin
          record_q[ptype] <= '0;
        end else if (add_take && !record_same && counts_sample_q.ptype == PTYPE_W'(ptype)) begin
          record_q[ptype] <= '{
              valid: 1'b1,
              pairs: counts_sample_q.pairs,
              step: counts_sample_q.step
          };
        end
      end
    end
  end

  assign cal_regs_record = record_q;

  // samples added and dropped
  // A completion without a verdict drops its sample unless the job was aborted. A held and a
  // counted sample can end in the same cycle, so two drops can be added at once.
  logic                   ended_aborted;
  logic                   held_lost;
  logic                   counts_lost;
  logic [            1:0] drop_count;
  logic [  CAL_COUNT_W:0] dropped_sum;
  logic [CAL_COUNT_W-1:0] added_q;
  logic [CAL_COUNT_W-1:0] dropped_q;

  assign ended_aborted = seq_out_cmd.cpl.status == CPL_ABORTED;
  assign held_lost = held_ended && !ended_aborted;
  assign counts_lost = counts_ended && !ended_aborted;
  assign drop_count = 2'(sample_drop) + 2'(held_lost) + 2'(counts_lost);
  assign dropped_sum = {1'b0, dropped_q} + (CAL_COUNT_W + 1)'(drop_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q   <= '0;
      dropped_q <= '0;
    end else if (regs_cal_samples_clear) begin
      added_q   <= '0;
      dropped_q <= '0;
    end else if (add_take || drop_count != '0) begin
      if (add_take && added_q != '1) begin
        added_q <= added_q + 1'b1;
      end
      if (drop_count != '0) begin
        dropped_q <= dropped_sum[CAL_COUNT_W] ? '1 : dropped_sum[CAL_COUNT_W-1:0];
      end
    end
  end

  // row clears of CAL_CLEAR and of the post-reset initialization
  logic [ CAL_ROWS-1:0] clear_rows_q;
  logic [ CAL_ROWS-1:0] clear_request;
  logic [CAL_ROW_W-1:0] clear_row;
  logic                 clear_valid;
  logic                 clear_ready;
  logic                 clear_fire;
  logic                 init_done_q;

  always_comb begin
    clear_request = '0;
    for (int row = 0; row < CAL_ROWS; row++) begin
      clear_request[row] = regs_cal_clear_valid && regs_cal_clear_mask[row/NUM_BUCKETS];
    end
  end

  always_comb begin
    clear_row = '0;
    for (int row = CAL_ROWS - 1; row >= 0; row--) begin
      if (clear_rows_q[row]) begin
        clear_row = CAL_ROW_W'(row);
      end
    end
  end

  assign clear_valid = (clear_rows_q != '0) && !add_pending;
  assign clear_fire  = clear_valid && clear_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_rows_q <= '1;
    end else if (clear_fire || regs_cal_clear_valid) begin
      clear_rows_q <= (clear_rows_q & ~(CAL_ROWS'(clear_fire) << clear_row)) | clear_request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (!init_done_q && clear_rows_q == '0) begin
      init_done_q <= 1'b1;
    end
  end

  assign cal_init_done = init_done_q;

  // apply
  logic                                      fit_rd_valid;
  logic [      CAL_ROW_W-1:0]                fit_rd_row;
  logic                                      fit_rd_ready;
  logic                                      hist_fit_rd_valid;
  logic                                      hist_fit_rd_ready;
  logic                                      fit_row_valid;
  logic [       CAL_BINS-1:0][CAL_BIN_W-1:0] fit_row;
  logic                                      fit_busy;
  logic [CAL_ROW_COUNT_W-1:0]                fit_rows_written;
  logic [CAL_ROW_COUNT_W-1:0]                fit_rows_skipped;
  logic [     NUM_PTYPES-1:0]                fit_ptypes_skipped;

  assign hist_fit_rd_valid = fit_rd_valid && !add_pending;
  assign fit_rd_ready = hist_fit_rd_ready && !add_pending;

  ugr_cal_fit u_fit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_cal_apply_valid    (regs_cal_apply_valid),
      .regs_cal_apply_mask     (regs_cal_apply_mask),
      .regs_cal_scale          (regs_cal_cfg.scale),
      .regs_cal_min            (regs_cal_cfg.min),
      .cal_record              (record_q),
      .regs_cal_shadow_soft_cfg(regs_cal_shadow_soft_cfg),
      .fit_rd_valid            (fit_rd_valid),
      .fit_rd_row              (fit_rd_row),
      .fit_rd_ready            (fit_rd_ready),
      .fit_row_valid           (fit_row_valid),
      .fit_row                 (fit_row),
      .cal_regs_llr_wr_valid   (cal_regs_llr_wr_valid),
      .cal_regs_llr_wr         (cal_regs_llr_wr),
      .fit_busy                (fit_busy),
      .fit_rows_written        (fit_rows_written),
      .fit_rows_skipped        (fit_rows_skipped),
      .fit_ptypes_skipped      (fit_ptypes_skipped)
  );

  // histogram port
  ugr_cal_hist u_hist (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_cal_age         (regs_cal_cfg.age),
      .add_valid            (add_valid),
      .add_reset            (add_reset_q),
      .add_row              (add_row_q),
      .add_counts           (add_counts_q),
      .add_ready            (add_ready),
      .add_done             (add_done),
      .clear_valid          (clear_valid),
      .clear_row            (clear_row),
      .clear_ready          (clear_ready),
      .fit_rd_valid         (hist_fit_rd_valid),
      .fit_rd_row           (fit_rd_row),
      .fit_rd_ready         (hist_fit_rd_ready),
      .fit_row_valid        (fit_row_valid),
      .fit_row              (fit_row),
      .regs_cal_bin_rd_valid(regs_cal_bin_rd_valid),
      .regs_cal_bin_rd      (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready(cal_regs_bin_rd_ready),
      .cal_regs_bin_rvalid  (cal_regs_bin_rvalid),
      .cal_regs_bin_rdata   (cal_regs_bin_rdata)
  );

  assign cal_regs_status = '{
          busy: fit_busy,
          clear_busy: clear_rows_q != '0,
          rows_written: fit_rows_written,
          rows_skipped: fit_rows_skipped,
          ptypes_skipped: fit_ptypes_skipped,
          added: added_q,
          dropped: dropped_q
      };

  logic unused;
  assign unused = ^{
    seq_ms_req,
    llr_cal_col.last,
    verify_cal_pair,
    verify_seq_verdict.out_slot,
    seq_out_cmd,
    regs_epoch_active.number
  };

endmodule
