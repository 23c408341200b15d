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
    input  logic [           2:0] apb_pprot,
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
    output logic        [BIT_COUNT_W-1:0] regs_llr_erased_thresh,

    // level tracking settings and history clear
    output logic         [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift,
    output est_cfg_vec_t                          regs_track_est_cfg,
    output logic                                  regs_track_clear,
    input  logic                                  track_regs_clear_busy,

    // per-die statistics
    output logic                   regs_verify_stat_valid,
    output stat_req_t              regs_verify_stat_req,
    input  logic      [STAT_W-1:0] verify_regs_stat_rdata,

    // output addresses
    output logic [AXI_ADDR_W-1:0] regs_out_data_base,
    output logic [AXI_ADDR_W-1:0] regs_out_meta_base
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam int unsigned DATA_BASE_ZERO_W = $clog2(DATA_STRIDE);
  localparam int unsigned META_BASE_ZERO_W = $clog2(META_STRIDE);
  localparam int unsigned HIST_CFG_W = HIST_GROUP_SHIFT_W;
  localparam int unsigned NUM_ERRS = 6;
  localparam logic [BIT_COUNT_W-1:0] ERASED_THRESH_RESET = BIT_COUNT_W'(ERASED_THRESH_DEFAULT);

  // window geometry
  localparam int unsigned RETRY_PTYPE_LSB = $clog2(UGR_WIN_RETRY_PTYPE_STRIDE);
  localparam int unsigned RETRY_ROW_LSB = $clog2(UGR_WIN_RETRY_ROW_STRIDE);
  localparam int unsigned RETRY_CFG_PTYPE_LSB = $clog2(UGR_WIN_RETRY_CFG_PTYPE_STRIDE);
  localparam int unsigned LLR_PTYPE_LSB = $clog2(UGR_WIN_LLR_PTYPE_STRIDE);
  localparam int unsigned LLR_BUCKET_LSB = $clog2(UGR_WIN_LLR_BUCKET_STRIDE);
  localparam int unsigned LLR_HALF_LSB = WORD_LSB;
  localparam int unsigned LLR_CFG_PTYPE_LSB = $clog2(UGR_WIN_LLR_CFG_PTYPE_STRIDE);
  localparam int unsigned CODE_ROW_LSB = $clog2(UGR_WIN_CODE_ROW_STRIDE);
  localparam int unsigned CODE_COL_LSB = $clog2(UGR_WIN_CODE_COL_STRIDE);
  localparam int unsigned RETRY_SPAN = NUM_PTYPES * UGR_WIN_RETRY_PTYPE_STRIDE;
  localparam int unsigned RETRY_CFG_SPAN = NUM_PTYPES * UGR_WIN_RETRY_CFG_PTYPE_STRIDE;
  localparam int unsigned LLR_SPAN = NUM_PTYPES * UGR_WIN_LLR_PTYPE_STRIDE;
  localparam int unsigned LLR_CFG_SPAN = NUM_PTYPES * UGR_WIN_LLR_CFG_PTYPE_STRIDE;
  localparam int unsigned CODE_SPAN = ROWS_MAX * UGR_WIN_CODE_ROW_STRIDE;
  localparam int unsigned STATS_DIE_LSB = $clog2(UGR_WIN_STATS_DIE_STRIDE);
  localparam int unsigned STATS_COUNTER_LSB = $clog2(UGR_WIN_STATS_COUNTER_STRIDE);
  localparam int unsigned STATS_SPAN = NUM_DIES * UGR_WIN_STATS_DIE_STRIDE;
  localparam int unsigned STAT_WAIT_W = $clog2(STAT_RD_LATENCY + 1);

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_REG,
    TARGET_RETRY,
    TARGET_LLR,
    TARGET_CODE,
    TARGET_STATS
  } apb_target_e;

  typedef struct packed {
    apb_target_e      target;
    logic             read_only;
    logic             shadow;
    logic             retry_cfg;
    logic             llr_cfg;
    logic             commit;
    code_shadow_sel_e code_sel;
    logic             code_thresh;
  } apb_decode_t;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODED,
    APB_TABLE_READ,
    APB_TABLE_DATA,
    APB_CODE_REQ,
    APB_CODE_WAIT,
    APB_STAT_WAIT,
    APB_DONE
  } apb_state_e;

  typedef enum int unsigned {
    ERR_DUP_TAG,
    ERR_STALE,
    ERR_MALFORMED,
    ERR_SENSE_TIMEOUT,
    ERR_CANCEL_TIMEOUT,
    ERR_XFER
  } err_index_e;

  // apb transfer
  apb_state_e                                              apb_state_q;
  apb_state_e                                              apb_state_d;
  logic                                                    apb_state_en;
  apb_decode_t                                             decode;
  apb_decode_t                                             decode_q;
  logic             [ APB_ADDR_W-1:0]                      addr_q;
  logic             [ APB_DATA_W-1:0]                      read_data;
  logic             [ APB_DATA_W-1:0]                      rdata_q;
  logic                                                    rdata_en;
  logic                                                    capture;
  logic                                                    access;
  logic                                                    range_bad;
  logic                                                    refused;
  logic                                                    immediate;
  logic                                                    write_en;
  code_shadow_req_t                                        code_req_q;
  logic                                                    code_req_en;
  logic                                                    stat_req_en;
  logic             [STAT_WAIT_W-1:0]                      stat_wait_q;
  logic                                                    stat_wait_en;
  logic                                                    track_clear_en;

  // register write strobes
  logic                                                    wr_commit;
  logic                                                    wr_retired;
  logic                                                    wr_irq_status;
  logic                                                    wr_irq_enable;
  logic                                                    wr_data_base_lo;
  logic                                                    wr_data_base_hi;
  logic                                                    wr_meta_base_lo;
  logic                                                    wr_meta_base_hi;
  logic                                                    wr_sense_timeout;
  logic                                                    wr_cancel_timeout;
  logic                                                    wr_erased_thresh;
  logic                                                    wr_hist_cfg;
  logic             [   NUM_ERRS-1:0]                      wr_err;
  chan_cmd_t                                               chan_cmd_d;
  logic                                                    chan_cmd_en;

  // registers
  logic             [    EPOCH_W-1:0]                      retired_epoch_q;
  logic             [ APB_DATA_W-1:0]                      data_base_lo_q;
  logic             [  BASE_HI_W-1:0]                      data_base_hi_q;
  logic             [ APB_DATA_W-1:0]                      meta_base_lo_q;
  logic             [  BASE_HI_W-1:0]                      meta_base_hi_q;
  timeout_t                                                sense_timeout_q;
  timeout_t                                                cancel_timeout_q;
  logic             [BIT_COUNT_W-1:0]                      erased_thresh_q;
  logic             [ HIST_CFG_W-1:0]                      hist_cfg_q;
  logic             [   NUM_ERRS-1:0][UGR_ERR_COUNT_W-1:0] err_count_q;
  logic             [  NUM_CHANS-1:0]                      cancel_error_q;
  logic             [  UGR_IRQ_W-1:0]                      irq_status_q;
  logic             [  UGR_IRQ_W-1:0]                      irq_enable_q;

  // epochs and commit
  logic                                                    epoch_busy;
  logic                                                    epoch_copying;
  logic                                                    epoch_waiting;
  logic                                                    epoch_error;
  code_err_e                                               epoch_cause;
  logic                                                    epoch_done_pulse;
  logic                                                    epoch_error_pulse;
  logic                                                    epoch_tables_copy_start;
  slot_t                                                   epoch_tables_copy_slot;
  epoch_t                                                  epoch_active;
  logic                                                    epoch_valid;
  slot_t                                                   epoch_slot_draining;
  slot_t                                                   epoch_slot_staging;
  logic             [    EPOCH_W-1:0]                      epoch_drain_number;
  logic             [     LIVE_W-1:0]                      epoch_drain_live;
  logic             [  NUM_SLOTS-1:0][         LIVE_W-1:0] epoch_live;
  logic                                                    epoch_swap;
  logic                                                    retired_flag;

  // tables
  logic                                                    tables_init_done;
  logic                                                    tables_epoch_copy_done;
  logic                                                    tables_copy_active;
  logic                                                    tables_apb_read_grant;
  logic             [ APB_DATA_W-1:0]                      tables_apb_rdata;
  logic             [ NUM_PTYPES-1:0][  RETRY_COUNT_W-1:0] tables_apb_retry_rows;
  est_cfg_t         [ NUM_PTYPES-1:0]                      tables_apb_est_cfg;
  soft_cfg_t        [ NUM_PTYPES-1:0]                      tables_apb_soft_cfg;
  logic                                                    apb_tables_retry_write;
  logic                                                    apb_tables_retry_read;
  logic                                                    apb_tables_llr_write;
  logic                                                    apb_tables_llr_read;
  logic                                                    apb_tables_retry_cfg_write;
  logic                                                    apb_tables_llr_cfg_write;
  logic             [    PTYPE_W-1:0]                      apb_tables_ptype;
  logic             [RETRY_ROW_W-1:0]                      apb_tables_row;
  logic             [   BUCKET_W-1:0]                      apb_tables_bucket;
  logic                                                    apb_tables_half;

  logic                                                    unused;

  // the slot roles, live counts and swap are watched by the bound checker
  assign unused = ^{
    apb_pstrb,
    apb_pprot,
    epoch_slot_draining,
    epoch_slot_staging,
    epoch_live,
    epoch_swap,
    tables_copy_active
  };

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
        commit: 1'b0,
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
    end else if (in_window(apb_paddr, UGR_WIN_STATS, STATS_SPAN)) begin
      decode.target = TARGET_STATS;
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
        )) begin
      decode.target = TARGET_REG;
    end
  end

  // Plain registers are read in the access cycle so that a read right after a command sees
  // the state the command has set.
  always_comb begin
    logic [PTYPE_W-1:0] cfg_ptype;

    read_data = '0;
    cfg_ptype = addr_q[RETRY_CFG_PTYPE_LSB+:PTYPE_W];
    if (decode_q.retry_cfg) begin
      read_data[UGR_RETRY_CFG_ROWS_LSB+:RETRY_COUNT_W] = tables_apb_retry_rows[cfg_ptype];
      read_data[UGR_RETRY_CFG_GAIN_ONES_LSB+:EST_GAIN_W] = tables_apb_est_cfg[cfg_ptype].gain_ones;
      read_data[UGR_RETRY_CFG_GAIN_SYN_LSB+:EST_GAIN_W] = tables_apb_est_cfg[cfg_ptype].gain_syn;
      read_data[UGR_RETRY_CFG_LIMIT_LSB+:OFFSET_W] = tables_apb_est_cfg[cfg_ptype].limit;
    end else if (decode_q.llr_cfg) begin
      read_data[UGR_LLR_CFG_PAIRS_LSB+:SOFT_PAIRS_W] = tables_apb_soft_cfg[cfg_ptype].pairs;
      read_data[UGR_LLR_CFG_STEP_LSB+:STROBE_STEP_W] = tables_apb_soft_cfg[cfg_ptype].step;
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
      read_data[UGR_EPOCH_NUMBER_LSB+:EPOCH_W] = epoch_active.number;
      read_data[UGR_EPOCH_SLOT_LSB+:SLOT_W] = epoch_active.slot;
      read_data[UGR_EPOCH_VALID_LSB] = epoch_valid;
    end else if (is_reg(addr_q, UGR_REG_DRAIN)) begin
      read_data[UGR_DRAIN_NUMBER_LSB+:EPOCH_W] = epoch_drain_number;
      read_data[UGR_DRAIN_VALID_LSB] = epoch_drain_live != '0;
      read_data[UGR_DRAIN_LIVE_LSB+:LIVE_W] = epoch_drain_live;
    end else if (is_reg(addr_q, UGR_REG_RETIRED)) begin
      read_data[UGR_RETIRED_NUMBER_LSB+:EPOCH_W] = retired_epoch_q;
      read_data[UGR_RETIRED_FLAG_LSB] = retired_flag;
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
            cancel_error_q[chan];
      end
    end else if (is_reg(addr_q, UGR_REG_IRQ_STATUS)) begin
      read_data[UGR_IRQ_W-1:0] = irq_status_q;
    end else if (is_reg(addr_q, UGR_REG_IRQ_ENABLE)) begin
      read_data[UGR_IRQ_W-1:0] = irq_enable_q;
    end else if (is_reg(addr_q, UGR_REG_DATA_BASE_LO)) begin
      read_data = data_base_lo_q;
    end else if (is_reg(addr_q, UGR_REG_DATA_BASE_HI)) begin
      read_data[BASE_HI_W-1:0] = data_base_hi_q;
    end else if (is_reg(addr_q, UGR_REG_META_BASE_LO)) begin
      read_data = meta_base_lo_q;
    end else if (is_reg(addr_q, UGR_REG_META_BASE_HI)) begin
      read_data[BASE_HI_W-1:0] = meta_base_hi_q;
    end else if (is_reg(addr_q, UGR_REG_SENSE_TIMEOUT)) begin
      read_data[TIMEOUT_W-1:0] = sense_timeout_q;
    end else if (is_reg(addr_q, UGR_REG_CANCEL_TIMEOUT)) begin
      read_data[TIMEOUT_W-1:0] = cancel_timeout_q;
    end else if (is_reg(addr_q, UGR_REG_ERASED_THRESH)) begin
      read_data[BIT_COUNT_W-1:0] = erased_thresh_q;
    end else if (is_reg(addr_q, UGR_REG_HIST_CFG)) begin
      read_data[UGR_HIST_CFG_GROUP_SHIFT_LSB+:HIST_CFG_W] = hist_cfg_q;
      read_data[UGR_HIST_CFG_CLEAR_BUSY_LSB] = track_regs_clear_busy;
    end else if (is_reg(addr_q, UGR_REG_ERR_DUP_TAG)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_DUP_TAG];
    end else if (is_reg(addr_q, UGR_REG_ERR_STALE)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_STALE];
    end else if (is_reg(addr_q, UGR_REG_ERR_MALFORMED)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_MALFORMED];
    end else if (is_reg(addr_q, UGR_REG_ERR_SENSE_TIMEOUT)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_SENSE_TIMEOUT];
    end else if (is_reg(addr_q, UGR_REG_ERR_CANCEL_TIMEOUT)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_CANCEL_TIMEOUT];
    end else if (is_reg(addr_q, UGR_REG_ERR_XFER)) begin
      read_data[UGR_ERR_COUNT_W-1:0] = err_count_q[ERR_XFER];
    end
  end

  // transfer sequencing
  assign capture = (apb_state_q == APB_IDLE) && apb_psel && top_init_done;
  assign access  = apb_psel && apb_penable;

  // writes of out-of-range settings are refused
  always_comb begin
    range_bad = 1'b0;
    if (decode_q.retry_cfg) begin
      range_bad = 32'(apb_pwdata[UGR_RETRY_CFG_ROWS_LSB+:UGR_RETRY_CFG_ROWS_W]) > RETRY_ROWS_MAX;
    end else if (decode_q.llr_cfg) begin
      range_bad = apb_pwdata[UGR_LLR_CFG_PAIRS_LSB+:SOFT_PAIRS_W] == '0;
    end
  end

  assign refused = (decode_q.target == TARGET_NONE) || (apb_pwrite && (decode_q.read_only ||
      (decode_q.shadow && epoch_copying) || range_bad ||
      (decode_q.commit && apb_pwdata[UGR_COMMIT_REQUEST_LSB] && epoch_busy)));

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
      ((apb_state_q == APB_STAT_WAIT) && (stat_wait_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (rdata_en) begin
      if (apb_state_q == APB_TABLE_DATA) begin
        rdata_q <= tables_apb_rdata;
      end else if (apb_state_q == APB_STAT_WAIT) begin
        rdata_q <= verify_regs_stat_rdata;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_verify_stat_valid <= 1'b0;
      regs_verify_stat_req   <= '0;
    end else if (stat_req_en || regs_verify_stat_valid) begin
      regs_verify_stat_valid <= stat_req_en;
      if (stat_req_en) begin
        regs_verify_stat_req <= '{
            clear: apb_pwrite,
            die: addr_q[STATS_DIE_LSB+:DIE_W],
            counter: apb_pwrite ? '0 : addr_q[STATS_COUNTER_LSB+:STAT_COUNTER_W]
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

  // retry and llr shadows
  assign apb_tables_retry_write = write_en && (decode_q.target == TARGET_RETRY);
  assign apb_tables_llr_write = write_en && (decode_q.target == TARGET_LLR);
  assign apb_tables_retry_read = (apb_state_q == APB_TABLE_READ) &&
      (decode_q.target == TARGET_RETRY);
  assign apb_tables_llr_read = (apb_state_q == APB_TABLE_READ) && (decode_q.target == TARGET_LLR);
  assign apb_tables_retry_cfg_write = write_en && decode_q.retry_cfg;
  assign apb_tables_llr_cfg_write = write_en && decode_q.llr_cfg;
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
    end
  end

  // register writes
  assign wr_commit = write_en && decode_q.commit && apb_pwdata[UGR_COMMIT_REQUEST_LSB];
  assign wr_retired = write_en && is_reg(addr_q, UGR_REG_RETIRED);
  assign wr_irq_status = write_en && is_reg(addr_q, UGR_REG_IRQ_STATUS);
  assign wr_irq_enable = write_en && is_reg(addr_q, UGR_REG_IRQ_ENABLE);
  assign wr_data_base_lo = write_en && is_reg(addr_q, UGR_REG_DATA_BASE_LO);
  assign wr_data_base_hi = write_en && is_reg(addr_q, UGR_REG_DATA_BASE_HI);
  assign wr_meta_base_lo = write_en && is_reg(addr_q, UGR_REG_META_BASE_LO);
  assign wr_meta_base_hi = write_en && is_reg(addr_q, UGR_REG_META_BASE_HI);
  assign wr_sense_timeout = write_en && is_reg(addr_q, UGR_REG_SENSE_TIMEOUT);
  assign wr_cancel_timeout = write_en && is_reg(addr_q, UGR_REG_CANCEL_TIMEOUT);
  assign wr_erased_thresh = write_en && is_reg(addr_q, UGR_REG_ERASED_THRESH);
  assign wr_hist_cfg = write_en && is_reg(addr_q, UGR_REG_HIST_CFG);
  assign wr_err[ERR_DUP_TAG] = write_en && is_reg(addr_q, UGR_REG_ERR_DUP_TAG);
  assign wr_err[ERR_STALE] = write_en && is_reg(addr_q, UGR_REG_ERR_STALE);
  assign wr_err[ERR_MALFORMED] = write_en && is_reg(addr_q, UGR_REG_ERR_MALFORMED);
  assign wr_err[ERR_SENSE_TIMEOUT] = write_en && is_reg(addr_q, UGR_REG_ERR_SENSE_TIMEOUT);
  assign wr_err[ERR_CANCEL_TIMEOUT] = write_en && is_reg(addr_q, UGR_REG_ERR_CANCEL_TIMEOUT);
  assign wr_err[ERR_XFER] = write_en && is_reg(addr_q, UGR_REG_ERR_XFER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_epoch_q <= '0;
    end else if (wr_retired) begin
      retired_epoch_q <= apb_pwdata[UGR_RETIRED_NUMBER_LSB+:EPOCH_W];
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
      data_base_hi_q <= apb_pwdata[BASE_HI_W-1:0];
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
      meta_base_hi_q <= apb_pwdata[BASE_HI_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_timeout_q <= '0;
    end else if (wr_sense_timeout) begin
      sense_timeout_q <= apb_pwdata[TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_timeout_q <= '0;
    end else if (wr_cancel_timeout) begin
      cancel_timeout_q <= apb_pwdata[TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_thresh_q <= ERASED_THRESH_RESET;
    end else if (wr_erased_thresh) begin
      erased_thresh_q <= apb_pwdata[BIT_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_cfg_q <= '0;
    end else if (wr_hist_cfg) begin
      hist_cfg_q <= apb_pwdata[UGR_HIST_CFG_GROUP_SHIFT_LSB+:HIST_CFG_W];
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
  always_comb begin
    chan_cmd_d = '0;
    if (write_en) begin
      if (is_reg(addr_q, UGR_REG_CHAN_ENABLE)) chan_cmd_d.enable = apb_pwdata[NUM_CHANS-1:0];
      if (is_reg(addr_q, UGR_REG_CHAN_QUIESCE)) chan_cmd_d.quiesce = apb_pwdata[NUM_CHANS-1:0];
      if (is_reg(addr_q, UGR_REG_CHAN_ABORT)) chan_cmd_d.abort_jobs = apb_pwdata[NUM_CHANS-1:0];
      if (is_reg(addr_q, UGR_REG_CHAN_FLUSH)) chan_cmd_d.flush = apb_pwdata[NUM_CHANS-1:0];
    end
  end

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
      .apb_tables_ptype          (apb_tables_ptype),
      .apb_tables_row            (apb_tables_row),
      .apb_tables_bucket         (apb_tables_bucket),
      .apb_tables_half           (apb_tables_half),
      .apb_tables_wdata          (apb_pwdata),
      .tables_apb_read_grant     (tables_apb_read_grant),
      .tables_apb_rdata          (tables_apb_rdata),
      .tables_apb_retry_rows     (tables_apb_retry_rows),
      .tables_apb_est_cfg        (tables_apb_est_cfg),
      .tables_apb_soft_cfg       (tables_apb_soft_cfg),
      .epoch_tables_copy_start   (epoch_tables_copy_start),
      .epoch_tables_copy_slot    (epoch_tables_copy_slot),
      .tables_epoch_copy_done    (tables_epoch_copy_done),
      .tables_copy_active        (tables_copy_active),
      .seq_regs_retry_valid      (seq_regs_retry_valid),
      .seq_regs_retry_req        (seq_regs_retry_req),
      .regs_seq_retry_offsets    (regs_seq_retry_offsets),
      .llr_regs_table_valid      (llr_regs_table_valid),
      .llr_regs_table_req        (llr_regs_table_req),
      .regs_llr_table_row        (regs_llr_table_row),
      .regs_seq_retry_rows       (regs_seq_retry_rows),
      .regs_seq_soft_cfg         (regs_seq_soft_cfg),
      .regs_track_est_cfg        (regs_track_est_cfg)
  );

  ugr_regs_events #(
      .NUM_ERRS(NUM_ERRS)
  ) u_events (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_events_wdata           (apb_pwdata[UGR_IRQ_W-1:0]),
      .apb_events_irq_status_write(wr_irq_status),
      .apb_events_irq_enable_write(wr_irq_enable),
      .apb_events_err_write       (wr_err),
      .apb_events_flush           (regs_intake_chan_cmd.flush),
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
      .events_irq_status          (irq_status_q),
      .events_irq_enable          (irq_enable_q),
      .events_err_count           (err_count_q),
      .events_cancel_error        (cancel_error_q),
      .irq                        (irq)
  );

endmodule
