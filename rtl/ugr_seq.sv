module ugr_seq
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // admission, abort and flush
    input logic                     intake_seq_admit_valid,
    input job_t                     intake_seq_admit_job,
    input logic     [NUM_CHANS-1:0] intake_seq_flush,
    input tag_vec_t                 intake_abort_vec,

    // tables and settings
    input  epoch_t                        regs_epoch_active,
    input  code_cfg_vec_t                 code_slot_cfg,
    output logic                          seq_regs_retry_valid,
    output retry_rd_req_t                 seq_regs_retry_req,
    input  offsets_t                      regs_seq_retry_offsets,
    input  retry_rows_t                   regs_seq_retry_rows,
    input  soft_cfg_vec_t                 regs_seq_soft_cfg,
    input  timeout_t                      regs_seq_sense_timeout,
    input  timeout_t                      regs_seq_cancel_timeout,
    output logic                          seq_regs_sense_timeout,
    output logic          [NUM_CHANS-1:0] seq_regs_cancel_timeout,
    output logic          [NUM_CHANS-1:0] seq_regs_chan_synced,
    output logic          [NUM_CHANS-1:0] seq_regs_flush_done,

    // read ports to the channel sequencers
    output logic     [NUM_CHANS-1:0] rd_valid,
    input  logic     [NUM_CHANS-1:0] rd_ready,
    output rd_req_t  [NUM_CHANS-1:0] rd_data,
    output logic     [NUM_CHANS-1:0] rd_cancel_valid,
    input  logic     [NUM_CHANS-1:0] rd_cancel_ready,
    output read_id_t [NUM_CHANS-1:0] rd_cancel_id,

    // sense buffer
    output logic                       seq_sbuf_read_valid,
    output sbuf_read_t                 seq_sbuf_read,
    output logic       [NUM_CHANS-1:0] seq_sbuf_flush,
    input  logic       [NUM_CHANS-1:0] sbuf_seq_read_end_valid,
    input  read_end_t  [NUM_CHANS-1:0] sbuf_seq_read_end,
    input  logic       [NUM_CHANS-1:0] sbuf_seq_flush_done,
    output logic                       seq_sbuf_release_valid,
    output tag_t                       seq_sbuf_release_tag,
    input  tag_vec_t                   sbuf_seq_plane_ready,

    // bit-flipping decoder
    output logic        seq_bf_req_valid,
    output bf_req_t     seq_bf_req,
    input  logic        bf_seq_req_ready,
    input  logic        bf_seq_result_valid,
    input  dec_result_t bf_seq_result,
    output logic        seq_bf_result_ready,

    // min-sum decoder
    output logic        seq_ms_req_valid,
    output ms_req_t     seq_ms_req,
    input  logic        ms_seq_req_ready,
    input  logic        ms_seq_result_valid,
    input  dec_result_t ms_seq_result,
    output logic        seq_ms_result_ready,

    // soft slots
    input  logic        [SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    output logic                         seq_sbuf_slot_claim_valid,
    output soft_claim_t                  seq_sbuf_slot_claim,

    // read-level history and estimator
    output logic         seq_track_lookup_valid,
    input  logic         track_seq_lookup_ready,
    output hist_lookup_t seq_track_lookup,
    input  logic         track_seq_lookup_rsp_valid,
    input  hist_rsp_t    track_seq_lookup_rsp,
    output logic         seq_track_update_valid,
    input  logic         track_seq_update_ready,
    output hist_update_t seq_track_update,
    output logic         seq_track_observe_valid,
    output est_observe_t seq_track_observe,
    output logic         seq_track_est_valid,
    input  logic         track_seq_est_ready,
    output est_req_t     seq_track_est,
    input  logic         track_seq_est_rsp_valid,
    input  est_rsp_t     track_seq_est_rsp,

    // verifier verdicts
    input  logic     verify_seq_verdict_valid,
    input  verdict_t verify_seq_verdict,
    output logic     seq_verify_verdict_ready,

    // calibration samples added
    input logic cal_seq_calibrated_valid,
    input tag_t cal_seq_calibrated_tag,

    // statistics
    output logic        seq_verify_stat_valid,
    output stat_event_t seq_verify_stat,

    // stripe slots
    input  stripe_status_vec_t xor_slot_status,
    input  tag_vec_t           xor_seq_bound,
    input  logic               xor_seq_check_valid,
    input  stripe_check_t      xor_seq_check,
    output logic               seq_xor_end_valid,
    output stripe_end_t        seq_xor_end,
    output logic               seq_xor_rebuild_valid,
    output rebuild_req_t       seq_xor_rebuild,
    input  logic               xor_seq_rebuild_ready,
    output logic               seq_regs_stripe_error,

    // completions
    output logic     seq_out_cmd_valid,
    output out_cmd_t seq_out_cmd,
    input  logic     out_seq_cmd_ready
);


  // job state
  tag_vec_t                                     in_rd_want;
  tag_vec_t                                     in_rd_out;
  tag_vec_t                                     in_rd_end;
  tag_vec_t                                     in_dec_want;
  tag_vec_t                                     in_cpl_want;
  tag_vec_t    [NUM_CHANS-1:0]                  on_chan;
  chan_t       [ NUM_TAGS-1:0]                  chan_q;
  slot_t       [ NUM_TAGS-1:0]                  slot_q;
  logic        [ NUM_TAGS-1:0][    PTYPE_W-1:0] ptype_q;
  seq_esc_t    [ NUM_TAGS-1:0]                  esc_q;
  logic        [ NUM_TAGS-1:0][      GEN_W-1:0] gen_q;
  logic        [ NUM_TAGS-1:0][    STEPS_W-1:0] steps_q;
  cpl_status_e [ NUM_TAGS-1:0]                  status_q;
  out_slot_t   [ NUM_TAGS-1:0]                  out_slot_q;
  seq_cancel_e [ NUM_TAGS-1:0]                  cancel_q;
  tag_vec_t                                     admitted_q;
  tag_vec_t                                     issued_q;
  tag_vec_t                                     iss_bank_q;
  tag_vec_t                                     decoded_q;
  tag_vec_t                                     dec_bank_q;
  tag_vec_t                                     clean_q;
  tag_vec_t                                     sense_error_q;
  tag_vec_t                                     slot_valid_q;
  tag_vec_t                                     write_data_q;
  tag_vec_t                                     end_ok_q;
  tag_vec_t                                     end_abort_q;
  tag_vec_t                                     timed_out_q;
  tag_vec_t                                     restart_q;
  tag_vec_t                                     expired_q;
  tag_vec_t                                     in_stage_h;
  tag_vec_t                                     in_stage_t;
  tag_vec_t                                     in_stage_s;
  tag_vec_t                                     offsets_wait;
  tag_vec_t                                     observed_q;
  tag_vec_t                                     slot_held_q;
  logic        [ NUM_TAGS-1:0][SOFT_SLOT_W-1:0] soft_slot_q;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      in_stage_h[t] = esc_q[t].stage == STAGE_H;
      in_stage_t[t] = esc_q[t].stage == STAGE_T;
      in_stage_s[t] = esc_q[t].stage == STAGE_S;
    end
  end

  // initial flush of every channel
  logic                 init_seen_q;
  logic                 init_flush;
  logic [NUM_CHANS-1:0] flush_now;

  assign init_flush = top_init_done && !init_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (init_flush) begin
      init_seen_q <= 1'b1;
    end
  end

  // A flush of a channel that still owes a marker is dropped. No read has gone out on the
  // channel since the owed flush, and ugr_sbuf discards only up to the next marker, so a second
  // FLUSH would leave one marker unmatched and the channel never synced.
  assign flush_now      = (intake_seq_flush & seq_regs_chan_synced) | {NUM_CHANS{init_flush}};
  assign seq_sbuf_flush = flush_now;

  // admission
  job_t        admit_job;
  tag_t        admit_tag;
  logic        admit_real;
  logic        admit_read;
  logic        admit_refuse;
  logic        admit_rebuild;
  seq_phase_e  admit_phase;
  cpl_status_e admit_status;
  seq_addr_t   admit_addr;

  assign admit_job = intake_seq_admit_job;
  assign admit_tag = admit_job.req.tag;
  assign admit_real = intake_seq_admit_valid && !admit_job.aborted && !admit_job.stripe_refused;
  assign admit_read = admit_real && !admit_refuse && !admit_rebuild;
  assign admit_addr.die = admit_job.req.die;
  assign admit_addr.plane = admit_job.req.plane;
  assign admit_addr.block = admit_job.req.block;
  assign admit_addr.page = admit_job.req.page;

  // A refused target, or one whose C differs from its slot, completes without a read. A rebuild
  // goes straight to the dispatch, which sends it to ugr_xor.
  always_comb begin
    admit_status = CPL_UNCORRECTABLE;
    if (admit_job.aborted) begin
      admit_phase  = PH_CPL_WANT;
      admit_status = CPL_ABORTED;
    end else if (admit_refuse) begin
      admit_phase = PH_CPL_WANT;
    end else if (admit_rebuild) begin
      admit_phase = PH_DEC_WANT;
    end else begin
      admit_phase = PH_RD_WANT;
    end
  end

  // stripe state of every job
  tag_vec_t                    member;
  tag_vec_t                    has_role;
  tag_vec_t                    assist_want;
  tag_vec_t                    crc_zero_page;
  stripe_slot_t [NUM_TAGS-1:0] stripe_slot_q;
  tag_vec_t                    rebuild_q;
  tag_vec_t                    assisted_q;
  tag_vec_t                    break_slot;
  tag_vec_t                    stripe_error;
  logic                        drain_valid;
  logic                        assist_fire;
  tag_t                        assist_fire_tag;

  // age order, shared by the read, decode and completion arbiters
  tag_vec_t     [NUM_TAGS-1:0] elders;

  ugr_seq_age u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .admit_valid(intake_seq_admit_valid),
      .admit_tag  (admit_tag),
      .elders     (elders)
  );

  // reads
  tag_vec_t               read_allow;
  tag_vec_t               read_grant_hit;
  logic                   read_fire_valid;
  tag_t                   read_fire_tag;
  tag_vec_t               read_fire_hit;
  tag_vec_t               read_kill_hit;
  logic     [  GEN_W-1:0] read_fire_gen;
  logic     [STEPS_W-1:0] read_fire_steps;
  logic                   read_fire_bank;
  offsets_t               read_fire_offsets;
  tag_vec_t               accept_hit;
  tag_vec_t               end_hit;
  tag_vec_t               end_abort_hit;
  tag_vec_t               end_abort;
  tag_vec_t               end_ok;
  tag_vec_t               cancel_queue_hit;
  tag_vec_t               cancel_sent_hit;
  logic                   hist_wr_valid;
  tag_t                   hist_wr_tag;
  offsets_t               hist_wr_offsets;
  logic                   est_wr_valid;
  tag_t                   est_wr_tag;
  offsets_t               est_wr_offsets;

  // a soft read waits for its slot, and every read for the offsets it is to use
  assign read_allow = ~offsets_wait & (~in_stage_s | slot_held_q);

  ugr_seq_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flush_now              (flush_now),
      .elders                 (elders),
      .intake_abort_vec       (intake_abort_vec),
      .code_slot_cfg          (code_slot_cfg),
      .regs_seq_soft_cfg      (regs_seq_soft_cfg),
      .in_rd_want             (in_rd_want),
      .in_rd_out              (in_rd_out),
      .on_chan                (on_chan),
      .chan_q                 (chan_q),
      .slot_q                 (slot_q),
      .ptype_q                (ptype_q),
      .esc_q                  (esc_q),
      .gen_q                  (gen_q),
      .steps_q                (steps_q),
      .dec_bank_q             (dec_bank_q),
      .timed_out_q            (timed_out_q),
      .cancel_q               (cancel_q),
      .read_allow             (read_allow),
      .observed_q             (observed_q),
      .soft_slot_q            (soft_slot_q),
      .hist_wr_valid          (hist_wr_valid),
      .hist_wr_tag            (hist_wr_tag),
      .hist_wr_offsets        (hist_wr_offsets),
      .est_wr_valid           (est_wr_valid),
      .est_wr_tag             (est_wr_tag),
      .est_wr_offsets         (est_wr_offsets),
      .admit_real             (admit_real),
      .admit_tag              (admit_tag),
      .admit_addr             (admit_addr),
      .seq_regs_retry_valid   (seq_regs_retry_valid),
      .seq_regs_retry_req     (seq_regs_retry_req),
      .regs_seq_retry_offsets (regs_seq_retry_offsets),
      .grant_hit              (read_grant_hit),
      .fire_valid             (read_fire_valid),
      .fire_tag               (read_fire_tag),
      .fire_hit               (read_fire_hit),
      .kill_hit               (read_kill_hit),
      .fire_gen               (read_fire_gen),
      .fire_steps             (read_fire_steps),
      .fire_bank              (read_fire_bank),
      .fire_offsets           (read_fire_offsets),
      .accept_hit             (accept_hit),
      .end_hit                (end_hit),
      .end_abort_hit          (end_abort_hit),
      .end_abort              (end_abort),
      .end_ok                 (end_ok),
      .cancel_queue_hit       (cancel_queue_hit),
      .cancel_sent_hit        (cancel_sent_hit),
      .seq_sbuf_read_valid    (seq_sbuf_read_valid),
      .seq_sbuf_read          (seq_sbuf_read),
      .sbuf_seq_read_end_valid(sbuf_seq_read_end_valid),
      .sbuf_seq_read_end      (sbuf_seq_read_end),
      .sbuf_seq_flush_done    (sbuf_seq_flush_done),
      .sbuf_seq_plane_ready   (sbuf_seq_plane_ready),
      .seq_regs_flush_done    (seq_regs_flush_done),
      .seq_regs_chan_synced   (seq_regs_chan_synced),
      .rd_valid               (rd_valid),
      .rd_ready               (rd_ready),
      .rd_data                (rd_data),
      .rd_cancel_valid        (rd_cancel_valid),
      .rd_cancel_ready        (rd_cancel_ready),
      .rd_cancel_id           (rd_cancel_id)
  );

  // sense and cancel timeouts
  tag_vec_t sense_armed;
  tag_vec_t cancel_armed;
  logic     sweep_valid;
  tag_t     sweep_tag;
  logic     sweep_restart;
  logic     fire_sense;
  logic     fire_cancel;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      sense_armed[t]  = cancel_q[t] == CANCEL_NONE && !timed_out_q[t] && !intake_abort_vec[t];
      cancel_armed[t] = cancel_q[t] == CANCEL_SENT && !expired_q[t];
    end
  end

  ugr_seq_timer u_timer (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (init_seen_q),
      .reading       (in_rd_out),
      .restart       (restart_q),
      .sense_armed   (sense_armed),
      .cancel_armed  (cancel_armed),
      .sense_timeout (regs_seq_sense_timeout),
      .cancel_timeout(regs_seq_cancel_timeout),
      .sweep_valid   (sweep_valid),
      .sweep_tag     (sweep_tag),
      .sweep_restart (sweep_restart),
      .fire_sense    (fire_sense),
      .fire_cancel   (fire_cancel)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_sense_timeout  <= 1'b0;
      seq_regs_cancel_timeout <= '0;
    end else if (sweep_valid) begin
      seq_regs_sense_timeout  <= fire_sense;
      seq_regs_cancel_timeout <= fire_cancel ? NUM_CHANS'(1) << chan_q[sweep_tag] : '0;
    end
  end

  // read ends, one per cycle
  tag_vec_t      e_pick_hit;
  logic          e1_valid_q;
  tag_t          e1_tag_q;
  logic          e1_ok_q;
  logic          e1_sense_error_q;
  tag_vec_t      end_failed;
  seq_esc_step_t e1_step;
  logic          e1_abort;
  tag_vec_t      e1_hit;
  seq_phase_e    e1_phase;
  cpl_status_e   e1_status;
  logic          e1_esc_we;

  assign e_pick_hit = first_set(in_rd_end);

  // A read that timed out fails even when its last page made it. Its sense_error follows the
  // abort bit of its end cycle, while ABORTED follows the present one.
  assign end_failed = ~end_ok_q | timed_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q       <= 1'b0;
      e1_tag_q         <= '0;
      e1_ok_q          <= 1'b0;
      e1_sense_error_q <= 1'b0;
    end else if (e1_valid_q || e_pick_hit != '0) begin
      e1_valid_q       <= e_pick_hit != '0;
      e1_tag_q         <= tag_of(e_pick_hit);
      e1_ok_q          <= |(e_pick_hit & ~end_failed);
      e1_sense_error_q <= |(e_pick_hit & end_failed & (~end_abort_q | timed_out_q));
    end
  end

  assign e1_step = escalate_read(
      esc_q[e1_tag_q], regs_seq_retry_rows[slot_q[e1_tag_q]][ptype_q[e1_tag_q]]
  );
  assign e1_abort = intake_abort_vec[e1_tag_q];
  assign e1_hit = tag_bit(e1_valid_q, e1_tag_q);

  // a failed read counts as a failed decode of its stage, except in stages T and S
  always_comb begin
    e1_esc_we = 1'b0;
    e1_status = CPL_UNCORRECTABLE;
    if (e1_abort) begin
      e1_phase  = PH_CPL_WANT;
      e1_status = CPL_ABORTED;
    end else if (e1_ok_q) begin
      e1_phase = PH_DEC_WANT;
    end else if (e1_step.more) begin
      e1_phase  = PH_RD_WANT;
      e1_esc_we = 1'b1;
    end else begin
      e1_phase = PH_CPL_WANT;
    end
  end

  // decode dispatch, oldest job first
  tag_vec_t dispatch_hit;
  tag_vec_t dec_fire_hit;

  ugr_seq_dispatch u_dispatch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .elders               (elders),
      .intake_abort_vec     (intake_abort_vec),
      .admit_real           (admit_real),
      .admit_tag            (admit_tag),
      .admit_age            (admit_job.age),
      .admit_bucket         (admit_job.req.bucket),
      .in_dec_want          (in_dec_want),
      .in_stage_h           (in_stage_h),
      .in_stage_s           (in_stage_s),
      .chan_q               (chan_q),
      .slot_q               (slot_q),
      .ptype_q              (ptype_q),
      .soft_slot_q          (soft_slot_q),
      .xor_slot_status      (xor_slot_status),
      .member               (member),
      .assist_want          (assist_want),
      .crc_zero_page        (crc_zero_page),
      .stripe_slot_q        (stripe_slot_q),
      .rebuild_q            (rebuild_q),
      .dispatch_hit         (dispatch_hit),
      .fire_hit             (dec_fire_hit),
      .assist_fire          (assist_fire),
      .assist_fire_tag      (assist_fire_tag),
      .seq_bf_req_valid     (seq_bf_req_valid),
      .seq_bf_req           (seq_bf_req),
      .bf_seq_req_ready     (bf_seq_req_ready),
      .seq_ms_req_valid     (seq_ms_req_valid),
      .seq_ms_req           (seq_ms_req),
      .ms_seq_req_ready     (ms_seq_req_ready),
      .seq_xor_rebuild_valid(seq_xor_rebuild_valid),
      .seq_xor_rebuild      (seq_xor_rebuild),
      .xor_seq_rebuild_ready(xor_seq_rebuild_ready)
  );

  // decode results
  logic           r1_valid_q;
  dec_result_t    r1_q;
  logic           r1_observe;
  tag_t           r1_tag;
  seq_esc_step_t  r1_step;
  logic           r1_abort;
  logic           r1_decoded;
  tag_vec_t       r1_hit;
  seq_phase_e     r1_phase;
  cpl_status_e    r1_status;
  logic           r1_esc_we;
  logic           r1_forced;
  seq_dec_stats_t r1_stats;

  // ugr_ms waits a cycle when both decoders deliver together, so one stage serves both
  assign seq_bf_result_ready = 1'b1;
  assign seq_ms_result_ready = !bf_seq_result_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_q       <= '0;
    end else if (r1_valid_q || bf_seq_result_valid || ms_seq_result_valid) begin
      r1_valid_q <= bf_seq_result_valid || ms_seq_result_valid;
      r1_q       <= bf_seq_result_valid ? bf_seq_result : ms_seq_result;
    end
  end

  assign r1_tag = r1_q.tag;
  assign r1_step = escalate(esc_q[r1_tag], regs_seq_retry_rows[slot_q[r1_tag]][ptype_q[r1_tag]]);
  assign r1_abort = intake_abort_vec[r1_tag];
  assign r1_decoded = r1_valid_q && !r1_q.aborted;
  assign r1_hit = tag_bit(r1_valid_q, r1_tag);
  assign r1_observe = r1_decoded && !r1_q.erased && !in_stage_t[r1_tag] && !in_stage_s[r1_tag];
  assign r1_forced = member[r1_tag] && in_stage_s[r1_tag];
  assign drain_valid = r1_decoded && !r1_q.erased && (r1_q.converged || r1_forced);
  // an erased page reports no decode figures
  assign r1_stats.iterations = r1_q.erased ? '0 : r1_q.iterations;
  assign r1_stats.corrected_bits = r1_q.erased ? '0 : r1_q.corrected_bits;

  // A decode that drains is past its verdict and ignores a later abort. The stage-S decode of a
  // member drains even when it did not converge.
  always_comb begin
    r1_esc_we = 1'b0;
    r1_phase  = PH_CPL_WANT;
    r1_status = CPL_UNCORRECTABLE;
    if (r1_q.aborted) begin
      r1_status = CPL_ABORTED;
    end else if (r1_q.erased) begin
      r1_status = CPL_ERASED;
    end else if (r1_q.converged || r1_forced) begin
      r1_phase = PH_VERDICT;
    end else if (r1_abort) begin
      r1_status = CPL_ABORTED;
    end else if (r1_step.more) begin
      r1_phase  = PH_RD_WANT;
      r1_esc_we = 1'b1;
    end
  end

  // verdicts, decided by their success bit alone
  logic        v1_valid_q;
  tag_t        v1_tag_q;
  logic        v1_success_q;
  out_slot_t   v1_out_slot_q;
  tag_t        v1_tag;
  logic        v1_write;
  tag_vec_t    v1_hit;
  cpl_status_e v1_status;

  assign seq_verify_verdict_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid_q    <= 1'b0;
      v1_tag_q      <= '0;
      v1_success_q  <= 1'b0;
      v1_out_slot_q <= '0;
    end else if (v1_valid_q || verify_seq_verdict_valid) begin
      v1_valid_q    <= verify_seq_verdict_valid;
      v1_tag_q      <= verify_seq_verdict.tag;
      v1_success_q  <= verify_seq_verdict.success;
      v1_out_slot_q <= verify_seq_verdict.out_slot;
    end
  end

  assign v1_tag   = v1_tag_q;
  assign v1_hit   = tag_bit(v1_valid_q, v1_tag);
  assign v1_write = v1_success_q;

  // a miscorrection ends the job at once
  always_comb begin
    if (!v1_write) begin
      v1_status = CPL_UNCORRECTABLE;
    end else if (rebuild_q[v1_tag]) begin
      v1_status = CPL_PARITY;
    end else if (esc_q[v1_tag].stage == STAGE_S) begin
      v1_status = CPL_SOFT;
    end else if (esc_q[v1_tag].stage != STAGE_H) begin
      v1_status = CPL_RETRY;
    end else if (clean_q[v1_tag]) begin
      v1_status = CPL_CLEAN;
    end else begin
      v1_status = CPL_HARD;
    end
  end

  // completions; an aborted job waiting for its offsets completes once they have come
  tag_vec_t cpl_waiting;
  tag_vec_t cpl_grant_hit;
  tag_vec_t out_fire_hit;

  assign cpl_waiting = (in_rd_want & ~offsets_wait) | in_dec_want;

  ugr_seq_cpl u_cpl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .elders                (elders),
      .intake_abort_vec      (intake_abort_vec),
      .regs_epoch_active     (regs_epoch_active),
      .in_waiting            (cpl_waiting),
      .in_cpl_want           (in_cpl_want),
      .status_q              (status_q),
      .chan_q                (chan_q),
      .slot_q                (slot_q),
      .ptype_q               (ptype_q),
      .steps_q               (steps_q),
      .out_slot_q            (out_slot_q),
      .admitted_q            (admitted_q),
      .issued_q              (issued_q),
      .iss_bank_q            (iss_bank_q),
      .decoded_q             (decoded_q),
      .dec_bank_q            (dec_bank_q),
      .sense_error_q         (sense_error_q),
      .slot_valid_q          (slot_valid_q),
      .write_data_q          (write_data_q),
      .has_role              (has_role),
      .break_slot            (break_slot),
      .stripe_error          (stripe_error),
      .assisted_q            (assisted_q),
      .rebuild_q             (rebuild_q),
      .admit_valid           (intake_seq_admit_valid),
      .admit_real            (admit_real),
      .admit_tag             (admit_tag),
      .admit_die             (admit_job.req.die),
      .admit_block           (admit_job.req.block),
      .admit_epoch           (admit_job.epoch.number),
      .read_fire_valid       (read_fire_valid),
      .read_fire_tag         (read_fire_tag),
      .read_fire_bank        (read_fire_bank),
      .read_fire_offsets     (read_fire_offsets),
      .stats_valid           (r1_decoded),
      .stats_tag             (r1_tag),
      .stats                 (r1_stats),
      .calibrated_valid      (cal_seq_calibrated_valid),
      .calibrated_tag        (cal_seq_calibrated_tag),
      .grant_hit             (cpl_grant_hit),
      .out_fire_hit          (out_fire_hit),
      .seq_out_cmd_valid     (seq_out_cmd_valid),
      .seq_out_cmd           (seq_out_cmd),
      .out_seq_cmd_ready     (out_seq_cmd_ready),
      .seq_sbuf_release_valid(seq_sbuf_release_valid),
      .seq_sbuf_release_tag  (seq_sbuf_release_tag),
      .seq_xor_end_valid     (seq_xor_end_valid),
      .seq_xor_end           (seq_xor_end),
      .seq_regs_stripe_error (seq_regs_stripe_error),
      .seq_track_update_valid(seq_track_update_valid),
      .track_seq_update_ready(track_seq_update_ready),
      .seq_track_update      (seq_track_update),
      .seq_verify_stat_valid (seq_verify_stat_valid),
      .seq_verify_stat       (seq_verify_stat)
  );

  ugr_seq_ctx u_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .admit_valid      (intake_seq_admit_valid),
      .admit_tag        (admit_tag),
      .admit_admitted   (admit_real),
      .admit_phase      (admit_phase),
      .admit_status     (admit_status),
      .admit_chan       (admit_job.chan),
      .admit_slot       (admit_job.epoch.slot),
      .admit_ptype      (admit_job.req.ptype),
      .read_grant_hit   (read_grant_hit),
      .read_fire_hit    (read_fire_hit),
      .read_kill_hit    (read_kill_hit),
      .read_fire_gen    (read_fire_gen),
      .read_fire_steps  (read_fire_steps),
      .read_fire_bank   (read_fire_bank),
      .accept_hit       (accept_hit),
      .end_hit          (end_hit),
      .end_ok           (end_ok),
      .end_abort_hit    (end_abort_hit),
      .end_abort        (end_abort),
      .cancel_queue_hit (cancel_queue_hit),
      .cancel_sent_hit  (cancel_sent_hit),
      .restart_clear_hit(tag_bit(sweep_restart, sweep_tag)),
      .timed_out_hit    (tag_bit(fire_sense, sweep_tag)),
      .expired_hit      (tag_bit(fire_cancel, sweep_tag)),
      .e_pick_hit       (e_pick_hit),
      .e1_hit           (e1_hit),
      .e1_phase         (e1_phase),
      .e1_status        (e1_status),
      .e1_esc_we        (e1_esc_we),
      .e1_esc           (e1_step.next),
      .e1_sense_error   (e1_sense_error_q),
      .dispatch_hit     (dispatch_hit),
      .dec_fire_hit     (dec_fire_hit),
      .r1_hit           (r1_hit),
      .r1_phase         (r1_phase),
      .r1_status        (r1_status),
      .r1_esc_we        (r1_esc_we),
      .r1_esc           (r1_step.next),
      .r1_decoded       (r1_decoded),
      .r1_clean         (r1_q.clean),
      .v1_hit           (v1_hit),
      .v1_status        (v1_status),
      .v1_write         (v1_write),
      .v1_out_slot      (v1_out_slot_q),
      .cpl_grant_hit    (cpl_grant_hit),
      .out_fire_hit     (out_fire_hit),
      .in_rd_want       (in_rd_want),
      .in_rd_out        (in_rd_out),
      .in_rd_end        (in_rd_end),
      .in_dec_want      (in_dec_want),
      .in_cpl_want      (in_cpl_want),
      .on_chan          (on_chan),
      .chan_q           (chan_q),
      .slot_q           (slot_q),
      .ptype_q          (ptype_q),
      .esc_q            (esc_q),
      .gen_q            (gen_q),
      .steps_q          (steps_q),
      .status_q         (status_q),
      .out_slot_q       (out_slot_q),
      .cancel_q         (cancel_q),
      .admitted_q       (admitted_q),
      .issued_q         (issued_q),
      .iss_bank_q       (iss_bank_q),
      .decoded_q        (decoded_q),
      .dec_bank_q       (dec_bank_q),
      .clean_q          (clean_q),
      .sense_error_q    (sense_error_q),
      .slot_valid_q     (slot_valid_q),
      .write_data_q     (write_data_q),
      .end_ok_q         (end_ok_q),
      .end_abort_q      (end_abort_q),
      .timed_out_q      (timed_out_q),
      .restart_q        (restart_q),
      .expired_q        (expired_q)
  );

  // level tracking
  tag_vec_t enter_t_hit;

  assign enter_t_hit =
      (e1_esc_we && e1_step.next.stage == STAGE_T && !in_stage_t[e1_tag_q] ? e1_hit : '0) |
      (r1_esc_we && r1_step.next.stage == STAGE_T ? r1_hit : '0);

  ugr_seq_track u_track (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .admit_valid               (intake_seq_admit_valid),
      .admit_real                (admit_read),
      .admit_tag                 (admit_tag),
      .admit_die                 (admit_job.req.die),
      .admit_block               (admit_job.req.block),
      .admit_ptype               (admit_job.req.ptype),
      .slot_q                    (slot_q),
      .ptype_q                   (ptype_q),
      .enter_t_hit               (enter_t_hit),
      .read_fire_valid           (read_fire_valid),
      .read_fire_tag             (read_fire_tag),
      .read_fire_offsets         (read_fire_offsets),
      .result_valid              (r1_observe),
      .result_tag                (r1_tag),
      .result_ones               (r1_q.ones),
      .result_syndrome_weight    (r1_q.syndrome_weight),
      .hist_wr_valid             (hist_wr_valid),
      .hist_wr_tag               (hist_wr_tag),
      .hist_wr_offsets           (hist_wr_offsets),
      .est_wr_valid              (est_wr_valid),
      .est_wr_tag                (est_wr_tag),
      .est_wr_offsets            (est_wr_offsets),
      .offsets_wait              (offsets_wait),
      .observed_q                (observed_q),
      .seq_track_lookup_valid    (seq_track_lookup_valid),
      .track_seq_lookup_ready    (track_seq_lookup_ready),
      .seq_track_lookup          (seq_track_lookup),
      .track_seq_lookup_rsp_valid(track_seq_lookup_rsp_valid),
      .track_seq_lookup_rsp      (track_seq_lookup_rsp),
      .seq_track_observe_valid   (seq_track_observe_valid),
      .seq_track_observe         (seq_track_observe),
      .seq_track_est_valid       (seq_track_est_valid),
      .track_seq_est_ready       (track_seq_est_ready),
      .seq_track_est             (seq_track_est),
      .track_seq_est_rsp_valid   (track_seq_est_rsp_valid),
      .track_seq_est_rsp         (track_seq_est_rsp)
  );

  // soft slots, oldest waiting job first
  ugr_seq_slot u_slot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .elders                   (elders),
      .intake_abort_vec         (intake_abort_vec),
      .admit_valid              (intake_seq_admit_valid),
      .admit_tag                (admit_tag),
      .slot_want                (in_rd_want & in_stage_s),
      .sbuf_seq_slot_free       (sbuf_seq_slot_free),
      .seq_sbuf_slot_claim_valid(seq_sbuf_slot_claim_valid),
      .seq_sbuf_slot_claim      (seq_sbuf_slot_claim),
      .slot_held_q              (slot_held_q),
      .soft_slot_q              (soft_slot_q)
  );

  ugr_seq_stripe u_stripe (
      .clk                (clk),
      .rst_n              (rst_n),
      .admit_valid        (intake_seq_admit_valid),
      .admit_tag          (admit_tag),
      .admit_role         (admit_job.req.stripe.role),
      .admit_stripe       (admit_job.req.stripe.slot),
      .admit_slot         (admit_job.epoch.slot),
      .admit_aborted      (admit_job.aborted),
      .admit_refused      (admit_job.stripe_refused),
      .admit_rebuild_req  (admit_job.rebuild),
      .code_slot_cfg      (code_slot_cfg),
      .admit_refuse       (admit_refuse),
      .admit_rebuild      (admit_rebuild),
      .xor_slot_status    (xor_slot_status),
      .xor_seq_bound      (xor_seq_bound),
      .xor_seq_check_valid(xor_seq_check_valid),
      .xor_seq_check      (xor_seq_check),
      .drain_valid        (drain_valid),
      .drain_tag          (r1_tag),
      .assist_valid       (assist_fire),
      .assist_tag         (assist_fire_tag),
      .member             (member),
      .has_role           (has_role),
      .assist_want        (assist_want),
      .crc_zero_page      (crc_zero_page),
      .stripe_slot_q      (stripe_slot_q),
      .rebuild_q          (rebuild_q),
      .assisted_q         (assisted_q),
      .break_slot         (break_slot),
      .stripe_error       (stripe_error)
  );

endmodule
