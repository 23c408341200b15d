module ugr_regs_apb
  import ugr_pkg::*;
#(
    parameter int unsigned BASE_HI_W = AXI_ADDR_W - APB_DATA_W
) (
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // apb
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // plain register writes
    output logic                             apb_regs_retired_write,
    output logic                             apb_regs_data_base_lo_write,
    output logic                             apb_regs_data_base_hi_write,
    output logic                             apb_regs_meta_base_lo_write,
    output logic                             apb_regs_meta_base_hi_write,
    output logic                             apb_regs_sense_timeout_write,
    output logic                             apb_regs_cancel_timeout_write,
    output logic                             apb_regs_erased_thresh_write,
    output logic                             apb_regs_hist_cfg_write,
    output chan_cmd_t                        apb_regs_chan_cmd,
    output logic                             apb_epoch_commit,
    output logic                             apb_events_irq_status_write,
    output logic                             apb_events_irq_enable_write,
    output logic      [NUM_ERR_COUNTERS-1:0] apb_events_err_write,

    // register contents
    input logic            [           EPOCH_W-1:0]                      regs_apb_retired_number,
    input logic            [        APB_DATA_W-1:0]                      regs_apb_data_base_lo,
    input logic            [         BASE_HI_W-1:0]                      regs_apb_data_base_hi,
    input logic            [        APB_DATA_W-1:0]                      regs_apb_meta_base_lo,
    input logic            [         BASE_HI_W-1:0]                      regs_apb_meta_base_hi,
    input timeout_t                                                      regs_apb_sense_timeout,
    input timeout_t                                                      regs_apb_cancel_timeout,
    input logic            [       BIT_COUNT_W-1:0]                      regs_apb_erased_thresh,
    input logic            [HIST_GROUP_SHIFT_W-1:0]                      regs_apb_hist_cfg,
    input logic            [         UGR_IRQ_W-1:0]                      events_irq_status,
    input logic            [         UGR_IRQ_W-1:0]                      events_irq_enable,
    input logic            [  NUM_ERR_COUNTERS-1:0][UGR_ERR_COUNT_W-1:0] events_err_count,
    input logic            [         NUM_CHANS-1:0]                      events_cancel_error,
    input chan_state_vec_t                                               intake_regs_chan_state,
    input logic            [         NUM_CHANS-1:0]                      seq_regs_chan_synced,
    input logic                                                          track_regs_clear_busy,

    // epoch state
    input logic                    epoch_busy,
    input logic                    epoch_copying,
    input logic                    epoch_waiting,
    input logic                    epoch_error,
    input code_err_e               epoch_cause,
    input epoch_t                  epoch_active,
    input logic                    epoch_valid,
    input logic      [EPOCH_W-1:0] epoch_drain_number,
    input logic      [ LIVE_W-1:0] epoch_drain_live,
    input logic                    epoch_retired,

    // retry and llr shadows
    output logic                                            apb_tables_retry_write,
    output logic                                            apb_tables_retry_read,
    output logic                                            apb_tables_llr_write,
    output logic                                            apb_tables_llr_read,
    output logic                                            apb_tables_retry_cfg_write,
    output logic                                            apb_tables_llr_cfg_write,
    output logic                                            apb_tables_llr_prior_write,
    output logic       [    PTYPE_W-1:0]                    apb_tables_ptype,
    output logic       [RETRY_ROW_W-1:0]                    apb_tables_row,
    output logic       [   BUCKET_W-1:0]                    apb_tables_bucket,
    output logic                                            apb_tables_half,
    input  logic                                            tables_apb_read_grant,
    input  logic       [ APB_DATA_W-1:0]                    tables_apb_rdata,
    input  logic       [ NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] tables_apb_retry_rows,
    input  est_cfg_t   [ NUM_PTYPES-1:0]                    tables_apb_est_cfg,
    input  soft_cfg_t  [ NUM_PTYPES-1:0]                    tables_apb_soft_cfg,
    input  prior_row_t [ NUM_PTYPES-1:0]                    tables_apb_prior,

    // stripe slots
    output logic                  apb_stripe_open_write,
    output logic                  apb_stripe_close_write,
    output logic [  STRIPE_W-1:0] apb_stripe_slot,
    input  logic                  stripe_apb_open_refused,
    input  logic [APB_DATA_W-1:0] stripe_apb_open_rdata,
    input  logic [APB_DATA_W-1:0] stripe_apb_status_rdata,

    // code shadow
    output logic                              regs_code_shadow_valid,
    output code_shadow_req_t                  regs_code_shadow_req,
    input  logic                              code_regs_shadow_ready,
    input  logic                              code_regs_shadow_rvalid,
    input  logic             [APB_DATA_W-1:0] code_regs_shadow_rdata,

    // statistics
    output logic                   regs_verify_stat_valid,
    output stat_req_t              regs_verify_stat_req,
    input  logic      [STAT_W-1:0] verify_regs_stat_rdata,

    // calibration registers and histogram bins
    output logic                         apb_cal_select,
    output logic        [APB_ADDR_W-1:0] apb_cal_addr,
    output logic                         apb_cal_write,
    input  logic                         cal_apb_refused,
    input  logic        [APB_DATA_W-1:0] cal_apb_rdata,
    input  logic                         cal_apply_running,
    output logic                         regs_cal_bin_rd_valid,
    output cal_bin_rd_t                  regs_cal_bin_rd,
    input  logic                         cal_regs_bin_rd_ready,
    input  logic                         cal_regs_bin_rvalid,
    input  logic        [ CAL_BIN_W-1:0] cal_regs_bin_rdata
);

  localparam int unsigned WORD_LSB = 2;

  // window geometry
  localparam int unsigned RETRY_PTYPE_LSB = $clog2(UGR_WIN_RETRY_PTYPE_STRIDE);
  localparam int unsigned RETRY_ROW_LSB = $clog2(UGR_WIN_RETRY_ROW_STRIDE);
  localparam int unsigned RETRY_CFG_PTYPE_LSB = $clog2(UGR_WIN_RETRY_CFG_PTYPE_STRIDE);
  localparam int unsigned LLR_PTYPE_LSB = $clog2(UGR_WIN_LLR_PTYPE_STRIDE);
  localparam int unsigned LLR_BUCKET_LSB = $clog2(UGR_WIN_LLR_BUCKET_STRIDE);
  localparam int unsigned LLR_HALF_LSB = WORD_LSB;
  localparam int unsigned LLR_CFG_PTYPE_LSB = $clog2(UGR_WIN_LLR_CFG_PTYPE_STRIDE);
  localparam int unsigned LLR_PRIOR_PTYPE_LSB = $clog2(UGR_WIN_LLR_PRIOR_PTYPE_STRIDE);
  localparam int unsigned CODE_ROW_LSB = $clog2(UGR_WIN_CODE_ROW_STRIDE);
  localparam int unsigned CODE_COL_LSB = $clog2(UGR_WIN_CODE_COL_STRIDE);
  localparam int unsigned RETRY_SPAN = NUM_PTYPES * UGR_WIN_RETRY_PTYPE_STRIDE;
  localparam int unsigned RETRY_CFG_SPAN = NUM_PTYPES * UGR_WIN_RETRY_CFG_PTYPE_STRIDE;
  localparam int unsigned LLR_SPAN = NUM_PTYPES * UGR_WIN_LLR_PTYPE_STRIDE;
  localparam int unsigned LLR_CFG_SPAN = NUM_PTYPES * UGR_WIN_LLR_CFG_PTYPE_STRIDE;
  localparam int unsigned LLR_PRIOR_SPAN = NUM_PTYPES * UGR_WIN_LLR_PRIOR_PTYPE_STRIDE;
  localparam int unsigned CODE_SPAN = ROWS_MAX * UGR_WIN_CODE_ROW_STRIDE;
  localparam int unsigned STATS_DIE_LSB = $clog2(UGR_WIN_STATS_DIE_STRIDE);
  localparam int unsigned STATS_COUNTER_LSB = $clog2(UGR_WIN_STATS_COUNTER_STRIDE);
  localparam int unsigned STATS_SPAN = NUM_DIES * UGR_WIN_STATS_DIE_STRIDE;
  localparam int unsigned STATS_WINDOW_COUNTER_W = $clog2(UGR_STAT_WINDOW_COUNTERS);
  localparam int unsigned STATS_PARITY_DIE_LSB = $clog2(UGR_WIN_STATS_PARITY_DIE_STRIDE);
  localparam int unsigned STATS_PARITY_SPAN = NUM_DIES * UGR_WIN_STATS_PARITY_DIE_STRIDE;
  localparam int unsigned STRIPE_SLOT_LSB = $clog2(UGR_REG_STRIPE_STRIDE);
  localparam int unsigned STRIPE_SPAN = STRIPES * UGR_REG_STRIPE_STRIDE;
  localparam int unsigned STAT_WAIT_W = $clog2(STAT_RD_LATENCY + 1);
  localparam int unsigned CAL_RECORD_SPAN = NUM_PTYPES * UGR_REG_CAL_RECORD_STRIDE;
  localparam int unsigned CAL_BIN_LSB = $clog2(UGR_WIN_CAL_BIN_BIN_STRIDE);
  localparam int unsigned CAL_ROW_LSB = $clog2(UGR_WIN_CAL_BIN_ROW_STRIDE);
  localparam int unsigned CAL_BIN_SPAN = CAL_ROWS * UGR_WIN_CAL_BIN_ROW_STRIDE;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_REG,
    TARGET_RETRY,
    TARGET_LLR,
    TARGET_CODE,
    TARGET_STATS,
    TARGET_CAL_BIN
  } apb_target_e;

  typedef struct packed {
    apb_target_e      target;
    logic             read_only;
    logic             shadow;
    logic             retry_cfg;
    logic             llr_cfg;
    logic             llr_prior;
    logic             stripe_open;
    logic             stripe_status;
    logic             stripe_close;
    logic             stat_parity;
    logic             commit;
    logic             cal;
    code_shadow_sel_e code_sel;
    logic             code_thresh;
  } apb_decode_t;

  typedef enum logic [3:0] {
    APB_IDLE,
    APB_DECODED,
    APB_TABLE_READ,
    APB_TABLE_DATA,
    APB_CODE_REQ,
    APB_CODE_WAIT,
    APB_STAT_WAIT,
    APB_BIN_REQ,
    APB_BIN_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e                            apb_state_q;
  apb_state_e                            apb_state_d;
  logic                                  apb_state_en;
  apb_decode_t                           decode;
  apb_decode_t                           decode_q;
  logic             [    APB_ADDR_W-1:0] addr_q;
  logic             [    APB_DATA_W-1:0] read_data;
  logic             [    APB_DATA_W-1:0] rdata_q;
  logic                                  rdata_en;
  logic                                  capture;
  logic                                  access;
  logic                                  range_bad;
  logic                                  refused;
  logic                                  llr_shadow;
  logic                                  immediate;
  logic                                  write_en;
  code_shadow_req_t                      code_req_q;
  logic                                  code_req_en;
  logic                                  stat_req_en;
  logic             [   STAT_WAIT_W-1:0] stat_wait_q;
  logic                                  stat_wait_en;
  logic             [STAT_COUNTER_W-1:0] stat_counter;

  function automatic logic in_window(input logic [APB_ADDR_W-1:0] addr,
                                     input logic [APB_ADDR_W-1:0] base, input int unsigned span);
    return (32'(addr) >= 32'(base)) && (32'(addr) < 32'(base) + span);
  endfunction

  function automatic logic is_reg(input logic [APB_ADDR_W-1:0] addr,
                                  input logic [APB_ADDR_W-1:0] offset);
    return (addr >> WORD_LSB) == (offset >> WORD_LSB);
  endfunction

  // address decode, used in the cycle the transfer is taken
  always_comb begin
    logic [APB_ADDR_W-1:0] code_offset;
    logic [     ROW_W-1:0] code_row;
    logic [     COL_W-1:0] code_col;

    decode = '{
        target: TARGET_NONE,
        read_only: 1'b0,
        shadow: 1'b0,
        retry_cfg: 1'b0,
        llr_cfg: 1'b0,
        llr_prior: 1'b0,
        stripe_open: 1'b0,
        stripe_status: 1'b0,
        stripe_close: 1'b0,
        stat_parity: 1'b0,
        commit: 1'b0,
        cal: 1'b0,
        code_sel: CODE_SHADOW_MATRIX,
        code_thresh: 1'b0
    };
    code_offset = apb_paddr - UGR_WIN_CODE;
    code_row = ROW_W'(code_offset >> CODE_ROW_LSB);
    code_col = COL_W'(code_offset >> CODE_COL_LSB);

    if (in_window(apb_paddr, UGR_WIN_RETRY, RETRY_SPAN)) begin
      decode.target = TARGET_RETRY;
      decode.shadow = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_RETRY_CFG, RETRY_CFG_SPAN)) begin
      decode.target = TARGET_REG;
      decode.shadow = 1'b1;
      decode.retry_cfg = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_LLR, LLR_SPAN)) begin
      decode.target = TARGET_LLR;
      decode.shadow = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_LLR_CFG, LLR_CFG_SPAN)) begin
      decode.target  = TARGET_REG;
      decode.shadow  = 1'b1;
      decode.llr_cfg = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_LLR_PRIOR, LLR_PRIOR_SPAN)) begin
      decode.target    = TARGET_REG;
      decode.shadow    = 1'b1;
      decode.llr_prior = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_STATS, STATS_SPAN)) begin
      decode.target = TARGET_STATS;
    end else if (in_window(apb_paddr, UGR_WIN_STATS_PARITY, STATS_PARITY_SPAN)) begin
      decode.target      = TARGET_STATS;
      decode.stat_parity = 1'b1;
    end else if (in_window(apb_paddr, UGR_REG_STRIPE_OPEN, STRIPE_SPAN)) begin
      decode.target      = TARGET_REG;
      decode.stripe_open = 1'b1;
    end else if (in_window(apb_paddr, UGR_REG_STRIPE_STATUS, STRIPE_SPAN)) begin
      decode.target        = TARGET_REG;
      decode.read_only     = 1'b1;
      decode.stripe_status = 1'b1;
    end else if (is_reg(apb_paddr, UGR_REG_STRIPE_CLOSE)) begin
      decode.target       = TARGET_REG;
      decode.stripe_close = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_CAL_BIN, CAL_BIN_SPAN)) begin
      decode.target    = TARGET_CAL_BIN;
      decode.read_only = 1'b1;
    end else if (is_reg(
            apb_paddr, UGR_REG_CAL_STATUS
        ) || in_window(
            apb_paddr, UGR_REG_CAL_RECORD, CAL_RECORD_SPAN
        )) begin
      decode.target    = TARGET_REG;
      decode.read_only = 1'b1;
      decode.cal       = 1'b1;
    end else if (is_reg(
            apb_paddr, UGR_REG_CAL_CTRL
        ) || is_reg(
            apb_paddr, UGR_REG_CAL_SCALE
        ) || is_reg(
            apb_paddr, UGR_REG_CAL_MIN
        ) || is_reg(
            apb_paddr, UGR_REG_CAL_APPLY
        ) || is_reg(
            apb_paddr, UGR_REG_CAL_CLEAR
        ) || is_reg(
            apb_paddr, UGR_REG_CAL_SAMPLES
        )) begin
      decode.target = TARGET_REG;
      decode.cal    = 1'b1;
    end else if (in_window(apb_paddr, UGR_WIN_CODE, CODE_SPAN)) begin
      if (32'(code_row) < ROWS_MAX && 32'(code_col) < COLS_MAX) begin
        decode.target = TARGET_CODE;
        decode.shadow = 1'b1;
      end
    end else if (is_reg(apb_paddr, UGR_REG_CODE_DIM)) begin
      decode.target   = TARGET_CODE;
      decode.shadow   = 1'b1;
      decode.code_sel = CODE_SHADOW_DIM;
    end else if (is_reg(apb_paddr, UGR_REG_CODE_BF)) begin
      decode.target   = TARGET_CODE;
      decode.shadow   = 1'b1;
      decode.code_sel = CODE_SHADOW_BF;
    end else if (is_reg(apb_paddr, UGR_REG_CODE_BF_THRESH)) begin
      decode.target      = TARGET_CODE;
      decode.shadow      = 1'b1;
      decode.code_sel    = CODE_SHADOW_BF;
      decode.code_thresh = 1'b1;
    end else if (is_reg(apb_paddr, UGR_REG_CODE_MS)) begin
      decode.target   = TARGET_CODE;
      decode.shadow   = 1'b1;
      decode.code_sel = CODE_SHADOW_MS;
    end else if (is_reg(
            apb_paddr, UGR_REG_ID
        ) || is_reg(
            apb_paddr, UGR_REG_STATUS
        ) || is_reg(
            apb_paddr, UGR_REG_COMMIT_STATUS
        ) || is_reg(
            apb_paddr, UGR_REG_EPOCH
        ) || is_reg(
            apb_paddr, UGR_REG_DRAIN
        ) || is_reg(
            apb_paddr, UGR_REG_CHAN_STATUS
        )) begin
      decode.target    = TARGET_REG;
      decode.read_only = 1'b1;
    end else if (is_reg(apb_paddr, UGR_REG_COMMIT)) begin
      decode.target = TARGET_REG;
      decode.commit = 1'b1;
    end else if (is_reg(
            apb_paddr, UGR_REG_RETIRED
        ) || is_reg(
            apb_paddr, UGR_REG_CHAN_ENABLE
        ) || is_reg(
            apb_paddr, UGR_REG_CHAN_QUIESCE
        ) || is_reg(
            apb_paddr, UGR_REG_CHAN_ABORT
        ) || is_reg(
            apb_paddr, UGR_REG_CHAN_FLUSH
        ) || is_reg(
            apb_paddr, UGR_REG_IRQ_STATUS
        ) || is_reg(
            apb_paddr, UGR_REG_IRQ_ENABLE
        ) || is_reg(
            apb_paddr, UGR_REG_DATA_BASE_LO
        ) || is_reg(
            apb_paddr, UGR_REG_DATA_BASE_HI
        ) || is_reg(
            apb_paddr, UGR_REG_META_BASE_LO
        ) || is_reg(
            apb_paddr, UGR_REG_META_BASE_HI
        ) || is_reg(
            apb_paddr, UGR_REG_SENSE_TIMEOUT
        ) || is_reg(
            apb_paddr, UGR_REG_CANCEL_TIMEOUT
        ) || is_reg(
            apb_paddr, UGR_REG_ERASED_THRESH
        ) || is_reg(
            apb_paddr, UGR_REG_HIST_CFG
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_DUP_TAG
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_STALE
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_MALFORMED
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_SENSE_TIMEOUT
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_CANCEL_TIMEOUT
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_XFER
        ) || is_reg(
            apb_paddr, UGR_REG_ERR_STRIPE
        )) begin
      decode.target = TARGET_REG;
    end
  end

  // Plain registers are read in the access cycle so that a read right after a command sees
  // the state the command has set.
  always_comb begin
    logic [PTYPE_W-1:0] retry_cfg_ptype;
    logic [PTYPE_W-1:0] llr_cfg_ptype;
    logic [PTYPE_W-1:0] llr_prior_ptype;

    read_data = '0;
    retry_cfg_ptype = addr_q[RETRY_CFG_PTYPE_LSB+:PTYPE_W];
    llr_cfg_ptype = addr_q[LLR_CFG_PTYPE_LSB+:PTYPE_W];
    llr_prior_ptype = addr_q[LLR_PRIOR_PTYPE_LSB+:PTYPE_W];
    if (decode_q.retry_cfg) begin
      read_data[UGR_RETRY_CFG_ROWS_LSB+:UGR_RETRY_CFG_ROWS_W] =
          tables_apb_retry_rows[retry_cfg_ptype];
      read_data[UGR_RETRY_CFG_GAIN_ONES_LSB+:UGR_RETRY_CFG_GAIN_ONES_W] =
          tables_apb_est_cfg[retry_cfg_ptype].gain_ones;
      read_data[UGR_RETRY_CFG_GAIN_SYN_LSB+:UGR_RETRY_CFG_GAIN_SYN_W] =
          tables_apb_est_cfg[retry_cfg_ptype].gain_syn;
      read_data[UGR_RETRY_CFG_LIMIT_LSB+:UGR_RETRY_CFG_LIMIT_W] =
          tables_apb_est_cfg[retry_cfg_ptype].limit;
    end else if (decode_q.llr_cfg) begin
      read_data[UGR_LLR_CFG_PAIRS_LSB+:UGR_LLR_CFG_PAIRS_W] = tables_apb_soft_cfg[llr_cfg_ptype].pairs;
      read_data[UGR_LLR_CFG_STEP_LSB+:UGR_LLR_CFG_STEP_W] = tables_apb_soft_cfg[llr_cfg_ptype].step;
    end else if (decode_q.llr_prior) begin
      for (int prior = 0; prior < PRIORS; prior++) begin
        read_data[prior*UGR_LLR_PRIOR_A_STRIDE+UGR_LLR_PRIOR_A_LSB+:UGR_LLR_PRIOR_A_W] =
            tables_apb_prior[llr_prior_ptype][prior];
      end
    end else if (decode_q.cal) begin
      read_data = cal_apb_rdata;
    end else if (decode_q.stripe_open) begin
      read_data = stripe_apb_open_rdata;
    end else if (decode_q.stripe_status) begin
      read_data = stripe_apb_status_rdata;
    end else if (is_reg(addr_q, UGR_REG_ID)) begin
      read_data = UGR_ID_VALUE;
    end else if (is_reg(addr_q, UGR_REG_STATUS)) begin
      read_data[UGR_STATUS_INIT_DONE_LSB]   = top_init_done;
      read_data[UGR_STATUS_EPOCH_VALID_LSB] = epoch_valid;
    end else if (is_reg(addr_q, UGR_REG_COMMIT_STATUS)) begin
      read_data[UGR_COMMIT_STATUS_BUSY_LSB] = epoch_busy;
      read_data[UGR_COMMIT_STATUS_COPYING_LSB] = epoch_copying;
      read_data[UGR_COMMIT_STATUS_WAITING_LSB] = epoch_waiting;
      read_data[UGR_COMMIT_STATUS_ERROR_LSB] = epoch_error;
      read_data[UGR_COMMIT_STATUS_CAUSE_LSB+:UGR_COMMIT_STATUS_CAUSE_W] = epoch_cause;
    end else if (is_reg(addr_q, UGR_REG_EPOCH)) begin
      read_data[UGR_EPOCH_NUMBER_LSB+:UGR_EPOCH_NUMBER_W] = epoch_active.number;
      read_data[UGR_EPOCH_SLOT_LSB+:UGR_EPOCH_SLOT_W] = epoch_active.slot;
      read_data[UGR_EPOCH_VALID_LSB] = epoch_valid;
    end else if (is_reg(addr_q, UGR_REG_DRAIN)) begin
      read_data[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] = epoch_drain_number;
      read_data[UGR_DRAIN_VALID_LSB] = epoch_drain_live != '0;
      read_data[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W] = epoch_drain_live;
    end else if (is_reg(addr_q, UGR_REG_RETIRED)) begin
      read_data[UGR_RETIRED_NUMBER_LSB+:UGR_RETIRED_NUMBER_W] = regs_apb_retired_number;
      read_data[UGR_RETIRED_FLAG_LSB] = epoch_retired;
    end else if (is_reg(addr_q, UGR_REG_CHAN_STATUS)) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_ENABLED_LSB] =
            intake_regs_chan_state[chan].enabled;
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_QUIESCING_LSB] =
            intake_regs_chan_state[chan].quiescing;
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_ABORTING_LSB] =
            intake_regs_chan_state[chan].aborting;
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_IDLE_LSB] =
            intake_regs_chan_state[chan].idle;
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_SYNCED_LSB] =
            seq_regs_chan_synced[chan];
        read_data[chan*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_CANCEL_ERROR_LSB] =
            events_cancel_error[chan];
      end
    end else if (is_reg(addr_q, UGR_REG_IRQ_STATUS)) begin
      read_data[UGR_IRQ_W-1:0] = events_irq_status;
    end else if (is_reg(addr_q, UGR_REG_IRQ_ENABLE)) begin
      read_data[UGR_IRQ_W-1:0] = events_irq_enable;
    end else if (is_reg(addr_q, UGR_REG_DATA_BASE_LO)) begin
      read_data = regs_apb_data_base_lo;
    end else if (is_reg(addr_q, UGR_REG_DATA_BASE_HI)) begin
      read_data[UGR_DATA_BASE_HI_ADDR_LSB+:UGR_DATA_BASE_HI_ADDR_W] = regs_apb_data_base_hi;
    end else if (is_reg(addr_q, UGR_REG_META_BASE_LO)) begin
      read_data = regs_apb_meta_base_lo;
    end else if (is_reg(addr_q, UGR_REG_META_BASE_HI)) begin
      read_data[UGR_META_BASE_HI_ADDR_LSB+:UGR_META_BASE_HI_ADDR_W] = regs_apb_meta_base_hi;
    end else if (is_reg(addr_q, UGR_REG_SENSE_TIMEOUT)) begin
      read_data[UGR_SENSE_TIMEOUT_UNITS_LSB+:UGR_SENSE_TIMEOUT_UNITS_W] = regs_apb_sense_timeout;
    end else if (is_reg(addr_q, UGR_REG_CANCEL_TIMEOUT)) begin
      read_data[UGR_CANCEL_TIMEOUT_UNITS_LSB+:UGR_CANCEL_TIMEOUT_UNITS_W] = regs_apb_cancel_timeout;
    end else if (is_reg(addr_q, UGR_REG_ERASED_THRESH)) begin
      read_data[UGR_ERASED_THRESH_COUNT_LSB+:UGR_ERASED_THRESH_COUNT_W] = regs_apb_erased_thresh;
    end else if (is_reg(addr_q, UGR_REG_HIST_CFG)) begin
      read_data[UGR_HIST_CFG_GROUP_SHIFT_LSB+:UGR_HIST_CFG_GROUP_SHIFT_W] = regs_apb_hist_cfg;
      read_data[UGR_HIST_CFG_CLEAR_BUSY_LSB] = track_regs_clear_busy;
    end else if (is_reg(addr_q, UGR_REG_ERR_DUP_TAG)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_DUP_TAG];
    end else if (is_reg(addr_q, UGR_REG_ERR_STALE)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_STALE];
    end else if (is_reg(addr_q, UGR_REG_ERR_MALFORMED)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_MALFORMED];
    end else if (is_reg(addr_q, UGR_REG_ERR_SENSE_TIMEOUT)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_SENSE_TIMEOUT];
    end else if (is_reg(addr_q, UGR_REG_ERR_CANCEL_TIMEOUT)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_CANCEL_TIMEOUT];
    end else if (is_reg(addr_q, UGR_REG_ERR_XFER)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_XFER];
    end else if (is_reg(addr_q, UGR_REG_ERR_STRIPE)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = events_err_count[ERR_STRIPE];
    end
  end

  // transfer sequencing
  assign capture = (apb_state_q == APB_IDLE) && apb_psel && top_init_done;
  assign access  = apb_psel && apb_penable;

  // writes of out-of-range settings are refused
  always_comb begin
    range_bad = 1'b0;
    if (decode_q.retry_cfg) begin
      range_bad = 32'(apb_pwdata[UGR_RETRY_CFG_ROWS_LSB+:UGR_RETRY_CFG_ROWS_W]) > UGR_RETRY_CFG_ROWS_MAX;
    end else if (decode_q.llr_cfg) begin
      range_bad = apb_pwdata[UGR_LLR_CFG_PAIRS_LSB+:UGR_LLR_CFG_PAIRS_W] == '0;
    end else if (decode_q.stripe_open) begin
      range_bad = stripe_apb_open_refused;
    end
  end

  // The LLR shadow also takes the rows of a calibration apply, so an apply and APB writes to the
  // LLR shadow or a commit copy of it exclude each other.
  assign llr_shadow = (decode_q.target == TARGET_LLR) || decode_q.llr_cfg || decode_q.llr_prior;

  assign refused = (decode_q.target == TARGET_NONE) || (apb_pwrite && (decode_q.read_only ||
      (decode_q.shadow && epoch_copying) || range_bad || (decode_q.cal && cal_apb_refused) ||
      (llr_shadow && cal_apply_running) ||
      (decode_q.commit && apb_pwdata[UGR_COMMIT_REQUEST_LSB] && (epoch_busy || cal_apply_running))));

  assign immediate = refused || (decode_q.target == TARGET_REG) ||
      (apb_pwrite && ((decode_q.target == TARGET_RETRY) || (decode_q.target == TARGET_LLR) ||
      (decode_q.target == TARGET_STATS)));

  always_comb begin
    apb_state_d = apb_state_q;
    case (apb_state_q)
      APB_IDLE: if (capture) apb_state_d = APB_DECODED;
      APB_DECODED: begin
        if (!apb_psel) begin
          apb_state_d = APB_IDLE;
        end else if (access) begin
          if (immediate) begin
            apb_state_d = APB_IDLE;
          end else if (decode_q.target == TARGET_CODE) begin
            apb_state_d = APB_CODE_REQ;
          end else if (decode_q.target == TARGET_STATS) begin
            apb_state_d = APB_STAT_WAIT;
          end else if (decode_q.target == TARGET_CAL_BIN) begin
            apb_state_d = APB_BIN_REQ;
          end else begin
            apb_state_d = APB_TABLE_READ;
          end
        end
      end
      APB_TABLE_READ: if (tables_apb_read_grant) apb_state_d = APB_TABLE_DATA;
      APB_TABLE_DATA: apb_state_d = APB_DONE;
      APB_CODE_REQ: begin
        if (code_regs_shadow_ready) begin
          apb_state_d = code_req_q.write ? APB_DONE : APB_CODE_WAIT;
        end
      end
      APB_CODE_WAIT: if (code_regs_shadow_rvalid) apb_state_d = APB_DONE;
      APB_STAT_WAIT: if (stat_wait_q == '0) apb_state_d = APB_DONE;
      APB_BIN_REQ: if (cal_regs_bin_rd_ready) apb_state_d = APB_BIN_WAIT;
      APB_BIN_WAIT: if (cal_regs_bin_rvalid) apb_state_d = APB_DONE;
      APB_DONE: if (access || !apb_psel) apb_state_d = APB_IDLE;
      default: apb_state_d = APB_IDLE;
    endcase
  end

  assign apb_state_en = apb_state_d != apb_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
    end else if (apb_state_en) begin
      apb_state_q <= apb_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
      addr_q   <= '0;
    end else if (capture) begin
      decode_q <= decode;
      addr_q   <= apb_paddr;
    end
  end

  assign rdata_en = (apb_state_q == APB_TABLE_DATA) ||
      ((apb_state_q == APB_CODE_WAIT) && code_regs_shadow_rvalid) ||
      ((apb_state_q == APB_STAT_WAIT) && (stat_wait_q == '0)) ||
      ((apb_state_q == APB_BIN_WAIT) && cal_regs_bin_rvalid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (rdata_en) begin
      if (apb_state_q == APB_TABLE_DATA) begin
        rdata_q <= tables_apb_rdata;
      end else if (apb_state_q == APB_STAT_WAIT) begin
        rdata_q <= verify_regs_stat_rdata;
      end else if (apb_state_q == APB_BIN_WAIT) begin
        rdata_q <= cal_regs_bin_rdata;
      end else begin
        rdata_q <= code_regs_shadow_rdata;
      end
    end
  end

  assign apb_pready = access && (((apb_state_q == APB_DECODED) && immediate) ||
      (apb_state_q == APB_DONE));
  assign apb_pslverr = apb_pready && (apb_state_q == APB_DECODED) && refused;
  assign apb_prdata = (apb_state_q == APB_DONE) ? rdata_q : read_data;
  assign write_en = apb_pready && apb_pwrite && (apb_state_q == APB_DECODED) && !refused;

  // code shadow requests
  assign code_req_en = (apb_state_q == APB_DECODED) && access && !immediate &&
      (decode_q.target == TARGET_CODE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_req_q <= '0;
    end else if (code_req_en) begin
      code_req_q <= '{
          write: apb_pwrite,
          sel: decode_q.code_sel,
          bf_thresh: decode_q.code_thresh,
          row: addr_q[CODE_ROW_LSB+:ROW_W],
          col: addr_q[CODE_COL_LSB+:COL_W],
          wdata: apb_pwdata
      };
    end
  end

  assign regs_code_shadow_valid = apb_state_q == APB_CODE_REQ;
  assign regs_code_shadow_req = code_req_q;

  // statistics: a read waits out the counter latency, a write clears the die
  assign stat_req_en = (apb_state_q == APB_DECODED) && access && !refused &&
      (decode_q.target == TARGET_STATS);

  always_comb begin
    stat_counter = STAT_COUNTER_W'(addr_q[STATS_COUNTER_LSB+:STATS_WINDOW_COUNTER_W]);
    if (apb_pwrite) begin
      stat_counter = '0;
    end else if (decode_q.stat_parity) begin
      stat_counter = STAT_COUNTER_W'(UGR_STAT_PARITY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_verify_stat_valid <= 1'b0;
      regs_verify_stat_req   <= '0;
    end else if (stat_req_en || regs_verify_stat_valid) begin
      regs_verify_stat_valid <= stat_req_en;
      if (stat_req_en) begin
        regs_verify_stat_req <= '{
            clear: apb_pwrite,
            die:
            decode_q.stat_parity
            ?
            addr_q[STATS_PARITY_DIE_LSB+:DIE_W]
            :
            addr_q[STATS_DIE_LSB+:DIE_W],
            counter: stat_counter
        };
      end
    end
  end

  assign stat_wait_en = stat_req_en || (apb_state_q == APB_STAT_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_wait_q <= '0;
    end else if (stat_wait_en) begin
      stat_wait_q <= stat_req_en ? STAT_WAIT_W'(STAT_RD_LATENCY) : stat_wait_q - STAT_WAIT_W'(1);
    end
  end

  // calibration registers and histogram bin reads
  assign apb_cal_select = decode_q.cal;
  assign apb_cal_addr = addr_q;
  assign apb_cal_write = write_en && decode_q.cal;
  assign regs_cal_bin_rd_valid = apb_state_q == APB_BIN_REQ;
  assign regs_cal_bin_rd = '{
          ptype: addr_q[CAL_ROW_LSB+BUCKET_W+:PTYPE_W],
          bucket: addr_q[CAL_ROW_LSB+:BUCKET_W],
          bin: addr_q[CAL_BIN_LSB+:CAL_BIN_INDEX_W]
      };

  // retry and llr shadows
  assign apb_tables_retry_write = write_en && (decode_q.target == TARGET_RETRY);
  assign apb_tables_llr_write = write_en && (decode_q.target == TARGET_LLR);
  assign apb_tables_retry_read = (apb_state_q == APB_TABLE_READ) &&
      (decode_q.target == TARGET_RETRY);
  assign apb_tables_llr_read = (apb_state_q == APB_TABLE_READ) && (decode_q.target == TARGET_LLR);
  assign apb_tables_retry_cfg_write = write_en && decode_q.retry_cfg;
  assign apb_tables_llr_cfg_write = write_en && decode_q.llr_cfg;
  assign apb_tables_llr_prior_write = write_en && decode_q.llr_prior;
  assign apb_tables_row = addr_q[RETRY_ROW_LSB+:RETRY_ROW_W];
  assign apb_tables_bucket = addr_q[LLR_BUCKET_LSB+:BUCKET_W];
  assign apb_tables_half = addr_q[LLR_HALF_LSB];

  always_comb begin
    apb_tables_ptype = addr_q[RETRY_PTYPE_LSB+:PTYPE_W];
    if (decode_q.target == TARGET_LLR) begin
      apb_tables_ptype = addr_q[LLR_PTYPE_LSB+:PTYPE_W];
    end else if (decode_q.retry_cfg) begin
      apb_tables_ptype = addr_q[RETRY_CFG_PTYPE_LSB+:PTYPE_W];
    end else if (decode_q.llr_cfg) begin
      apb_tables_ptype = addr_q[LLR_CFG_PTYPE_LSB+:PTYPE_W];
    end else if (decode_q.llr_prior) begin
      apb_tables_ptype = addr_q[LLR_PRIOR_PTYPE_LSB+:PTYPE_W];
    end
  end

  // stripe slots, decided by ugr_xor state in the access cycle
  assign apb_stripe_open_write = write_en && decode_q.stripe_open;
  assign apb_stripe_close_write = write_en && decode_q.stripe_close;
  assign apb_stripe_slot = addr_q[STRIPE_SLOT_LSB+:STRIPE_W];

  // register writes
  assign apb_epoch_commit = write_en && decode_q.commit && apb_pwdata[UGR_COMMIT_REQUEST_LSB];
  assign apb_regs_retired_write = write_en && is_reg(addr_q, UGR_REG_RETIRED);
  assign apb_events_irq_status_write = write_en && is_reg(addr_q, UGR_REG_IRQ_STATUS);
  assign apb_events_irq_enable_write = write_en && is_reg(addr_q, UGR_REG_IRQ_ENABLE);
  assign apb_regs_data_base_lo_write = write_en && is_reg(addr_q, UGR_REG_DATA_BASE_LO);
  assign apb_regs_data_base_hi_write = write_en && is_reg(addr_q, UGR_REG_DATA_BASE_HI);
  assign apb_regs_meta_base_lo_write = write_en && is_reg(addr_q, UGR_REG_META_BASE_LO);
  assign apb_regs_meta_base_hi_write = write_en && is_reg(addr_q, UGR_REG_META_BASE_HI);
  assign apb_regs_sense_timeout_write = write_en && is_reg(addr_q, UGR_REG_SENSE_TIMEOUT);
  assign apb_regs_cancel_timeout_write = write_en && is_reg(addr_q, UGR_REG_CANCEL_TIMEOUT);
  assign apb_regs_erased_thresh_write = write_en && is_reg(addr_q, UGR_REG_ERASED_THRESH);
  assign apb_regs_hist_cfg_write = write_en && is_reg(addr_q, UGR_REG_HIST_CFG);
  assign apb_events_err_write[ERR_DUP_TAG] = write_en && is_reg(addr_q, UGR_REG_ERR_DUP_TAG);
  assign apb_events_err_write[ERR_STALE] = write_en && is_reg(addr_q, UGR_REG_ERR_STALE);
  assign apb_events_err_write[ERR_MALFORMED] = write_en && is_reg(addr_q, UGR_REG_ERR_MALFORMED);
  assign apb_events_err_write[ERR_SENSE_TIMEOUT] = write_en && is_reg(
      addr_q, UGR_REG_ERR_SENSE_TIMEOUT
  );
  assign apb_events_err_write[ERR_CANCEL_TIMEOUT] = write_en && is_reg(
      addr_q, UGR_REG_ERR_CANCEL_TIMEOUT
  );
  assign apb_events_err_write[ERR_XFER] = write_en && is_reg(addr_q, UGR_REG_ERR_XFER);
  assign apb_events_err_write[ERR_STRIPE] = write_en && is_reg(addr_q, UGR_REG_ERR_STRIPE);

  // channel commands
  always_comb begin
    apb_regs_chan_cmd = '0;
    if (write_en) begin
      if (is_reg(addr_q, UGR_REG_CHAN_ENABLE))
        apb_regs_chan_cmd.enable = apb_pwdata[UGR_CHAN_ENABLE_CHANS_LSB+:UGR_CHAN_ENABLE_CHANS_W];
      if (is_reg(addr_q, UGR_REG_CHAN_QUIESCE))
        apb_regs_chan_cmd.quiesce = apb_pwdata[UGR_CHAN_QUIESCE_CHANS_LSB+:UGR_CHAN_QUIESCE_CHANS_W];
      if (is_reg(addr_q, UGR_REG_CHAN_ABORT))
        apb_regs_chan_cmd.abort_jobs = apb_pwdata[UGR_CHAN_ABORT_CHANS_LSB+:UGR_CHAN_ABORT_CHANS_W];
      if (is_reg(addr_q, UGR_REG_CHAN_FLUSH))
        apb_regs_chan_cmd.flush = apb_pwdata[UGR_CHAN_FLUSH_CHANS_LSB+:UGR_CHAN_FLUSH_CHANS_W];
    end
  end

endmodule
