module ugr_top
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb4 configuration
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

    // channel controller requests and completions
    input  logic [NUM_CHANS-1:0] req_valid,
    output logic [NUM_CHANS-1:0] req_ready,
    input  req_t [NUM_CHANS-1:0] req_data,
    output logic [NUM_CHANS-1:0] cpl_valid,
    input  logic [NUM_CHANS-1:0] cpl_ready,
    output cpl_t [NUM_CHANS-1:0] cpl_data,

    // channel sequencer reads and cancels
    output logic     [NUM_CHANS-1:0] rd_valid,
    input  logic     [NUM_CHANS-1:0] rd_ready,
    output rd_req_t  [NUM_CHANS-1:0] rd_data,
    output logic     [NUM_CHANS-1:0] rd_cancel_valid,
    input  logic     [NUM_CHANS-1:0] rd_cancel_ready,
    output read_id_t [NUM_CHANS-1:0] rd_cancel_id,

    // sense pages, axi4-stream
    input  logic        [NUM_CHANS-1:0]                   sense_tvalid,
    output logic        [NUM_CHANS-1:0]                   sense_tready,
    input  logic        [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata,
    input  read_id_t    [NUM_CHANS-1:0]                   sense_tid,
    input  sense_user_t [NUM_CHANS-1:0]                   sense_tuser,
    input  logic        [NUM_CHANS-1:0]                   sense_tlast,

    // axi4 write manager to dram
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [ AXI_LEN_W-1:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic [           3:0] axi_awqos,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    input  logic                  axi_bvalid,
    output logic                  axi_bready
);

  // reset and initialization
  logic                                        sync_rst_n;
  logic                                        regs_init_done;
  logic                                        code_init_done;
  logic                                        sbuf_init_done;
  logic                                        track_init_done;
  logic                                        cal_init_done;
  logic                                        top_init_done;

  // ugr_regs
  chan_cmd_t                                   regs_intake_chan_cmd;
  epoch_t                                      regs_epoch_active;
  logic                                        regs_epoch_valid;
  offsets_t                                    regs_seq_retry_offsets;
  retry_rows_t                                 regs_seq_retry_rows;
  soft_cfg_vec_t                               regs_seq_soft_cfg;
  timeout_t                                    regs_seq_sense_timeout;
  timeout_t                                    regs_seq_cancel_timeout;
  logic                                        regs_code_shadow_valid;
  code_shadow_req_t                            regs_code_shadow_req;
  logic                                        regs_code_compile_valid;
  slot_t                                       regs_code_compile_slot;
  llr_row_t                                    regs_llr_table_row;
  logic               [       BIT_COUNT_W-1:0] regs_llr_erased_thresh;
  logic               [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift;
  est_cfg_vec_t                                regs_track_est_cfg;
  logic                                        regs_track_clear;
  logic                                        regs_verify_stat_valid;
  stat_req_t                                   regs_verify_stat_req;
  logic               [        AXI_ADDR_W-1:0] regs_out_data_base;
  logic               [        AXI_ADDR_W-1:0] regs_out_meta_base;
  logic                                        regs_xor_open_valid;
  stripe_open_t                                regs_xor_open;
  logic               [           STRIPES-1:0] regs_xor_close;
  logic               [           PRIOR_W-1:0] regs_llr_prior;
  cal_cfg_t                                    regs_cal_cfg;
  logic                                        regs_cal_apply_valid;
  logic               [        NUM_PTYPES-1:0] regs_cal_apply_mask;
  logic                                        regs_cal_clear_valid;
  logic               [        NUM_PTYPES-1:0] regs_cal_clear_mask;
  logic                                        regs_cal_samples_clear;
  soft_cfg_t          [        NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg;
  logic                                        regs_cal_bin_rd_valid;
  cal_bin_rd_t                                 regs_cal_bin_rd;

  // ugr_intake
  logic                                        intake_regs_admit_valid;
  slot_t                                       intake_regs_admit_slot;
  chan_state_vec_t                             intake_regs_chan_state;
  logic                                        intake_regs_dup_tag;
  logic                                        intake_sbuf_reserve_valid;
  sbuf_reserve_t                               intake_sbuf_reserve;
  logic                                        intake_seq_admit_valid;
  job_t                                        intake_seq_admit_job;
  logic               [         NUM_CHANS-1:0] intake_seq_flush;
  tag_vec_t                                    intake_abort_vec;
  logic                                        intake_xor_bind_valid;
  stripe_bind_t                                intake_xor_bind;
  logic               [           STRIPES-1:0] intake_regs_stripe_held;

  // ugr_seq
  logic                                        seq_regs_retry_valid;
  retry_rd_req_t                               seq_regs_retry_req;
  logic                                        seq_regs_sense_timeout;
  logic               [         NUM_CHANS-1:0] seq_regs_cancel_timeout;
  logic               [         NUM_CHANS-1:0] seq_regs_chan_synced;
  logic               [         NUM_CHANS-1:0] seq_regs_flush_done;
  logic                                        seq_sbuf_read_valid;
  sbuf_read_t                                  seq_sbuf_read;
  logic               [         NUM_CHANS-1:0] seq_sbuf_flush;
  logic                                        seq_sbuf_release_valid;
  tag_t                                        seq_sbuf_release_tag;
  logic                                        seq_bf_req_valid;
  bf_req_t                                     seq_bf_req;
  logic                                        seq_bf_result_ready;
  logic                                        seq_verify_verdict_ready;
  logic                                        seq_out_cmd_valid;
  out_cmd_t                                    seq_out_cmd;
  logic                                        seq_ms_req_valid;
  ms_req_t                                     seq_ms_req;
  logic                                        seq_ms_result_ready;
  logic                                        seq_sbuf_slot_claim_valid;
  soft_claim_t                                 seq_sbuf_slot_claim;
  logic                                        seq_track_lookup_valid;
  hist_lookup_t                                seq_track_lookup;
  logic                                        seq_track_update_valid;
  hist_update_t                                seq_track_update;
  logic                                        seq_track_observe_valid;
  est_observe_t                                seq_track_observe;
  logic                                        seq_track_est_valid;
  est_req_t                                    seq_track_est;
  logic                                        seq_verify_stat_valid;
  stat_event_t                                 seq_verify_stat;
  logic                                        seq_xor_end_valid;
  stripe_end_t                                 seq_xor_end;
  logic                                        seq_xor_rebuild_valid;
  rebuild_req_t                                seq_xor_rebuild;
  logic                                        seq_regs_stripe_error;

  // ugr_track
  logic                                        track_regs_clear_busy;
  logic                                        track_seq_lookup_ready;
  logic                                        track_seq_lookup_rsp_valid;
  hist_rsp_t                                   track_seq_lookup_rsp;
  logic                                        track_seq_update_ready;
  logic                                        track_seq_est_ready;
  logic                                        track_seq_est_rsp_valid;
  est_rsp_t                                    track_seq_est_rsp;

  // ugr_sbuf
  logic               [       SEG_COUNT_W-1:0] sbuf_intake_free_segs;
  logic               [         NUM_CHANS-1:0] sbuf_seq_read_end_valid;
  read_end_t          [         NUM_CHANS-1:0] sbuf_seq_read_end;
  logic               [         NUM_CHANS-1:0] sbuf_seq_flush_done;
  tag_vec_t                                    sbuf_seq_plane_ready;
  logic                                        sbuf_bf_rd_ready;
  logic                                        sbuf_llr_rd_valid;
  sbuf_rd_rsp_t                                sbuf_llr_rd_rsp;
  logic               [         NUM_CHANS-1:0] sbuf_regs_stale;
  logic               [         NUM_CHANS-1:0] sbuf_regs_malformed;
  logic               [        SOFT_SLOTS-1:0] sbuf_seq_slot_free;
  logic                                        sbuf_ms_soft_rd_ready;
  logic                                        sbuf_llr_soft_rsp_valid;
  soft_rd_rsp_t                                sbuf_llr_soft_rsp;

  // ugr_llr
  logic                                        llr_regs_table_valid;
  llr_rd_req_t                                 llr_regs_table_req;
  logic                                        llr_bf_pair_valid;
  hard_pair_t                                  llr_bf_pair;
  logic                                        llr_bf_count_valid;
  hard_count_t                                 llr_bf_count;
  logic                                        llr_ms_col_valid;
  soft_col_t                                   llr_ms_col;
  logic                                        llr_xor_rd_valid;
  xor_rd_req_t                                 llr_xor_rd;
  logic                                        llr_cal_col_valid;
  cal_col_t                                    llr_cal_col;

  // ugr_code
  logic                                        code_regs_shadow_ready;
  logic                                        code_regs_shadow_rvalid;
  logic               [        APB_DATA_W-1:0] code_regs_shadow_rdata;
  logic                                        code_regs_compile_done;
  code_err_e                                   code_regs_compile_error;
  code_cfg_vec_t                               code_slot_cfg;
  pair_list_t                                  code_bf_load_list;
  pair_list_t         [        BF_ENGINES-1:0] code_bf_dec_list;
  pair_list_t                                  code_verify_list;
  layer_slot_t                                 code_ms_layer;

  // ugr_bf
  logic                                        bf_seq_req_ready;
  logic                                        bf_seq_result_valid;
  dec_result_t                                 bf_seq_result;
  logic                                        bf_sbuf_rd_valid;
  sbuf_rd_req_t                                bf_sbuf_rd_req;
  logic                                        bf_code_load_valid;
  code_col_req_t                               bf_code_load_req;
  logic               [        BF_ENGINES-1:0] bf_code_dec_valid;
  code_col_req_t      [        BF_ENGINES-1:0] bf_code_dec_req;
  logic               [        BF_ENGINES-1:0] bf_verify_dec_valid;
  dec_pair_t          [        BF_ENGINES-1:0] bf_verify_dec;

  // ugr_verify
  logic               [        BF_ENGINES-1:0] verify_bf_dec_ready;
  logic                                        verify_code_valid;
  code_col_req_t                               verify_code_req;
  logic                                        verify_out_alloc_valid;
  out_slot_t                                   verify_out_alloc_slot;
  logic                                        verify_out_wr_valid;
  out_wr_t                                     verify_out_wr;
  logic                                        verify_seq_verdict_valid;
  verdict_t                                    verify_seq_verdict;
  logic                                        verify_ms_dec_ready;
  logic               [            STAT_W-1:0] verify_regs_stat_rdata;
  logic                                        verify_xor_pair_valid;
  dec_pair_t                                   verify_xor_pair;
  logic                                        verify_xor_dec_ready;
  logic                                        verify_cal_pair_valid;
  dec_pair_t                                   verify_cal_pair;

  // ugr_xor
  stripe_status_vec_t                          xor_slot_status;
  tag_vec_t                                    xor_seq_bound;
  logic                                        xor_seq_check_valid;
  stripe_check_t                               xor_seq_check;
  logic                                        xor_seq_rebuild_ready;
  logic                                        xor_verify_dec_valid;
  dec_pair_t                                   xor_verify_dec;
  line_t                                       xor_llr_rd_data;

  // ugr_ms
  logic                                        ms_seq_req_ready;
  logic                                        ms_seq_result_valid;
  dec_result_t                                 ms_seq_result;
  logic                                        ms_code_layer_valid;
  code_layer_req_t                             ms_code_layer_req;
  logic                                        ms_llr_table_valid;
  llr_rd_req_t                                 ms_llr_table_req;
  logic                                        ms_sbuf_soft_rd_valid;
  soft_rd_req_t                                ms_sbuf_soft_rd_req;
  logic                                        ms_sbuf_slot_release_valid;
  logic               [       SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot;
  logic                                        ms_verify_dec_valid;
  dec_pair_t                                   ms_verify_dec;

  // ugr_out
  logic               [         OUT_SLOTS-1:0] out_verify_slot_free;
  logic                                        out_seq_cmd_ready;
  logic                                        out_regs_live_dec_valid;
  slot_t                                       out_regs_live_dec_slot;
  logic                                        out_regs_xfer_error;
  tag_vec_t                                    out_intake_tag_free;

  // ugr_cal
  cal_status_t                                 cal_regs_status;
  cal_record_vec_t                             cal_regs_record;
  logic                                        cal_regs_bin_rd_ready;
  logic                                        cal_regs_bin_rvalid;
  logic               [         CAL_BIN_W-1:0] cal_regs_bin_rdata;
  logic                                        cal_regs_llr_wr_valid;
  cal_llr_wr_t                                 cal_regs_llr_wr;
  logic                                        cal_seq_calibrated_valid;
  tag_t                                        cal_seq_calibrated_tag;

  ugr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sync_rst_n)
  );

  // ports open only once every unit has finished its post-reset walk
  assign top_init_done = regs_init_done & code_init_done & sbuf_init_done & track_init_done &
      cal_init_done;

  ugr_regs u_regs (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .top_init_done           (top_init_done),
      .regs_init_done          (regs_init_done),
      .apb_paddr               (apb_paddr),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_intake_chan_cmd    (regs_intake_chan_cmd),
      .regs_epoch_active       (regs_epoch_active),
      .regs_epoch_valid        (regs_epoch_valid),
      .intake_regs_admit_valid (intake_regs_admit_valid),
      .intake_regs_admit_slot  (intake_regs_admit_slot),
      .intake_regs_chan_state  (intake_regs_chan_state),
      .intake_regs_dup_tag     (intake_regs_dup_tag),
      .intake_regs_stripe_held (intake_regs_stripe_held),
      .out_regs_live_dec_valid (out_regs_live_dec_valid),
      .out_regs_live_dec_slot  (out_regs_live_dec_slot),
      .out_regs_xfer_error     (out_regs_xfer_error),
      .seq_regs_retry_valid    (seq_regs_retry_valid),
      .seq_regs_retry_req      (seq_regs_retry_req),
      .regs_seq_retry_offsets  (regs_seq_retry_offsets),
      .regs_seq_retry_rows     (regs_seq_retry_rows),
      .regs_seq_soft_cfg       (regs_seq_soft_cfg),
      .regs_seq_sense_timeout  (regs_seq_sense_timeout),
      .regs_seq_cancel_timeout (regs_seq_cancel_timeout),
      .seq_regs_sense_timeout  (seq_regs_sense_timeout),
      .seq_regs_cancel_timeout (seq_regs_cancel_timeout),
      .seq_regs_chan_synced    (seq_regs_chan_synced),
      .seq_regs_flush_done     (seq_regs_flush_done),
      .sbuf_regs_stale         (sbuf_regs_stale),
      .sbuf_regs_malformed     (sbuf_regs_malformed),
      .regs_code_shadow_valid  (regs_code_shadow_valid),
      .regs_code_shadow_req    (regs_code_shadow_req),
      .code_regs_shadow_ready  (code_regs_shadow_ready),
      .code_regs_shadow_rvalid (code_regs_shadow_rvalid),
      .code_regs_shadow_rdata  (code_regs_shadow_rdata),
      .regs_code_compile_valid (regs_code_compile_valid),
      .regs_code_compile_slot  (regs_code_compile_slot),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .llr_regs_table_valid    (llr_regs_table_valid),
      .llr_regs_table_req      (llr_regs_table_req),
      .regs_llr_table_row      (regs_llr_table_row),
      .regs_llr_erased_thresh  (regs_llr_erased_thresh),
      .regs_track_group_shift  (regs_track_group_shift),
      .regs_track_est_cfg      (regs_track_est_cfg),
      .regs_track_clear        (regs_track_clear),
      .track_regs_clear_busy   (track_regs_clear_busy),
      .regs_verify_stat_valid  (regs_verify_stat_valid),
      .regs_verify_stat_req    (regs_verify_stat_req),
      .verify_regs_stat_rdata  (verify_regs_stat_rdata),
      .regs_out_data_base      (regs_out_data_base),
      .regs_out_meta_base      (regs_out_meta_base),
      .xor_slot_status         (xor_slot_status),
      .regs_xor_open_valid     (regs_xor_open_valid),
      .regs_xor_open           (regs_xor_open),
      .regs_xor_close          (regs_xor_close),
      .regs_llr_prior          (regs_llr_prior),
      .seq_regs_stripe_error   (seq_regs_stripe_error),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_cal_apply_valid    (regs_cal_apply_valid),
      .regs_cal_apply_mask     (regs_cal_apply_mask),
      .regs_cal_clear_valid    (regs_cal_clear_valid),
      .regs_cal_clear_mask     (regs_cal_clear_mask),
      .regs_cal_samples_clear  (regs_cal_samples_clear),
      .regs_cal_shadow_soft_cfg(regs_cal_shadow_soft_cfg),
      .cal_regs_status         (cal_regs_status),
      .cal_regs_record         (cal_regs_record),
      .regs_cal_bin_rd_valid   (regs_cal_bin_rd_valid),
      .regs_cal_bin_rd         (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready   (cal_regs_bin_rd_ready),
      .cal_regs_bin_rvalid     (cal_regs_bin_rvalid),
      .cal_regs_bin_rdata      (cal_regs_bin_rdata),
      .cal_regs_llr_wr_valid   (cal_regs_llr_wr_valid),
      .cal_regs_llr_wr         (cal_regs_llr_wr)
  );

  ugr_intake u_intake (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .top_init_done            (top_init_done),
      .req_valid                (req_valid),
      .req_ready                (req_ready),
      .req_data                 (req_data),
      .regs_intake_chan_cmd     (regs_intake_chan_cmd),
      .regs_epoch_active        (regs_epoch_active),
      .regs_epoch_valid         (regs_epoch_valid),
      .code_slot_cfg            (code_slot_cfg),
      .intake_regs_admit_valid  (intake_regs_admit_valid),
      .intake_regs_admit_slot   (intake_regs_admit_slot),
      .intake_regs_chan_state   (intake_regs_chan_state),
      .intake_regs_dup_tag      (intake_regs_dup_tag),
      .sbuf_intake_free_segs    (sbuf_intake_free_segs),
      .intake_sbuf_reserve_valid(intake_sbuf_reserve_valid),
      .intake_sbuf_reserve      (intake_sbuf_reserve),
      .intake_seq_admit_valid   (intake_seq_admit_valid),
      .intake_seq_admit_job     (intake_seq_admit_job),
      .intake_seq_flush         (intake_seq_flush),
      .intake_abort_vec         (intake_abort_vec),
      .out_intake_tag_free      (out_intake_tag_free),
      .xor_slot_status          (xor_slot_status),
      .intake_xor_bind_valid    (intake_xor_bind_valid),
      .intake_xor_bind          (intake_xor_bind),
      .intake_regs_stripe_held  (intake_regs_stripe_held)
  );

  ugr_seq u_seq (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .top_init_done             (top_init_done),
      .intake_seq_admit_valid    (intake_seq_admit_valid),
      .intake_seq_admit_job      (intake_seq_admit_job),
      .intake_seq_flush          (intake_seq_flush),
      .intake_abort_vec          (intake_abort_vec),
      .regs_epoch_active         (regs_epoch_active),
      .code_slot_cfg             (code_slot_cfg),
      .seq_regs_retry_valid      (seq_regs_retry_valid),
      .seq_regs_retry_req        (seq_regs_retry_req),
      .regs_seq_retry_offsets    (regs_seq_retry_offsets),
      .regs_seq_retry_rows       (regs_seq_retry_rows),
      .regs_seq_soft_cfg         (regs_seq_soft_cfg),
      .regs_seq_sense_timeout    (regs_seq_sense_timeout),
      .regs_seq_cancel_timeout   (regs_seq_cancel_timeout),
      .seq_regs_sense_timeout    (seq_regs_sense_timeout),
      .seq_regs_cancel_timeout   (seq_regs_cancel_timeout),
      .seq_regs_chan_synced      (seq_regs_chan_synced),
      .seq_regs_flush_done       (seq_regs_flush_done),
      .rd_valid                  (rd_valid),
      .rd_ready                  (rd_ready),
      .rd_data                   (rd_data),
      .rd_cancel_valid           (rd_cancel_valid),
      .rd_cancel_ready           (rd_cancel_ready),
      .rd_cancel_id              (rd_cancel_id),
      .seq_sbuf_read_valid       (seq_sbuf_read_valid),
      .seq_sbuf_read             (seq_sbuf_read),
      .seq_sbuf_flush            (seq_sbuf_flush),
      .sbuf_seq_read_end_valid   (sbuf_seq_read_end_valid),
      .sbuf_seq_read_end         (sbuf_seq_read_end),
      .sbuf_seq_flush_done       (sbuf_seq_flush_done),
      .seq_sbuf_release_valid    (seq_sbuf_release_valid),
      .seq_sbuf_release_tag      (seq_sbuf_release_tag),
      .sbuf_seq_plane_ready      (sbuf_seq_plane_ready),
      .seq_bf_req_valid          (seq_bf_req_valid),
      .seq_bf_req                (seq_bf_req),
      .bf_seq_req_ready          (bf_seq_req_ready),
      .bf_seq_result_valid       (bf_seq_result_valid),
      .bf_seq_result             (bf_seq_result),
      .seq_bf_result_ready       (seq_bf_result_ready),
      .seq_ms_req_valid          (seq_ms_req_valid),
      .seq_ms_req                (seq_ms_req),
      .ms_seq_req_ready          (ms_seq_req_ready),
      .ms_seq_result_valid       (ms_seq_result_valid),
      .ms_seq_result             (ms_seq_result),
      .seq_ms_result_ready       (seq_ms_result_ready),
      .sbuf_seq_slot_free        (sbuf_seq_slot_free),
      .seq_sbuf_slot_claim_valid (seq_sbuf_slot_claim_valid),
      .seq_sbuf_slot_claim       (seq_sbuf_slot_claim),
      .seq_track_lookup_valid    (seq_track_lookup_valid),
      .track_seq_lookup_ready    (track_seq_lookup_ready),
      .seq_track_lookup          (seq_track_lookup),
      .track_seq_lookup_rsp_valid(track_seq_lookup_rsp_valid),
      .track_seq_lookup_rsp      (track_seq_lookup_rsp),
      .seq_track_update_valid    (seq_track_update_valid),
      .track_seq_update_ready    (track_seq_update_ready),
      .seq_track_update          (seq_track_update),
      .seq_track_observe_valid   (seq_track_observe_valid),
      .seq_track_observe         (seq_track_observe),
      .seq_track_est_valid       (seq_track_est_valid),
      .track_seq_est_ready       (track_seq_est_ready),
      .seq_track_est             (seq_track_est),
      .track_seq_est_rsp_valid   (track_seq_est_rsp_valid),
      .track_seq_est_rsp         (track_seq_est_rsp),
      .verify_seq_verdict_valid  (verify_seq_verdict_valid),
      .verify_seq_verdict        (verify_seq_verdict),
      .seq_verify_verdict_ready  (seq_verify_verdict_ready),
      .cal_seq_calibrated_valid  (cal_seq_calibrated_valid),
      .cal_seq_calibrated_tag    (cal_seq_calibrated_tag),
      .seq_verify_stat_valid     (seq_verify_stat_valid),
      .seq_verify_stat           (seq_verify_stat),
      .seq_out_cmd_valid         (seq_out_cmd_valid),
      .seq_out_cmd               (seq_out_cmd),
      .out_seq_cmd_ready         (out_seq_cmd_ready),
      .xor_slot_status           (xor_slot_status),
      .xor_seq_bound             (xor_seq_bound),
      .xor_seq_check_valid       (xor_seq_check_valid),
      .xor_seq_check             (xor_seq_check),
      .seq_xor_end_valid         (seq_xor_end_valid),
      .seq_xor_end               (seq_xor_end),
      .seq_xor_rebuild_valid     (seq_xor_rebuild_valid),
      .xor_seq_rebuild_ready     (xor_seq_rebuild_ready),
      .seq_xor_rebuild           (seq_xor_rebuild),
      .seq_regs_stripe_error     (seq_regs_stripe_error)
  );

  ugr_track u_track (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .track_init_done           (track_init_done),
      .regs_track_group_shift    (regs_track_group_shift),
      .regs_track_est_cfg        (regs_track_est_cfg),
      .code_slot_cfg             (code_slot_cfg),
      .regs_track_clear          (regs_track_clear),
      .track_regs_clear_busy     (track_regs_clear_busy),
      .seq_track_lookup_valid    (seq_track_lookup_valid),
      .track_seq_lookup_ready    (track_seq_lookup_ready),
      .seq_track_lookup          (seq_track_lookup),
      .track_seq_lookup_rsp_valid(track_seq_lookup_rsp_valid),
      .track_seq_lookup_rsp      (track_seq_lookup_rsp),
      .seq_track_update_valid    (seq_track_update_valid),
      .track_seq_update_ready    (track_seq_update_ready),
      .seq_track_update          (seq_track_update),
      .seq_track_observe_valid   (seq_track_observe_valid),
      .seq_track_observe         (seq_track_observe),
      .seq_track_est_valid       (seq_track_est_valid),
      .track_seq_est_ready       (track_seq_est_ready),
      .seq_track_est             (seq_track_est),
      .track_seq_est_rsp_valid   (track_seq_est_rsp_valid),
      .track_seq_est_rsp         (track_seq_est_rsp)
  );

  ugr_ms u_ms (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .seq_ms_req_valid          (seq_ms_req_valid),
      .ms_seq_req_ready          (ms_seq_req_ready),
      .seq_ms_req                (seq_ms_req),
      .ms_seq_result_valid       (ms_seq_result_valid),
      .seq_ms_result_ready       (seq_ms_result_ready),
      .ms_seq_result             (ms_seq_result),
      .intake_abort_vec          (intake_abort_vec),
      .code_slot_cfg             (code_slot_cfg),
      .ms_code_layer_valid       (ms_code_layer_valid),
      .ms_code_layer_req         (ms_code_layer_req),
      .code_ms_layer             (code_ms_layer),
      .ms_llr_table_valid        (ms_llr_table_valid),
      .ms_llr_table_req          (ms_llr_table_req),
      .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
      .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
      .llr_ms_col_valid          (llr_ms_col_valid),
      .llr_ms_col                (llr_ms_col),
      .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
      .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot),
      .ms_verify_dec_valid       (ms_verify_dec_valid),
      .verify_ms_dec_ready       (verify_ms_dec_ready),
      .ms_verify_dec             (ms_verify_dec)
  );

  ugr_sbuf u_sbuf (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .top_init_done             (top_init_done),
      .sbuf_init_done            (sbuf_init_done),
      .sense_tvalid              (sense_tvalid),
      .sense_tready              (sense_tready),
      .sense_tdata               (sense_tdata),
      .sense_tid                 (sense_tid),
      .sense_tuser               (sense_tuser),
      .sense_tlast               (sense_tlast),
      .sbuf_intake_free_segs     (sbuf_intake_free_segs),
      .intake_sbuf_reserve_valid (intake_sbuf_reserve_valid),
      .intake_sbuf_reserve       (intake_sbuf_reserve),
      .intake_abort_vec          (intake_abort_vec),
      .seq_sbuf_read_valid       (seq_sbuf_read_valid),
      .seq_sbuf_read             (seq_sbuf_read),
      .seq_sbuf_flush            (seq_sbuf_flush),
      .sbuf_seq_read_end_valid   (sbuf_seq_read_end_valid),
      .sbuf_seq_read_end         (sbuf_seq_read_end),
      .sbuf_seq_flush_done       (sbuf_seq_flush_done),
      .seq_sbuf_release_valid    (seq_sbuf_release_valid),
      .seq_sbuf_release_tag      (seq_sbuf_release_tag),
      .sbuf_seq_plane_ready      (sbuf_seq_plane_ready),
      .sbuf_seq_slot_free        (sbuf_seq_slot_free),
      .seq_sbuf_slot_claim_valid (seq_sbuf_slot_claim_valid),
      .seq_sbuf_slot_claim       (seq_sbuf_slot_claim),
      .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
      .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot),
      .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
      .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
      .sbuf_llr_soft_rsp_valid   (sbuf_llr_soft_rsp_valid),
      .sbuf_llr_soft_rsp         (sbuf_llr_soft_rsp),
      .bf_sbuf_rd_valid          (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req            (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready          (sbuf_bf_rd_ready),
      .sbuf_llr_rd_valid         (sbuf_llr_rd_valid),
      .sbuf_llr_rd_rsp           (sbuf_llr_rd_rsp),
      .sbuf_regs_stale           (sbuf_regs_stale),
      .sbuf_regs_malformed       (sbuf_regs_malformed)
  );

  ugr_llr u_llr (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .sbuf_llr_rd_valid      (sbuf_llr_rd_valid),
      .sbuf_llr_rd_rsp        (sbuf_llr_rd_rsp),
      .regs_llr_erased_thresh (regs_llr_erased_thresh),
      .llr_bf_pair_valid      (llr_bf_pair_valid),
      .llr_bf_pair            (llr_bf_pair),
      .llr_bf_count_valid     (llr_bf_count_valid),
      .llr_bf_count           (llr_bf_count),
      .ms_llr_table_valid     (ms_llr_table_valid),
      .ms_llr_table_req       (ms_llr_table_req),
      .llr_regs_table_valid   (llr_regs_table_valid),
      .llr_regs_table_req     (llr_regs_table_req),
      .regs_llr_table_row     (regs_llr_table_row),
      .sbuf_llr_soft_rsp_valid(sbuf_llr_soft_rsp_valid),
      .sbuf_llr_soft_rsp      (sbuf_llr_soft_rsp),
      .llr_ms_col_valid       (llr_ms_col_valid),
      .llr_ms_col             (llr_ms_col),
      .llr_cal_col_valid      (llr_cal_col_valid),
      .llr_cal_col            (llr_cal_col),
      .regs_llr_prior         (regs_llr_prior),
      .llr_xor_rd_valid       (llr_xor_rd_valid),
      .llr_xor_rd             (llr_xor_rd),
      .xor_llr_rd_data        (xor_llr_rd_data)
  );

  ugr_code u_code (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .code_init_done         (code_init_done),
      .regs_code_shadow_valid (regs_code_shadow_valid),
      .regs_code_shadow_req   (regs_code_shadow_req),
      .code_regs_shadow_ready (code_regs_shadow_ready),
      .code_regs_shadow_rvalid(code_regs_shadow_rvalid),
      .code_regs_shadow_rdata (code_regs_shadow_rdata),
      .regs_code_compile_valid(regs_code_compile_valid),
      .regs_code_compile_slot (regs_code_compile_slot),
      .code_regs_compile_done (code_regs_compile_done),
      .code_regs_compile_error(code_regs_compile_error),
      .code_slot_cfg          (code_slot_cfg),
      .bf_code_load_valid     (bf_code_load_valid),
      .bf_code_load_req       (bf_code_load_req),
      .code_bf_load_list      (code_bf_load_list),
      .bf_code_dec_valid      (bf_code_dec_valid),
      .bf_code_dec_req        (bf_code_dec_req),
      .code_bf_dec_list       (code_bf_dec_list),
      .verify_code_valid      (verify_code_valid),
      .verify_code_req        (verify_code_req),
      .code_verify_list       (code_verify_list),
      .ms_code_layer_valid    (ms_code_layer_valid),
      .ms_code_layer_req      (ms_code_layer_req),
      .code_ms_layer          (code_ms_layer)
  );

  ugr_bf u_bf (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .seq_bf_req_valid   (seq_bf_req_valid),
      .seq_bf_req         (seq_bf_req),
      .bf_seq_req_ready   (bf_seq_req_ready),
      .bf_seq_result_valid(bf_seq_result_valid),
      .bf_seq_result      (bf_seq_result),
      .seq_bf_result_ready(seq_bf_result_ready),
      .intake_abort_vec   (intake_abort_vec),
      .bf_sbuf_rd_valid   (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req     (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready   (sbuf_bf_rd_ready),
      .llr_bf_pair_valid  (llr_bf_pair_valid),
      .llr_bf_pair        (llr_bf_pair),
      .llr_bf_count_valid (llr_bf_count_valid),
      .llr_bf_count       (llr_bf_count),
      .code_slot_cfg      (code_slot_cfg),
      .bf_code_load_valid (bf_code_load_valid),
      .bf_code_load_req   (bf_code_load_req),
      .code_bf_load_list  (code_bf_load_list),
      .bf_code_dec_valid  (bf_code_dec_valid),
      .bf_code_dec_req    (bf_code_dec_req),
      .code_bf_dec_list   (code_bf_dec_list),
      .bf_verify_dec_valid(bf_verify_dec_valid),
      .bf_verify_dec      (bf_verify_dec),
      .verify_bf_dec_ready(verify_bf_dec_ready)
  );

  ugr_verify u_verify (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .bf_verify_dec_valid     (bf_verify_dec_valid),
      .bf_verify_dec           (bf_verify_dec),
      .verify_bf_dec_ready     (verify_bf_dec_ready),
      .ms_verify_dec_valid     (ms_verify_dec_valid),
      .ms_verify_dec           (ms_verify_dec),
      .verify_ms_dec_ready     (verify_ms_dec_ready),
      .code_slot_cfg           (code_slot_cfg),
      .verify_code_valid       (verify_code_valid),
      .verify_code_req         (verify_code_req),
      .code_verify_list        (code_verify_list),
      .out_verify_slot_free    (out_verify_slot_free),
      .verify_out_alloc_valid  (verify_out_alloc_valid),
      .verify_out_alloc_slot   (verify_out_alloc_slot),
      .verify_out_wr_valid     (verify_out_wr_valid),
      .verify_out_wr           (verify_out_wr),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_verify_verdict_ready(seq_verify_verdict_ready),
      .seq_verify_stat_valid   (seq_verify_stat_valid),
      .seq_verify_stat         (seq_verify_stat),
      .regs_verify_stat_valid  (regs_verify_stat_valid),
      .regs_verify_stat_req    (regs_verify_stat_req),
      .verify_regs_stat_rdata  (verify_regs_stat_rdata),
      .xor_verify_dec_valid    (xor_verify_dec_valid),
      .xor_verify_dec          (xor_verify_dec),
      .verify_xor_dec_ready    (verify_xor_dec_ready),
      .verify_xor_pair_valid   (verify_xor_pair_valid),
      .verify_xor_pair         (verify_xor_pair),
      .verify_cal_pair_valid   (verify_cal_pair_valid),
      .verify_cal_pair         (verify_cal_pair)
  );

  ugr_xor u_xor (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .code_slot_cfg           (code_slot_cfg),
      .xor_slot_status         (xor_slot_status),
      .xor_seq_bound           (xor_seq_bound),
      .regs_xor_open_valid     (regs_xor_open_valid),
      .regs_xor_open           (regs_xor_open),
      .regs_xor_close          (regs_xor_close),
      .intake_xor_bind_valid   (intake_xor_bind_valid),
      .intake_xor_bind         (intake_xor_bind),
      .verify_xor_pair_valid   (verify_xor_pair_valid),
      .verify_xor_pair         (verify_xor_pair),
      .xor_seq_check_valid     (xor_seq_check_valid),
      .xor_seq_check           (xor_seq_check),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_verify_verdict_ready(seq_verify_verdict_ready),
      .seq_xor_end_valid       (seq_xor_end_valid),
      .seq_xor_end             (seq_xor_end),
      .seq_xor_rebuild_valid   (seq_xor_rebuild_valid),
      .xor_seq_rebuild_ready   (xor_seq_rebuild_ready),
      .seq_xor_rebuild         (seq_xor_rebuild),
      .xor_verify_dec_valid    (xor_verify_dec_valid),
      .xor_verify_dec          (xor_verify_dec),
      .verify_xor_dec_ready    (verify_xor_dec_ready),
      .llr_xor_rd_valid        (llr_xor_rd_valid),
      .llr_xor_rd_req          (llr_xor_rd),
      .xor_llr_rd_data         (xor_llr_rd_data)
  );

  ugr_cal u_cal (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .cal_init_done           (cal_init_done),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_cal_apply_valid    (regs_cal_apply_valid),
      .regs_cal_apply_mask     (regs_cal_apply_mask),
      .regs_cal_clear_valid    (regs_cal_clear_valid),
      .regs_cal_clear_mask     (regs_cal_clear_mask),
      .regs_cal_samples_clear  (regs_cal_samples_clear),
      .regs_cal_shadow_soft_cfg(regs_cal_shadow_soft_cfg),
      .regs_epoch_active       (regs_epoch_active),
      .regs_seq_soft_cfg       (regs_seq_soft_cfg),
      .cal_regs_status         (cal_regs_status),
      .cal_regs_record         (cal_regs_record),
      .regs_cal_bin_rd_valid   (regs_cal_bin_rd_valid),
      .regs_cal_bin_rd         (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready   (cal_regs_bin_rd_ready),
      .cal_regs_bin_rvalid     (cal_regs_bin_rvalid),
      .cal_regs_bin_rdata      (cal_regs_bin_rdata),
      .cal_regs_llr_wr_valid   (cal_regs_llr_wr_valid),
      .cal_regs_llr_wr         (cal_regs_llr_wr),
      .seq_ms_req_valid        (seq_ms_req_valid),
      .ms_seq_req_ready        (ms_seq_req_ready),
      .seq_ms_req              (seq_ms_req),
      .llr_cal_col_valid       (llr_cal_col_valid),
      .llr_cal_col             (llr_cal_col),
      .verify_cal_pair_valid   (verify_cal_pair_valid),
      .verify_cal_pair         (verify_cal_pair),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_out_cmd_valid       (seq_out_cmd_valid),
      .out_seq_cmd_ready       (out_seq_cmd_ready),
      .seq_out_cmd             (seq_out_cmd),
      .cal_seq_calibrated_valid(cal_seq_calibrated_valid),
      .cal_seq_calibrated_tag  (cal_seq_calibrated_tag)
  );

  ugr_out u_out (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .top_init_done          (top_init_done),
      .out_verify_slot_free   (out_verify_slot_free),
      .verify_out_alloc_valid (verify_out_alloc_valid),
      .verify_out_alloc_slot  (verify_out_alloc_slot),
      .verify_out_wr_valid    (verify_out_wr_valid),
      .verify_out_wr          (verify_out_wr),
      .seq_out_cmd_valid      (seq_out_cmd_valid),
      .seq_out_cmd            (seq_out_cmd),
      .out_seq_cmd_ready      (out_seq_cmd_ready),
      .regs_out_data_base     (regs_out_data_base),
      .regs_out_meta_base     (regs_out_meta_base),
      .axi_awid               (axi_awid),
      .axi_awaddr             (axi_awaddr),
      .axi_awlen              (axi_awlen),
      .axi_awsize             (axi_awsize),
      .axi_awburst            (axi_awburst),
      .axi_awlock             (axi_awlock),
      .axi_awcache            (axi_awcache),
      .axi_awprot             (axi_awprot),
      .axi_awqos              (axi_awqos),
      .axi_awvalid            (axi_awvalid),
      .axi_awready            (axi_awready),
      .axi_wdata              (axi_wdata),
      .axi_wstrb              (axi_wstrb),
      .axi_wlast              (axi_wlast),
      .axi_wvalid             (axi_wvalid),
      .axi_wready             (axi_wready),
      .axi_bid                (axi_bid),
      .axi_bresp              (axi_bresp),
      .axi_bvalid             (axi_bvalid),
      .axi_bready             (axi_bready),
      .cpl_valid              (cpl_valid),
      .cpl_ready              (cpl_ready),
      .cpl_data               (cpl_data),
      .out_regs_live_dec_valid(out_regs_live_dec_valid),
      .out_regs_live_dec_slot (out_regs_live_dec_slot),
      .out_regs_xfer_error    (out_regs_xfer_error),
      .out_intake_tag_free    (out_intake_tag_free)
  );

endmodule
