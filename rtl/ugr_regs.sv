module ugr_regs
  import ugr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic top_init_done,
    output logic regs_init_done,

    // apb
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    input  logic [APB_PROT_W-1:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,
    output logic                  irq,

    // channel control and epochs
    output chan_cmd_t       regs_intake_chan_cmd,
    output epoch_t          regs_epoch_active,
    output logic            regs_epoch_valid,
    input  logic            intake_regs_admit_valid,
    input  slot_t           intake_regs_admit_slot,
    input  chan_state_vec_t intake_regs_chan_state,
    input  logic            intake_regs_dup_tag,
    input  logic            out_regs_live_dec_valid,
    input  slot_t           out_regs_live_dec_slot,
    input  logic            out_regs_xfer_error,

    // retry table and settings for ugr_seq
    input  logic                          seq_regs_retry_valid,
    input  retry_rd_req_t                 seq_regs_retry_req,
    output offsets_t                      regs_seq_retry_offsets,
    output retry_rows_t                   regs_seq_retry_rows,
    output soft_cfg_vec_t                 regs_seq_soft_cfg,
    output timeout_t                      regs_seq_sense_timeout,
    output timeout_t                      regs_seq_cancel_timeout,
    input  logic                          seq_regs_sense_timeout,
    input  logic          [NUM_CHANS-1:0] seq_regs_cancel_timeout,
    input  logic          [NUM_CHANS-1:0] seq_regs_chan_synced,
    input  logic          [NUM_CHANS-1:0] seq_regs_flush_done,

    // sense buffer events
    input logic [NUM_CHANS-1:0] sbuf_regs_stale,
    input logic [NUM_CHANS-1:0] sbuf_regs_malformed,

    // code shadow and compile
    output logic                              regs_code_shadow_valid,
    output code_shadow_req_t                  regs_code_shadow_req,
    input  logic                              code_regs_shadow_ready,
    input  logic                              code_regs_shadow_rvalid,
    input  logic             [APB_DATA_W-1:0] code_regs_shadow_rdata,
    output logic                              regs_code_compile_valid,
    output slot_t                             regs_code_compile_slot,
    input  logic                              code_regs_compile_done,
    input  code_err_e                         code_regs_compile_error,

    // llr table and settings
    input  logic                          llr_regs_table_valid,
    input  llr_rd_req_t                   llr_regs_table_req,
    output llr_row_t                      regs_llr_table_row,
    output logic        [    PRIOR_W-1:0] regs_llr_prior,
    output logic        [BIT_COUNT_W-1:0] regs_llr_erased_thresh,

    // level tracking settings and history clear
    output logic         [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift,
    output est_cfg_vec_t                          regs_track_est_cfg,
    output logic                                  regs_track_clear,
    input  logic                                  track_regs_clear_busy,

    // stripe slots
    input  stripe_status_vec_t               xor_slot_status,
    output logic                             regs_xor_open_valid,
    output stripe_open_t                     regs_xor_open,
    output logic               [STRIPES-1:0] regs_xor_close,
    input  logic               [STRIPES-1:0] intake_regs_stripe_held,
    input  logic                             seq_regs_stripe_error,

    // per-die statistics
    output logic                   regs_verify_stat_valid,
    output stat_req_t              regs_verify_stat_req,
    input  logic      [STAT_W-1:0] verify_regs_stat_rdata,

    // output addresses
    output logic [AXI_ADDR_W-1:0] regs_out_data_base,
    output logic [AXI_ADDR_W-1:0] regs_out_meta_base,

    // online llr calibration
    output cal_cfg_t                         regs_cal_cfg,
    output logic                             regs_cal_apply_valid,
    output logic            [NUM_PTYPES-1:0] regs_cal_apply_mask,
    output logic                             regs_cal_clear_valid,
    output logic            [NUM_PTYPES-1:0] regs_cal_clear_mask,
    output logic                             regs_cal_samples_clear,
    output soft_cfg_t       [NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg,
    input  cal_status_t                      cal_regs_status,
    input  cal_record_vec_t                  cal_regs_record,
    output logic                             regs_cal_bin_rd_valid,
    output cal_bin_rd_t                      regs_cal_bin_rd,
    input  logic                             cal_regs_bin_rd_ready,
    input  logic                             cal_regs_bin_rvalid,
    input  logic            [ CAL_BIN_W-1:0] cal_regs_bin_rdata,
    input  logic                             cal_regs_llr_wr_valid,
    input  cal_llr_wr_t                      cal_regs_llr_wr
);

  localparam int unsigned BASE_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam int unsigned DATA_BASE_ZERO_W = $clog2(DATA_STRIDE);
  localparam int unsigned META_BASE_ZERO_W = $clog2(META_STRIDE);
  localparam int unsigned HIST_CFG_W = HIST_GROUP_SHIFT_W;
  localparam logic [BIT_COUNT_W-1:0] ERASED_THRESH_RESET = BIT_COUNT_W'(ERASED_THRESH_DEFAULT);

  // register write strobes
  logic                                                   wr_commit;
  logic                                                   wr_retired;
  logic                                                   wr_irq_status;
  logic                                                   wr_irq_enable;
  logic                                                   wr_data_base_lo;
  logic                                                   wr_data_base_hi;
  logic                                                   wr_meta_base_lo;
  logic                                                   wr_meta_base_hi;
  logic                                                   wr_sense_timeout;
  logic                                                   wr_cancel_timeout;
  logic                                                   wr_erased_thresh;
  logic                                                   wr_hist_cfg;
  logic       [NUM_ERR_COUNTERS-1:0]                      wr_err;
  chan_cmd_t                                              chan_cmd_d;
  logic                                                   chan_cmd_en;
  logic                                                   track_clear_en;

  // registers
  logic       [         EPOCH_W-1:0]                      retired_epoch_q;
  logic       [      APB_DATA_W-1:0]                      data_base_lo_q;
  logic       [       BASE_HI_W-1:0]                      data_base_hi_q;
  logic       [      APB_DATA_W-1:0]                      meta_base_lo_q;
  logic       [       BASE_HI_W-1:0]                      meta_base_hi_q;
  timeout_t                                               sense_timeout_q;
  timeout_t                                               cancel_timeout_q;
  logic       [     BIT_COUNT_W-1:0]                      erased_thresh_q;
  logic       [      HIST_CFG_W-1:0]                      hist_cfg_q;
  logic       [NUM_ERR_COUNTERS-1:0][UGR_ERR_COUNT_W-1:0] err_count_q;
  logic       [       NUM_CHANS-1:0]                      cancel_error_q;
  logic       [       UGR_IRQ_W-1:0]                      irq_status_q;
  logic       [       UGR_IRQ_W-1:0]                      irq_enable_q;

  // epochs and commit
  logic                                                   epoch_busy;
  logic                                                   epoch_copying;
  logic                                                   epoch_waiting;
  logic                                                   epoch_error;
  code_err_e                                              epoch_cause;
  logic                                                   epoch_done_pulse;
  logic                                                   epoch_error_pulse;
  logic                                                   epoch_tables_copy_start;
  slot_t                                                  epoch_tables_copy_slot;
  epoch_t                                                 epoch_active;
  logic                                                   epoch_valid;
  slot_t                                                  epoch_slot_draining;
  slot_t                                                  epoch_slot_staging;
  logic       [         EPOCH_W-1:0]                      epoch_drain_number;
  logic       [          LIVE_W-1:0]                      epoch_drain_live;
  logic       [       NUM_SLOTS-1:0][         LIVE_W-1:0] epoch_live;
  logic                                                   epoch_swap;
  logic                                                   retired_flag;

  // tables
  logic                                                   tables_init_done;
  logic                                                   tables_epoch_copy_done;
  logic                                                   tables_apb_read_grant;
  logic       [      APB_DATA_W-1:0]                      tables_apb_rdata;
  logic       [      NUM_PTYPES-1:0][  RETRY_COUNT_W-1:0] tables_apb_retry_rows;
  est_cfg_t   [      NUM_PTYPES-1:0]                      tables_apb_est_cfg;
  soft_cfg_t  [      NUM_PTYPES-1:0]                      tables_apb_soft_cfg;
  logic                                                   apb_tables_retry_write;
  logic                                                   apb_tables_retry_read;
  logic                                                   apb_tables_llr_write;
  logic                                                   apb_tables_llr_read;
  logic                                                   apb_tables_retry_cfg_write;
  logic                                                   apb_tables_llr_cfg_write;
  logic                                                   apb_tables_llr_prior_write;
  prior_row_t [      NUM_PTYPES-1:0]                      tables_apb_prior;

  // stripe registers
  logic                                                   apb_stripe_open_write;
  logic                                                   apb_stripe_close_write;
  logic       [        STRIPE_W-1:0]                      apb_stripe_slot;
  logic                                                   stripe_apb_open_refused;
  logic       [      APB_DATA_W-1:0]                      stripe_apb_open_rdata;
  logic       [      APB_DATA_W-1:0]                      stripe_apb_status_rdata;

  // calibration registers
  logic                                                   apb_cal_select;
  logic       [      APB_ADDR_W-1:0]                      apb_cal_addr;
  logic                                                   apb_cal_write;
  logic                                                   cal_apb_refused;
  logic       [      APB_DATA_W-1:0]                      cal_apb_rdata;
  logic                                                   cal_apply_running;
  logic       [         PTYPE_W-1:0]                      apb_tables_ptype;
  logic       [     RETRY_ROW_W-1:0]                      apb_tables_row;
  logic       [        BUCKET_W-1:0]                      apb_tables_bucket;
  logic                                                   apb_tables_half;

  logic                                                   unused;

  // Strobes and protection are ignored, and the slot roles, live counts and swap feed the
  // checker. ugr_llr alone acts on the assist flag and stripe slot of a table read.
  assign unused = ^{
    apb_pstrb,
    apb_pprot,
    llr_regs_table_req.assist.valid,
    llr_regs_table_req.assist.slot,
    epoch_slot_draining,
    epoch_slot_staging,
    epoch_live,
    epoch_swap
  };

  // plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_epoch_q <= '0;
    end else if (wr_retired) begin
      retired_epoch_q <= apb_pwdata[UGR_RETIRED_NUMBER_LSB+:UGR_RETIRED_NUMBER_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_base_lo_q <= '0;
    end else if (wr_data_base_lo) begin
      data_base_lo_q <= apb_pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_base_hi_q <= '0;
    end else if (wr_data_base_hi) begin
      data_base_hi_q <= apb_pwdata[UGR_DATA_BASE_HI_ADDR_LSB+:UGR_DATA_BASE_HI_ADDR_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_base_lo_q <= '0;
    end else if (wr_meta_base_lo) begin
      meta_base_lo_q <= apb_pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_base_hi_q <= '0;
    end else if (wr_meta_base_hi) begin
      meta_base_hi_q <= apb_pwdata[UGR_META_BASE_HI_ADDR_LSB+:UGR_META_BASE_HI_ADDR_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_timeout_q <= '0;
    end else if (wr_sense_timeout) begin
      sense_timeout_q <= apb_pwdata[UGR_SENSE_TIMEOUT_UNITS_LSB+:UGR_SENSE_TIMEOUT_UNITS_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_timeout_q <= '0;
    end else if (wr_cancel_timeout) begin
      cancel_timeout_q <= apb_pwdata[UGR_CANCEL_TIMEOUT_UNITS_LSB+:UGR_CANCEL_TIMEOUT_UNITS_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_thresh_q <= ERASED_THRESH_RESET;
    end else if (wr_erased_thresh) begin
      erased_thresh_q <= apb_pwdata[UGR_ERASED_THRESH_COUNT_LSB+:UGR_ERASED_THRESH_COUNT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_cfg_q <= '0;
    end else if (wr_hist_cfg) begin
      hist_cfg_q <= apb_pwdata[UGR_HIST_CFG_GROUP_SHIFT_LSB+:UGR_HIST_CFG_GROUP_SHIFT_W];
    end
  end

  // history clear pulse, the cycle after the write
  assign track_clear_en = wr_hist_cfg || regs_track_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_track_clear <= 1'b0;
    end else if (track_clear_en) begin
      regs_track_clear <= wr_hist_cfg && apb_pwdata[UGR_HIST_CFG_CLEAR_LSB];
    end
  end

  // channel commands are one-cycle pulses after the write
  assign chan_cmd_en = (chan_cmd_d != '0) || (regs_intake_chan_cmd != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_intake_chan_cmd <= '0;
    end else if (chan_cmd_en) begin
      regs_intake_chan_cmd <= chan_cmd_d;
    end
  end

  // static settings
  assign regs_epoch_active = epoch_active;
  assign regs_epoch_valid = epoch_valid;
  assign regs_seq_sense_timeout = sense_timeout_q;
  assign regs_seq_cancel_timeout = cancel_timeout_q;
  assign regs_llr_erased_thresh = erased_thresh_q;
  assign regs_track_group_shift = hist_cfg_q;
  assign regs_out_data_base = {
    data_base_hi_q, data_base_lo_q[APB_DATA_W-1:DATA_BASE_ZERO_W], DATA_BASE_ZERO_W'(0)
  };
  assign regs_out_meta_base = {
    meta_base_hi_q, meta_base_lo_q[APB_DATA_W-1:META_BASE_ZERO_W], META_BASE_ZERO_W'(0)
  };
  assign regs_init_done = tables_init_done;
  assign regs_cal_shadow_soft_cfg = tables_apb_soft_cfg;

  ugr_regs_apb #(
      .BASE_HI_W(BASE_HI_W)
  ) u_apb (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .top_init_done                (top_init_done),
      .apb_paddr                    (apb_paddr),
      .apb_psel                     (apb_psel),
      .apb_penable                  (apb_penable),
      .apb_pwrite                   (apb_pwrite),
      .apb_pwdata                   (apb_pwdata),
      .apb_pready                   (apb_pready),
      .apb_prdata                   (apb_prdata),
      .apb_pslverr                  (apb_pslverr),
      .apb_regs_retired_write       (wr_retired),
      .apb_regs_data_base_lo_write  (wr_data_base_lo),
      .apb_regs_data_base_hi_write  (wr_data_base_hi),
      .apb_regs_meta_base_lo_write  (wr_meta_base_lo),
      .apb_regs_meta_base_hi_write  (wr_meta_base_hi),
      .apb_regs_sense_timeout_write (wr_sense_timeout),
      .apb_regs_cancel_timeout_write(wr_cancel_timeout),
      .apb_regs_erased_thresh_write (wr_erased_thresh),
      .apb_regs_hist_cfg_write      (wr_hist_cfg),
      .apb_regs_chan_cmd            (chan_cmd_d),
      .apb_epoch_commit             (wr_commit),
      .apb_events_irq_status_write  (wr_irq_status),
      .apb_events_irq_enable_write  (wr_irq_enable),
      .apb_events_err_write         (wr_err),
      .regs_apb_retired_number      (retired_epoch_q),
      .regs_apb_data_base_lo        (data_base_lo_q),
      .regs_apb_data_base_hi        (data_base_hi_q),
      .regs_apb_meta_base_lo        (meta_base_lo_q),
      .regs_apb_meta_base_hi        (meta_base_hi_q),
      .regs_apb_sense_timeout       (sense_timeout_q),
      .regs_apb_cancel_timeout      (cancel_timeout_q),
      .regs_apb_erased_thresh       (erased_thresh_q),
      .regs_apb_hist_cfg            (hist_cfg_q),
      .events_irq_status            (irq_status_q),
      .events_irq_enable            (irq_enable_q),
      .events_err_count             (err_count_q),
      .events_cancel_error          (cancel_error_q),
      .intake_regs_chan_state       (intake_regs_chan_state),
      .seq_regs_chan_synced         (seq_regs_chan_synced),
      .track_regs_clear_busy        (track_regs_clear_busy),
      .epoch_busy                   (epoch_busy),
      .epoch_copying                (epoch_copying),
      .epoch_waiting                (epoch_waiting),
      .epoch_error                  (epoch_error),
      .epoch_cause                  (epoch_cause),
      .epoch_active                 (epoch_active),
      .epoch_valid                  (epoch_valid),
      .epoch_drain_number           (epoch_drain_number),
      .epoch_drain_live             (epoch_drain_live),
      .epoch_retired                (retired_flag),
      .apb_tables_retry_write       (apb_tables_retry_write),
      .apb_tables_retry_read        (apb_tables_retry_read),
      .apb_tables_llr_write         (apb_tables_llr_write),
      .apb_tables_llr_read          (apb_tables_llr_read),
      .apb_tables_retry_cfg_write   (apb_tables_retry_cfg_write),
      .apb_tables_llr_cfg_write     (apb_tables_llr_cfg_write),
      .apb_tables_llr_prior_write   (apb_tables_llr_prior_write),
      .apb_tables_ptype             (apb_tables_ptype),
      .apb_tables_row               (apb_tables_row),
      .apb_tables_bucket            (apb_tables_bucket),
      .apb_tables_half              (apb_tables_half),
      .tables_apb_read_grant        (tables_apb_read_grant),
      .tables_apb_rdata             (tables_apb_rdata),
      .tables_apb_retry_rows        (tables_apb_retry_rows),
      .tables_apb_est_cfg           (tables_apb_est_cfg),
      .tables_apb_soft_cfg          (tables_apb_soft_cfg),
      .tables_apb_prior             (tables_apb_prior),
      .apb_stripe_open_write        (apb_stripe_open_write),
      .apb_stripe_close_write       (apb_stripe_close_write),
      .apb_stripe_slot              (apb_stripe_slot),
      .stripe_apb_open_refused      (stripe_apb_open_refused),
      .stripe_apb_open_rdata        (stripe_apb_open_rdata),
      .stripe_apb_status_rdata      (stripe_apb_status_rdata),
      .regs_code_shadow_valid       (regs_code_shadow_valid),
      .regs_code_shadow_req         (regs_code_shadow_req),
      .code_regs_shadow_ready       (code_regs_shadow_ready),
      .code_regs_shadow_rvalid      (code_regs_shadow_rvalid),
      .code_regs_shadow_rdata       (code_regs_shadow_rdata),
      .regs_verify_stat_valid       (regs_verify_stat_valid),
      .regs_verify_stat_req         (regs_verify_stat_req),
      .verify_regs_stat_rdata       (verify_regs_stat_rdata),
      .apb_cal_select               (apb_cal_select),
      .apb_cal_addr                 (apb_cal_addr),
      .apb_cal_write                (apb_cal_write),
      .cal_apb_refused              (cal_apb_refused),
      .cal_apb_rdata                (cal_apb_rdata),
      .cal_apply_running            (cal_apply_running),
      .regs_cal_bin_rd_valid        (regs_cal_bin_rd_valid),
      .regs_cal_bin_rd              (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready        (cal_regs_bin_rd_ready),
      .cal_regs_bin_rvalid          (cal_regs_bin_rvalid),
      .cal_regs_bin_rdata           (cal_regs_bin_rdata)
  );


  ugr_regs_epoch u_epoch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_epoch_commit        (wr_commit),
      .epoch_busy              (epoch_busy),
      .epoch_copying           (epoch_copying),
      .epoch_waiting           (epoch_waiting),
      .epoch_error             (epoch_error),
      .epoch_cause             (epoch_cause),
      .epoch_done_pulse        (epoch_done_pulse),
      .epoch_error_pulse       (epoch_error_pulse),
      .epoch_tables_copy_start (epoch_tables_copy_start),
      .epoch_tables_copy_slot  (epoch_tables_copy_slot),
      .tables_epoch_copy_done  (tables_epoch_copy_done),
      .regs_code_compile_valid (regs_code_compile_valid),
      .regs_code_compile_slot  (regs_code_compile_slot),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .intake_regs_admit_valid (intake_regs_admit_valid),
      .intake_regs_admit_slot  (intake_regs_admit_slot),
      .out_regs_live_dec_valid (out_regs_live_dec_valid),
      .out_regs_live_dec_slot  (out_regs_live_dec_slot),
      .epoch_active            (epoch_active),
      .epoch_valid             (epoch_valid),
      .epoch_slot_draining     (epoch_slot_draining),
      .epoch_slot_staging      (epoch_slot_staging),
      .epoch_drain_number      (epoch_drain_number),
      .epoch_drain_live        (epoch_drain_live),
      .epoch_live              (epoch_live),
      .epoch_swap              (epoch_swap),
      .apb_epoch_retired_number(retired_epoch_q),
      .epoch_retired           (retired_flag)
  );

  ugr_regs_tables u_tables (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tables_init_done          (tables_init_done),
      .apb_tables_retry_write    (apb_tables_retry_write),
      .apb_tables_retry_read     (apb_tables_retry_read),
      .apb_tables_llr_write      (apb_tables_llr_write),
      .apb_tables_llr_read       (apb_tables_llr_read),
      .apb_tables_retry_cfg_write(apb_tables_retry_cfg_write),
      .apb_tables_llr_cfg_write  (apb_tables_llr_cfg_write),
      .apb_tables_llr_prior_write(apb_tables_llr_prior_write),
      .apb_tables_ptype          (apb_tables_ptype),
      .apb_tables_row            (apb_tables_row),
      .apb_tables_bucket         (apb_tables_bucket),
      .apb_tables_half           (apb_tables_half),
      .apb_tables_wdata          (apb_pwdata),
      .tables_apb_read_grant     (tables_apb_read_grant),
      .tables_apb_rdata          (tables_apb_rdata),
      .cal_regs_llr_wr_valid     (cal_regs_llr_wr_valid),
      .cal_regs_llr_wr           (cal_regs_llr_wr),
      .tables_apb_retry_rows     (tables_apb_retry_rows),
      .tables_apb_est_cfg        (tables_apb_est_cfg),
      .tables_apb_soft_cfg       (tables_apb_soft_cfg),
      .tables_apb_prior          (tables_apb_prior),
      .epoch_tables_copy_start   (epoch_tables_copy_start),
      .epoch_tables_copy_slot    (epoch_tables_copy_slot),
      .tables_epoch_copy_done    (tables_epoch_copy_done),
      .seq_regs_retry_valid      (seq_regs_retry_valid),
      .seq_regs_retry_req        (seq_regs_retry_req),
      .regs_seq_retry_offsets    (regs_seq_retry_offsets),
      .llr_regs_table_valid      (llr_regs_table_valid),
      .llr_regs_table_req        (llr_regs_table_req),
      .regs_llr_table_row        (regs_llr_table_row),
      .regs_llr_prior            (regs_llr_prior),
      .regs_seq_retry_rows       (regs_seq_retry_rows),
      .regs_seq_soft_cfg         (regs_seq_soft_cfg),
      .regs_track_est_cfg        (regs_track_est_cfg)
  );

  ugr_regs_cal u_cal (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_cal_select        (apb_cal_select),
      .apb_cal_addr          (apb_cal_addr),
      .apb_cal_wdata         (apb_pwdata),
      .apb_cal_write         (apb_cal_write),
      .epoch_copying         (epoch_copying),
      .cal_apb_refused       (cal_apb_refused),
      .cal_apb_rdata         (cal_apb_rdata),
      .cal_apply_running     (cal_apply_running),
      .regs_cal_cfg          (regs_cal_cfg),
      .regs_cal_apply_valid  (regs_cal_apply_valid),
      .regs_cal_apply_mask   (regs_cal_apply_mask),
      .regs_cal_clear_valid  (regs_cal_clear_valid),
      .regs_cal_clear_mask   (regs_cal_clear_mask),
      .regs_cal_samples_clear(regs_cal_samples_clear),
      .cal_regs_status       (cal_regs_status),
      .cal_regs_record       (cal_regs_record)
  );

  ugr_regs_stripe u_stripe (
      .apb_stripe_open_write  (apb_stripe_open_write),
      .apb_stripe_close_write (apb_stripe_close_write),
      .apb_stripe_slot        (apb_stripe_slot),
      .apb_stripe_wdata       (apb_pwdata),
      .stripe_apb_open_refused(stripe_apb_open_refused),
      .stripe_apb_open_rdata  (stripe_apb_open_rdata),
      .stripe_apb_status_rdata(stripe_apb_status_rdata),
      .xor_slot_status        (xor_slot_status),
      .regs_xor_open_valid    (regs_xor_open_valid),
      .regs_xor_open          (regs_xor_open),
      .regs_xor_close         (regs_xor_close),
      .intake_regs_stripe_held(intake_regs_stripe_held)
  );

  ugr_regs_events u_events (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_events_wdata           (apb_pwdata[UGR_IRQ_W-1:0]),
      .apb_events_irq_status_write(wr_irq_status),
      .apb_events_irq_enable_write(wr_irq_enable),
      .apb_events_err_write       (wr_err),
      .apb_events_flush           (regs_intake_chan_cmd.flush),
      .apb_events_stop            (regs_intake_chan_cmd.quiesce | regs_intake_chan_cmd.abort_jobs),
      .epoch_done_pulse           (epoch_done_pulse),
      .epoch_error_pulse          (epoch_error_pulse),
      .intake_regs_dup_tag        (intake_regs_dup_tag),
      .intake_regs_chan_state     (intake_regs_chan_state),
      .out_regs_xfer_error        (out_regs_xfer_error),
      .seq_regs_sense_timeout     (seq_regs_sense_timeout),
      .seq_regs_cancel_timeout    (seq_regs_cancel_timeout),
      .seq_regs_flush_done        (seq_regs_flush_done),
      .sbuf_regs_stale            (sbuf_regs_stale),
      .sbuf_regs_malformed        (sbuf_regs_malformed),
      .seq_regs_stripe_error      (seq_regs_stripe_error),
      .events_irq_status          (irq_status_q),
      .events_irq_enable          (irq_enable_q),
      .events_err_count           (err_count_q),
      .events_cancel_error        (cancel_error_q),
      .irq                        (irq)
  );

endmodule
