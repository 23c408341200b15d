module ugr_top_cover_chk
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    input logic [NUM_CHANS-1:0] cpl_valid,
    input logic [NUM_CHANS-1:0] cpl_ready,
    input cpl_t [NUM_CHANS-1:0] cpl_data,

    input logic    [NUM_CHANS-1:0] rd_valid,
    input logic    [NUM_CHANS-1:0] rd_ready,
    input rd_req_t [NUM_CHANS-1:0] rd_data,
    input seq_esc_t [NUM_TAGS-1:0] seq_esc,

    input logic        [NUM_CHANS-1:0] sense_tvalid,
    input logic        [NUM_CHANS-1:0] sense_tready,
    input sense_user_t [NUM_CHANS-1:0] sense_tuser,

    input logic track_seq_lookup_rsp_valid,
    input logic track_seq_lookup_hit,
    input logic hist_valid_s3,
    input logic hist_update_s3,
    input logic hist_during_clear_s3,
    input logic hist_hit_s3,
    input logic hist_any_invalid_s3,

    input logic       [NUM_CHANS-1:0] chan_abort,
    input set_state_e [  MS_SETS-1:0] ms_set_state,
    input ms_req_t    [  MS_SETS-1:0] ms_set_job,
    input logic                       ms_issue_running,
    input logic       [   WINDOW-1:0] ms_issue_front,
    input logic                       ms_issue_pick_found,
    input logic                       ms_issue_halt_now,

    input slot_t                             regs_epoch_slot,
    input logic                              regs_epoch_valid,
    input logic                              epoch_swap,
    input logic  [NUM_SLOTS-1:0][LIVE_W-1:0] epoch_live,

    input logic [SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    input logic                  intake_room,

    input logic verify_seq_verdict_valid,
    input logic seq_verify_verdict_ready,
    input logic verdict_syndrome_ok,
    input logic verdict_crc_ok,

    input logic regs_verify_stat_valid,
    input logic regs_verify_stat_clear,

    input stripe_status_vec_t                  xor_slot_status,
    input logic                                xor_verify_dec_valid,
    input logic                                verify_xor_dec_ready,
    input logic               [BF_ENGINES-1:0] bf_verify_dec_valid,
    input logic                                ms_verify_dec_valid,
    input logic                                verify_rebuild_hold,
    input logic               [   STRIPES-1:0] intake_regs_stripe_held,

    input logic cal_seq_calibrated_valid,
    input logic cal_halve_write,
    input logic cal_row_skipped,

    input logic [$clog2(STRIPES + 1)-1:0] rebuild_queue_count,
    input logic                           rebuild_busy,

    input logic                              apb_pslverr,
    input logic                              apb_pwrite,
    input logic         [STRIPE_COUNT_W-1:0] apb_open_count,
    input logic                              apb_stripe_open,
    input stripe_slot_t                      apb_stripe_slot
);

  function automatic logic [NUM_CHANS-1:0] status_match(input cpl_t [NUM_CHANS-1:0] data,
                                                        input cpl_status_e status);
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      status_match[chan] = data[chan].status == status;
    end
  endfunction

  function automatic logic [NUM_CHANS-1:0] strobes_match(input rd_req_t [NUM_CHANS-1:0] data,
                                                         input logic [STROBE_W-1:0] strobes);
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      strobes_match[chan] = data[chan].cmd == RD_READ && data[chan].strobes == strobes;
    end
  endfunction

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // completions by status
  logic [NUM_CHANS-1:0] cpl_fire;

  assign cpl_fire = cpl_valid & cpl_ready;

  cov_cpl_clean :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_CLEAN)));
  cov_cpl_hard :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_HARD)));
  cov_cpl_retry :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_RETRY)));
  cov_cpl_soft :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_SOFT)));
  cov_cpl_uncorrectable :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_UNCORRECTABLE)));
  cov_cpl_erased :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_ERASED)));
  cov_cpl_aborted :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_ABORTED)));
  cov_cpl_parity :
  cover property (|(cpl_fire & status_match(cpl_data, CPL_PARITY)));

  // reads by strobe count, and stage-T reads after a failed one
  logic [NUM_CHANS-1:0] rd_fire;
  logic                 stage_t_repeat;

  assign rd_fire = rd_valid & rd_ready;

  always_comb begin
    stage_t_repeat = 1'b0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      if (rd_fire[chan] && rd_data[chan].cmd == RD_READ &&
          seq_esc[rd_data[chan].id.tag].stage == STAGE_T &&
          seq_esc[rd_data[chan].id.tag].row != '0) begin
        stage_t_repeat = 1'b1;
      end
    end
  end

  cov_read_strobes_2 :
  cover property (|(rd_fire & strobes_match(rd_data, STROBE_W'(2))));
  cov_read_strobes_4 :
  cover property (|(rd_fire & strobes_match(rd_data, STROBE_W'(4))));
  cov_read_strobes_6 :
  cover property (|(rd_fire & strobes_match(rd_data, STROBE_W'(6))));
  cov_stage_t_repeat :
  cover property (stage_t_repeat);

  // strobe beats after the first land on every port in one cycle
  logic [NUM_CHANS-1:0] strobe_beat;

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_strobe_beat
    assign strobe_beat[chan] = sense_tvalid[chan] && sense_tready[chan] &&
        sense_tuser[chan].kind == SENSE_PAGE && sense_tuser[chan].strobe != '0;
  end

  cov_sense_merge_four :
  cover property (&strobe_beat);

  // read-level history
  cov_history_hit :
  cover property (track_seq_lookup_rsp_valid && track_seq_lookup_hit);
  cov_history_evict :
  cover property (
      hist_valid_s3 && hist_update_s3 && !hist_during_clear_s3 && !hist_hit_s3 &&
      !hist_any_invalid_s3);

  // min-sum decoder
  logic ms_abort_held;

  always_comb begin
    ms_abort_held = 1'b0;
    for (int index = 0; index < MS_SETS; index++) begin
      if (ms_set_state[index] != SET_FREE && chan_abort[ms_set_job[index].chan]) begin
        ms_abort_held = 1'b1;
      end
    end
  end

  cov_ms_scoreboard_stall :
  cover property (ms_issue_running && ms_issue_front != '0 && !ms_issue_pick_found);
  cov_ms_abort_layer :
  cover property (ms_issue_halt_now);
  cov_chan_abort_in_ms :
  cover property (ms_abort_held);

  // epochs, buffer and soft slots
  cov_commit_swap_live :
  cover property (epoch_swap && epoch_live[regs_epoch_slot] != '0);
  cov_soft_slots_held :
  cover property (top_init_done && sbuf_seq_slot_free == '0);
  cov_sbuf_full :
  cover property (regs_epoch_valid && !intake_room);

  // verify and statistics
  cov_verify_miscorrection :
  cover property (
      verify_seq_verdict_valid && seq_verify_verdict_ready &&
      !(verdict_syndrome_ok && verdict_crc_ok));
  cov_stats_read :
  cover property (regs_verify_stat_valid && !regs_verify_stat_clear);

  // stripes
  logic [NUM_CHANS-1:0] cpl_assist;
  logic [NUM_CHANS-1:0] cpl_stripe_error;
  logic [  STRIPES-1:0] stripe_broken;

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_cpl_flags
    assign cpl_assist[chan] = cpl_fire[chan] && cpl_data[chan].flags.parity_assist;
    assign cpl_stripe_error[chan] = cpl_fire[chan] && cpl_data[chan].flags.stripe_error;
  end

  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_stripe_state
    assign stripe_broken[slot] = xor_slot_status[slot].state == STRIPE_BROKEN;
  end

  cov_cpl_parity_assist :
  cover property (|cpl_assist);
  cov_cpl_stripe_error :
  cover property (|cpl_stripe_error);
  cov_stripe_broken :
  cover property (|stripe_broken);
  cov_rebuild_slot_held :
  cover property (xor_verify_dec_valid && !verify_xor_dec_ready && verify_rebuild_hold);
  cov_rebuild_behind_decode :
  cover property (
      xor_verify_dec_valid && !verify_xor_dec_ready && (|bf_verify_dec_valid || ms_verify_dec_valid));

  // four rebuilds held, one streaming
  cov_rebuild_four_ready :
  cover property (rebuild_busy && 32'(rebuild_queue_count) == STRIPES - 1);

  // open refused by a bind alone
  logic open_refused;

  assign open_refused = apb_pslverr && apb_pwrite && apb_stripe_open;

  cov_open_refused_bind :
  cover property (
      open_refused && xor_slot_status[apb_stripe_slot].state == STRIPE_FREE &&
      xor_slot_status[apb_stripe_slot].live == '0 && xor_slot_status[apb_stripe_slot].binding &&
      apb_open_count != '0);

  // open refused by a held request of its next generation alone
  cov_open_refused_held :
  cover property (
      open_refused && xor_slot_status[apb_stripe_slot].state == STRIPE_FREE &&
      xor_slot_status[apb_stripe_slot].live == '0 && !xor_slot_status[apb_stripe_slot].binding &&
      intake_regs_stripe_held[apb_stripe_slot] && apb_open_count != '0);

  // calibration
  cov_cal_added :
  cover property (cal_seq_calibrated_valid);

  cov_cal_row_halved :
  cover property (cal_halve_write);

  cov_cal_row_skipped :
  cover property (cal_row_skipped);

endmodule

bind ugr_top ugr_top_cover_chk u_ugr_top_cover_chk (
    .clk(clk),
    .rst_n(sync_rst_n),
    .top_init_done(top_init_done),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl_data(cpl_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data(rd_data),
    .seq_esc(u_seq.esc_q),
    .sense_tvalid(sense_tvalid),
    .sense_tready(sense_tready),
    .sense_tuser(sense_tuser),
    .track_seq_lookup_rsp_valid(track_seq_lookup_rsp_valid),
    .track_seq_lookup_hit(track_seq_lookup_rsp.hit),
    .hist_valid_s3(u_track.u_hist.valid_s3),
    .hist_update_s3(u_track.u_hist.op_s3.kind),
    .hist_during_clear_s3(u_track.u_hist.op_s3.during_clear),
    .hist_hit_s3(u_track.u_hist.hit),
    .hist_any_invalid_s3(u_track.u_hist.any_invalid),
    .chan_abort(regs_intake_chan_cmd.abort_jobs),
    .ms_set_state(u_ms.set_state_q),
    .ms_set_job(u_ms.set_job_q),
    .ms_issue_running(u_ms.u_dec.u_issue.running),
    .ms_issue_front(u_ms.u_dec.u_issue.front),
    .ms_issue_pick_found(u_ms.u_dec.u_issue.pick_found),
    .ms_issue_halt_now(u_ms.u_dec.u_issue.halt_now),
    .regs_epoch_slot(regs_epoch_active.slot),
    .regs_epoch_valid(regs_epoch_valid),
    .epoch_swap(u_regs.epoch_swap),
    .epoch_live(u_regs.epoch_live),
    .sbuf_seq_slot_free(sbuf_seq_slot_free),
    .intake_room(u_intake.room_active),
    .verify_seq_verdict_valid(verify_seq_verdict_valid),
    .seq_verify_verdict_ready(seq_verify_verdict_ready),
    .verdict_syndrome_ok(verify_seq_verdict.syndrome_ok),
    .verdict_crc_ok(verify_seq_verdict.crc_ok),
    .regs_verify_stat_valid(regs_verify_stat_valid),
    .regs_verify_stat_clear(regs_verify_stat_req.clear),
    .xor_slot_status(xor_slot_status),
    .xor_verify_dec_valid(xor_verify_dec_valid),
    .verify_xor_dec_ready(verify_xor_dec_ready),
    .bf_verify_dec_valid(bf_verify_dec_valid),
    .ms_verify_dec_valid(ms_verify_dec_valid),
    .verify_rebuild_hold(u_verify.rebuild_hold_q),
    .rebuild_queue_count(u_xor.u_rebuild.queue_count),
    .rebuild_busy(u_xor.u_rebuild.busy_q),
    .apb_pslverr(apb_pslverr),
    .apb_pwrite(apb_pwrite),
    .apb_open_count(u_regs.u_stripe.open_count),
    .apb_stripe_open(u_regs.u_apb.decode_q.stripe_open),
    .apb_stripe_slot(u_regs.u_apb.apb_stripe_slot),
    .intake_regs_stripe_held(intake_regs_stripe_held),
    .cal_seq_calibrated_valid(cal_seq_calibrated_valid),
    .cal_halve_write(u_cal.u_hist.write_valid_s4 && u_cal.u_hist.halve_s4),
    .cal_row_skipped(u_cal.u_fit.valid_r5 && u_cal.u_fit.tag_r5.last && u_cal.u_fit.row_low)
);
