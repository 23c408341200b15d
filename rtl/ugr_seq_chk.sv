module ugr_seq_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    input logic                     intake_seq_admit_valid,
    input job_t                     intake_seq_admit_job,
    input logic     [NUM_CHANS-1:0] flush_now,
    input tag_vec_t                 intake_abort_vec,

    input logic     [NUM_CHANS-1:0] rd_valid,
    input logic     [NUM_CHANS-1:0] rd_ready,
    input rd_req_t  [NUM_CHANS-1:0] rd_data,
    input logic     [NUM_CHANS-1:0] rd_cancel_valid,
    input logic     [NUM_CHANS-1:0] rd_cancel_ready,
    input read_id_t [NUM_CHANS-1:0] rd_cancel_id,

    input logic                         seq_sbuf_read_valid,
    input sbuf_read_t                   seq_sbuf_read,
    input logic        [ NUM_CHANS-1:0] sbuf_seq_read_end_valid,
    input read_end_t   [ NUM_CHANS-1:0] sbuf_seq_read_end,
    input logic        [ NUM_CHANS-1:0] sbuf_seq_flush_done,
    input logic                         seq_sbuf_release_valid,
    input tag_t                         seq_sbuf_release_tag,
    input logic        [SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    input logic                         seq_sbuf_slot_claim_valid,
    input soft_claim_t                  seq_sbuf_slot_claim,

    input logic        seq_bf_req_valid,
    input bf_req_t     seq_bf_req,
    input logic        bf_seq_req_ready,
    input logic        bf_seq_result_valid,
    input dec_result_t bf_seq_result,
    input logic        seq_bf_result_ready,

    input logic        seq_ms_req_valid,
    input ms_req_t     seq_ms_req,
    input logic        ms_seq_req_ready,
    input logic        ms_seq_result_valid,
    input dec_result_t ms_seq_result,
    input logic        seq_ms_result_ready,

    input logic         seq_track_lookup_valid,
    input logic         track_seq_lookup_ready,
    input hist_lookup_t seq_track_lookup,
    input logic         seq_track_update_valid,
    input logic         track_seq_update_ready,
    input hist_update_t seq_track_update,
    input logic         seq_track_observe_valid,
    input est_observe_t seq_track_observe,
    input logic         seq_track_est_valid,
    input logic         track_seq_est_ready,
    input est_req_t     seq_track_est,

    input logic     verify_seq_verdict_valid,
    input verdict_t verify_seq_verdict,
    input logic     seq_verify_verdict_ready,

    input logic cal_seq_calibrated_valid,
    input tag_t cal_seq_calibrated_tag,

    input logic        seq_verify_stat_valid,
    input stat_event_t seq_verify_stat,

    input logic     seq_out_cmd_valid,
    input out_cmd_t seq_out_cmd,
    input logic     out_seq_cmd_ready,

    input code_cfg_vec_t      code_slot_cfg,
    input stripe_status_vec_t xor_slot_status,
    input tag_vec_t           xor_seq_bound,
    input logic               xor_seq_check_valid,
    input stripe_check_t      xor_seq_check,
    input logic               seq_xor_end_valid,
    input stripe_end_t        seq_xor_end,
    input logic               seq_xor_rebuild_valid,
    input rebuild_req_t       seq_xor_rebuild,
    input logic               xor_seq_rebuild_ready,
    input logic               seq_regs_stripe_error
);

  // reference state of every tag, kept from the ports alone
  tag_vec_t                                live_q;
  tag_vec_t                                real_q;
  logic         [ NUM_TAGS-1:0][DIE_W-1:0] die_q;
  slot_t        [ NUM_TAGS-1:0]            slot_q;
  tag_vec_t                                reading_q;
  chan_t        [ NUM_TAGS-1:0]            read_chan_q;
  tag_vec_t                                gen_seen_q;
  logic         [ NUM_TAGS-1:0][GEN_W-1:0] gen_q;
  tag_vec_t                                decoding_q;
  tag_vec_t                                verdict_due_q;
  logic         [NUM_CHANS-1:0]            port_flushed_q;
  tag_vec_t                                noticed_q;
  logic                                    release_due_q;
  tag_t                                    release_tag_q;
  logic                                    stat_due_q;
  stat_event_t                             stat_q;

  logic         [NUM_CHANS-1:0]            read_fire;
  logic         [NUM_CHANS-1:0]            cancel_fire;
  logic                                    bf_fire;
  logic                                    ms_fire;
  logic                                    result_fire;
  logic                                    ms_result_fire;
  logic                                    verdict_fire;
  logic                                    out_fire;
  tag_t                                    admit_tag;
  tag_t                                    out_tag;
  logic                                    result_converged;
  logic                                    rebuild_fire;
  logic                                    ms_drain;
  tag_vec_t                                rebuild_job_q;

  // stripe jobs as the ports show them
  stripe_role_e [ NUM_TAGS-1:0]            role_q;
  stripe_slot_t [ NUM_TAGS-1:0]            stripe_slot_q;
  tag_vec_t                                aborted_q;
  tag_vec_t                                refused_q;
  tag_vec_t                                mismatch_q;
  tag_vec_t                                no_read_q;
  tag_vec_t                                ms_drain_always_q;
  tag_vec_t                                past_return_q;
  tag_vec_t                                unconverged_q;
  tag_vec_t                                rebuild_sent_q;
  tag_vec_t                                check_error_q;
  tag_vec_t                                assisted_q;
  tag_vec_t                                verdict_seen_q;
  tag_vec_t                                verdict_success_q;
  tag_vec_t                                calibrated_q;
  tag_vec_t                                is_member;
  tag_vec_t                                is_target;
  stripe_role_e                            admit_role;
  stripe_slot_t                            admit_stripe_slot;
  logic                                    admit_admitted;
  logic                                    admit_mismatch;

  assign admit_tag = intake_seq_admit_job.req.tag;
  assign out_tag = seq_out_cmd.cpl.tag;
  assign bf_fire = seq_bf_req_valid && bf_seq_req_ready;
  assign result_fire = bf_seq_result_valid && seq_bf_result_ready;
  assign ms_fire = seq_ms_req_valid && ms_seq_req_ready;
  assign ms_result_fire = ms_seq_result_valid && seq_ms_result_ready;
  assign verdict_fire = verify_seq_verdict_valid && seq_verify_verdict_ready;
  assign out_fire = seq_out_cmd_valid && out_seq_cmd_ready;
  assign result_converged = bf_seq_result.converged && !bf_seq_result.erased &&
      !bf_seq_result.aborted;
  assign rebuild_fire = seq_xor_rebuild_valid && xor_seq_rebuild_ready;
  assign ms_drain = !ms_seq_result.aborted &&
      (ms_seq_result.converged || ms_drain_always_q[ms_seq_result.tag]);

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_fire
    assign read_fire[c]   = rd_valid[c] && rd_ready[c] && rd_data[c].cmd == RD_READ;
    assign cancel_fire[c] = rd_cancel_valid[c] && rd_cancel_ready[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      real_q        <= '0;
      die_q         <= '0;
      slot_q        <= '0;
      decoding_q    <= '0;
      verdict_due_q <= '0;
      release_due_q <= 1'b0;
      release_tag_q <= '0;
      stat_due_q    <= 1'b0;
      stat_q        <= '0;
    end else begin
      if (intake_seq_admit_valid) begin
        live_q[admit_tag] <= 1'b1;
        real_q[admit_tag] <= !intake_seq_admit_job.aborted && !intake_seq_admit_job.stripe_refused;
        die_q[admit_tag]  <= intake_seq_admit_job.req.die;
        slot_q[admit_tag] <= intake_seq_admit_job.epoch.slot;
      end
      if (bf_fire) begin
        decoding_q[seq_bf_req.tag] <= 1'b1;
      end
      if (ms_fire) begin
        decoding_q[seq_ms_req.tag] <= 1'b1;
      end
      if (result_fire) begin
        decoding_q[bf_seq_result.tag]    <= 1'b0;
        verdict_due_q[bf_seq_result.tag] <= result_converged;
      end
      if (ms_result_fire) begin
        decoding_q[ms_seq_result.tag]    <= 1'b0;
        verdict_due_q[ms_seq_result.tag] <= ms_drain;
      end
      if (rebuild_fire) begin
        verdict_due_q[seq_xor_rebuild.tag] <= 1'b1;
      end
      if (verdict_fire) begin
        verdict_due_q[verify_seq_verdict.tag] <= 1'b0;
      end
      if (out_fire) begin
        live_q[out_tag] <= 1'b0;
      end
      release_due_q <= out_fire && seq_out_cmd.admitted && !rebuild_job_q[out_tag];
      release_tag_q <= out_tag;
      stat_due_q <= out_fire;
      stat_q <= '{
          die: die_q[out_tag],
          status: seq_out_cmd.cpl.status,
          corrected_bits: seq_out_cmd.cpl.corrected_bits,
          iterations: seq_out_cmd.cpl.iterations
      };
    end
  end

  // reads outstanding as the sequencer sees them
  tag_vec_t read_set;
  tag_vec_t read_clear;

  always_comb begin
    read_set   = '0;
    read_clear = '0;
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      if (read_fire[c] && !port_flushed_q[c]) begin
        read_set[rd_data[c].id.tag] = 1'b1;
      end
      if (sbuf_seq_read_end_valid[c]) begin
        read_clear[sbuf_seq_read_end[c].tag] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (flush_now[read_chan_q[t]] && reading_q[t]) begin
        read_clear[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q      <= '0;
      read_chan_q    <= '0;
      gen_seen_q     <= '0;
      gen_q          <= '0;
      port_flushed_q <= '0;
      noticed_q      <= '0;
    end else begin
      if (seq_sbuf_read_valid) begin
        noticed_q[seq_sbuf_read.id.tag] <= 1'b1;
      end
      for (int unsigned c = 0; c < NUM_CHANS; c++) begin
        if (read_fire[c]) begin
          read_chan_q[rd_data[c].id.tag] <= CHAN_W'(c);
          gen_seen_q[rd_data[c].id.tag]  <= 1'b1;
          gen_q[rd_data[c].id.tag]       <= rd_data[c].id.gen;
          port_flushed_q[c]              <= 1'b0;
          noticed_q[rd_data[c].id.tag]   <= 1'b0;
        end else if (flush_now[c] && rd_valid[c] && rd_data[c].cmd == RD_READ) begin
          port_flushed_q[c] <= 1'b1;
        end
      end
      // a read taken in the cycle of a flush of its channel is ended by that flush
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (read_set[t] && !flush_now[read_chan_of(t)]) begin
          reading_q[t] <= 1'b1;
        end else if (read_clear[t]) begin
          reading_q[t] <= 1'b0;
        end
      end
    end
  end

  function automatic chan_t read_chan_of(input int unsigned tag);
    chan_t chan;
    chan = read_chan_q[tag];
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      if (read_fire[c] && rd_data[c].id.tag == TAG_W'(tag)) begin
        chan = CHAN_W'(c);
      end
    end
    return chan;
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

  // ports stay closed until initialization ends
  ugr_seq_chk_closed_before_init :
  assert property (!top_init_done |-> rd_valid == '0 && rd_cancel_valid == '0);

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_port
    ugr_seq_chk_rd_stable :
    assert property (rd_valid[c] && !rd_ready[c] |=> rd_valid[c] && $stable(rd_data[c]));

    ugr_seq_chk_cancel_stable :
    assert property (rd_cancel_valid[c] && !rd_cancel_ready[c] |=> rd_cancel_valid[c] && $stable(
        rd_cancel_id[c]
    ));

    // one read outstanding per tag, and only for a live admitted job
    ugr_seq_chk_one_read :
    assert property (        read_fire[c] |-> !reading_q[rd_data[c].id.tag] && live_q[rd_data[c].id.tag] &&
        real_q[rd_data[c].id.tag]);

    // ugr_sbuf has heard of every read before the sequencer takes it
    ugr_seq_chk_read_noticed :
    assert property (read_fire[c] |-> noticed_q[rd_data[c].id.tag]);

    ugr_seq_chk_gen_advances :
    assert property (        read_fire[c] && gen_seen_q[rd_data[c].id.tag] |->
        rd_data[c].id.gen == gen_q[rd_data[c].id.tag] + GEN_W'(1));

    ugr_seq_chk_flush_fields :
    assert property (rd_valid[c] && rd_data[c].cmd == RD_FLUSH |-> rd_data[c][$bits(
        rd_req_t
    )-2:0] == '0);
  end

  // the sense buffer hears of a read as it is placed at its port
  ugr_seq_chk_read_notice :
  assert property (seq_sbuf_read_valid |=> rd_valid[$past(
      seq_sbuf_read.chan
  )] && rd_data[$past(
      seq_sbuf_read.chan
  )].cmd == RD_READ && rd_data[$past(
      seq_sbuf_read.chan
  )].id == $past(
      seq_sbuf_read.id
  ));

  ugr_seq_chk_read_notice_live :
  assert property (      seq_sbuf_read_valid |-> live_q[seq_sbuf_read.id.tag] && real_q[seq_sbuf_read.id.tag] &&
      !reading_q[seq_sbuf_read.id.tag] && !noticed_q[seq_sbuf_read.id.tag]);

  // every admitted job completes exactly once
  ugr_seq_chk_admit_free :
  assert property (intake_seq_admit_valid |-> !live_q[admit_tag]);

  ugr_seq_chk_cmd_live :
  assert property (out_fire |-> live_q[out_tag] && seq_out_cmd.admitted == real_q[out_tag]);

  ugr_seq_chk_cmd_quiet :
  assert property (      out_fire |-> !reading_q[out_tag] && !decoding_q[out_tag] && !verdict_due_q[out_tag]);

  ugr_seq_chk_cmd_stable :
  assert property (seq_out_cmd_valid && !out_seq_cmd_ready |=> seq_out_cmd_valid && $stable(
      seq_out_cmd
  ));

  ugr_seq_chk_cmd_data :
  assert property (      seq_out_cmd_valid && seq_out_cmd.write_data |-> seq_out_cmd.slot_valid &&
      seq_out_cmd.cpl.status inside {CPL_CLEAN, CPL_HARD, CPL_RETRY, CPL_SOFT, CPL_PARITY});

  ugr_seq_chk_release :
  assert property (      seq_sbuf_release_valid |-> release_due_q && seq_sbuf_release_tag == release_tag_q);

  ugr_seq_chk_release_due :
  assert property (release_due_q |-> seq_sbuf_release_valid);

  // a job keeps the slot it captured
  ugr_seq_chk_cmd_slot :
  assert property (out_fire && seq_out_cmd.admitted |-> seq_out_cmd.epoch_slot == slot_q[out_tag]);

  ugr_seq_chk_dec_slot :
  assert property (      bf_fire |-> seq_bf_req.slot == slot_q[seq_bf_req.tag] && live_q[seq_bf_req.tag] &&
      real_q[seq_bf_req.tag] && !decoding_q[seq_bf_req.tag] && !reading_q[seq_bf_req.tag]);

  ugr_seq_chk_dec_stable :
  assert property (seq_bf_req_valid && !bf_seq_req_ready |=> seq_bf_req_valid && $stable(
      seq_bf_req
  ));

  ugr_seq_chk_result_expected :
  assert property (result_fire |-> decoding_q[bf_seq_result.tag]);

  ugr_seq_chk_verdict_expected :
  assert property (verdict_fire |-> verdict_due_q[verify_seq_verdict.tag]);

  // flushes waiting for their markers, within the three-bit counters of ugr_seq_port
  localparam int unsigned FLUSH_COUNT_W = 4;
  localparam int unsigned FLUSH_OWED_MAX = 7;

  logic [NUM_CHANS-1:0][FLUSH_COUNT_W-1:0] flushes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushes_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANS; c++) begin
        flushes_q[c] <= flushes_q[c] + FLUSH_COUNT_W'(flush_now[c]) -
            FLUSH_COUNT_W'(sbuf_seq_flush_done[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_flush
    ugr_seq_chk_flush_depth :
    assert property (flushes_q[c] + FLUSH_COUNT_W'(flush_now[c]) -
        FLUSH_COUNT_W'(sbuf_seq_flush_done[c]) <= FLUSH_COUNT_W'(FLUSH_OWED_MAX));

    ugr_seq_chk_flush_marker :
    assert property (sbuf_seq_flush_done[c] |-> flushes_q[c] != '0);

    // one marker owed at most
    ugr_seq_chk_flush_single :
    assert property (flush_now[c] |-> flushes_q[c] == '0);
  end

  // statistics follow every completion command by one cycle
  ugr_seq_chk_stat :
  assert property (seq_verify_stat_valid |-> stat_due_q && seq_verify_stat == stat_q);

  ugr_seq_chk_stat_due :
  assert property (stat_due_q |-> seq_verify_stat_valid);

  // soft decodes
  ugr_seq_chk_ms_stable :
  assert property (seq_ms_req_valid && !ms_seq_req_ready |=> seq_ms_req_valid && $stable(
      seq_ms_req
  ));

  ugr_seq_chk_ms_slot :
  assert property (      ms_fire |-> seq_ms_req.slot == slot_q[seq_ms_req.tag] && live_q[seq_ms_req.tag] &&
      real_q[seq_ms_req.tag] && !decoding_q[seq_ms_req.tag] && !reading_q[seq_ms_req.tag]);

  ugr_seq_chk_ms_result_expected :
  assert property (ms_result_fire |-> decoding_q[ms_seq_result.tag]);

  ugr_seq_chk_claim :
  assert property (      seq_sbuf_slot_claim_valid |-> sbuf_seq_slot_free[seq_sbuf_slot_claim.soft_slot] &&
      live_q[seq_sbuf_slot_claim.tag] && real_q[seq_sbuf_slot_claim.tag]);

  ugr_seq_chk_claim_gap :
  assert property (seq_sbuf_slot_claim_valid |=> !seq_sbuf_slot_claim_valid);

  // level tracking
  ugr_seq_chk_lookup_stable :
  assert property (seq_track_lookup_valid && !track_seq_lookup_ready |=> seq_track_lookup_valid &&
      $stable(
      seq_track_lookup
  ));

  ugr_seq_chk_lookup_live :
  assert property (      seq_track_lookup_valid |-> live_q[seq_track_lookup.tag] && real_q[seq_track_lookup.tag]);

  ugr_seq_chk_update_stable :
  assert property (seq_track_update_valid && !track_seq_update_ready |=> seq_track_update_valid &&
      $stable(
      seq_track_update
  ));

  ugr_seq_chk_est_stable :
  assert property (seq_track_est_valid && !track_seq_est_ready |=> seq_track_est_valid && $stable(
      seq_track_est
  ));

  ugr_seq_chk_est_slot :
  assert property (      seq_track_est_valid |-> live_q[seq_track_est.tag] &&
      seq_track_est.slot == slot_q[seq_track_est.tag]);

  // ugr_track folds an observation into its record over the following cycle
  ugr_seq_chk_est_after_observe :
  assert property (      seq_track_est_valid |-> !(seq_track_observe_valid &&
      seq_track_observe.tag == seq_track_est.tag) && !($past(
      seq_track_observe_valid
  ) && $past(
      seq_track_observe.tag
  ) == seq_track_est.tag));

  // reads and cancels of aborted jobs
  logic     [NUM_CHANS-1:0] rd_held_q;
  logic     [NUM_CHANS-1:0] cancel_held_q;
  logic     [NUM_CHANS-1:0] read_first;
  logic     [NUM_CHANS-1:0] cancel_first;
  tag_vec_t                 abort_seen_q;
  tag_vec_t                 taken_q;
  tag_vec_t                 taken_last_q;
  tag_vec_t                 cancelled_q;
  tag_vec_t                 abort_before_read_q;
  tag_vec_t                 read_taken;
  tag_vec_t                 cancel_taken;

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_first
    assign read_first[c]   = rd_valid[c] && rd_data[c].cmd == RD_READ && !rd_held_q[c];
    assign cancel_first[c] = rd_cancel_valid[c] && !cancel_held_q[c];
  end

  always_comb begin
    read_taken   = '0;
    cancel_taken = '0;
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      if (read_fire[c]) begin
        read_taken[rd_data[c].id.tag] = 1'b1;
      end
      if (cancel_first[c]) begin
        cancel_taken[rd_cancel_id[c].tag] = 1'b1;
      end
    end
  end

  // A job that had no read taken when its abort became visible must complete ABORTED, because
  // the abort precedes every read it could still have.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q           <= '0;
      cancel_held_q       <= '0;
      abort_seen_q        <= '0;
      taken_q             <= '0;
      taken_last_q        <= '0;
      cancelled_q         <= '0;
      abort_before_read_q <= '0;
    end else begin
      rd_held_q     <= rd_valid & ~rd_ready;
      cancel_held_q <= rd_cancel_valid & ~rd_cancel_ready;
      abort_seen_q  <= intake_abort_vec;
      taken_last_q  <= read_taken;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (intake_seq_admit_valid && admit_tag == TAG_W'(t)) begin
          taken_q[t]             <= 1'b0;
          abort_before_read_q[t] <= 1'b0;
        end else begin
          if (read_taken[t]) begin
            taken_q[t] <= 1'b1;
          end
          if (live_q[t] && intake_abort_vec[t] && !taken_q[t]) begin
            abort_before_read_q[t] <= 1'b1;
          end
        end
        if (read_taken[t]) begin
          cancelled_q[t] <= 1'b0;
        end else if (cancel_taken[t]) begin
          cancelled_q[t] <= 1'b1;
        end
      end
    end
  end

  // A cancel can outlive its read and its job, so it is checked against the reads that its
  // channel takes while it is presented.
  logic [NUM_CHANS-1:0] cancel_reuse;
  logic [NUM_CHANS-1:0] cancel_reused_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      cancel_reuse[c] = rd_cancel_valid[c] && read_fire[c] && rd_data[c].id == rd_cancel_id[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_reused_q <= '0;
    end else begin
      cancel_reused_q <= rd_cancel_valid & ~cancel_fire & (cancel_reused_q | cancel_reuse);
    end
  end

  // no read is placed at a port once its tag shows the abort
  ugr_seq_chk_abort_no_load :
  assert property (seq_sbuf_read_valid |-> !intake_abort_vec[seq_sbuf_read.id.tag]);

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_abort
    // a read first presented two or more cycles after its abort write
    ugr_seq_chk_abort_read_window :
    assert property (read_first[c] |-> !abort_seen_q[rd_data[c].id.tag]);

    // one cancel per taken read, from the second cycle after the handshake
    ugr_seq_chk_cancel_of_taken :
    assert property (cancel_first[c] |-> gen_seen_q[rd_cancel_id[c].tag] &&
        rd_cancel_id[c].gen == gen_q[rd_cancel_id[c].tag] && !cancelled_q[rd_cancel_id[c].tag] &&
        !read_taken[rd_cancel_id[c].tag] && !taken_last_q[rd_cancel_id[c].tag]);

    // no read taken on the channel since the cancel was first presented carries its id
    ugr_seq_chk_cancel_not_reused :
    assert property (cancel_fire[c] |-> !cancel_reused_q[c] && !cancel_reuse[c]);
  end

  ugr_seq_chk_abort_status :
  assert property (out_fire && ((abort_before_read_q[out_tag] && !no_read_q[out_tag]) ||
      aborted_q[out_tag]) |-> seq_out_cmd.cpl.status == CPL_ABORTED);

  ugr_seq_chk_abort_no_decode :
  assert property (bf_fire |-> !abort_before_read_q[seq_bf_req.tag]);

  ugr_seq_chk_abort_no_soft_decode :
  assert property (ms_fire |-> !abort_before_read_q[seq_ms_req.tag]);

  // stripe state of every tag
  assign admit_role = intake_seq_admit_job.req.stripe.role;
  assign admit_stripe_slot = intake_seq_admit_job.req.stripe.slot;
  assign admit_admitted = !intake_seq_admit_job.aborted && !intake_seq_admit_job.stripe_refused;
  assign admit_mismatch = admit_admitted && admit_role == ROLE_TARGET &&
      code_slot_cfg[intake_seq_admit_job.epoch.slot].cols != xor_slot_status[admit_stripe_slot].cols;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      is_member[t] = role_q[t] == ROLE_MEMBER || role_q[t] == ROLE_PARITY;
      is_target[t] = role_q[t] == ROLE_TARGET;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_q            <= {NUM_TAGS{ROLE_NONE}};
      stripe_slot_q     <= '0;
      aborted_q         <= '0;
      refused_q         <= '0;
      mismatch_q        <= '0;
      no_read_q         <= '0;
      rebuild_job_q     <= '0;
      ms_drain_always_q <= '0;
      past_return_q     <= '0;
      unconverged_q     <= '0;
      rebuild_sent_q    <= '0;
      check_error_q     <= '0;
      assisted_q        <= '0;
      verdict_seen_q    <= '0;
      verdict_success_q <= '0;
      calibrated_q      <= '0;
    end else begin
      if (intake_seq_admit_valid) begin
        role_q[admit_tag] <= admit_role;
        stripe_slot_q[admit_tag] <= admit_stripe_slot;
        aborted_q[admit_tag] <= intake_seq_admit_job.aborted;
        refused_q[admit_tag]      <= !intake_seq_admit_job.aborted &&
            intake_seq_admit_job.stripe_refused;
        mismatch_q[admit_tag] <= admit_mismatch;
        no_read_q[admit_tag]      <= intake_seq_admit_job.stripe_refused || admit_mismatch ||
            intake_seq_admit_job.rebuild;
        rebuild_job_q[admit_tag] <= admit_admitted && intake_seq_admit_job.rebuild;
        past_return_q[admit_tag] <= 1'b0;
        unconverged_q[admit_tag] <= 1'b0;
        rebuild_sent_q[admit_tag] <= 1'b0;
        check_error_q[admit_tag] <= 1'b0;
        assisted_q[admit_tag] <= 1'b0;
        verdict_seen_q[admit_tag] <= 1'b0;
        verdict_success_q[admit_tag] <= 1'b0;
        calibrated_q[admit_tag] <= 1'b0;
      end
      if (cal_seq_calibrated_valid) begin
        calibrated_q[cal_seq_calibrated_tag] <= 1'b1;
      end
      if (verdict_fire) begin
        verdict_seen_q[verify_seq_verdict.tag] <= 1'b1;
        verdict_success_q[verify_seq_verdict.tag] <= verify_seq_verdict.success;
      end
      if (ms_fire) begin
        ms_drain_always_q[seq_ms_req.tag] <= seq_ms_req.drain_always;
        if (seq_ms_req.assist.valid) begin
          assisted_q[seq_ms_req.tag] <= 1'b1;
        end
      end
      if (result_fire && result_converged) begin
        past_return_q[bf_seq_result.tag] <= 1'b1;
      end
      if (ms_result_fire && ms_drain) begin
        past_return_q[ms_seq_result.tag] <= 1'b1;
        unconverged_q[ms_seq_result.tag] <= !ms_seq_result.converged;
      end
      if (rebuild_fire) begin
        past_return_q[seq_xor_rebuild.tag]  <= 1'b1;
        rebuild_sent_q[seq_xor_rebuild.tag] <= 1'b1;
      end
      if (xor_seq_check_valid && xor_seq_check.stripe_error) begin
        check_error_q[xor_seq_check.tag] <= 1'b1;
      end
    end
  end

  // a job whose final decode drained, or whose rebuild went out, is never aborted
  ugr_seq_chk_no_abort_past_return :
  assert property (out_fire && past_return_q[out_tag] |-> seq_out_cmd.cpl.status != CPL_ABORTED);

  ugr_seq_chk_unconverged_drain :
  assert property (out_fire && unconverged_q[out_tag] |->
      seq_out_cmd.cpl.status == CPL_UNCORRECTABLE && seq_out_cmd.slot_valid &&
      !seq_out_cmd.write_data);

  ugr_seq_chk_unconverged_verdict :
  assert property (verdict_fire && unconverged_q[verify_seq_verdict.tag] |->
      !verify_seq_verdict.success);

  // ugr_xor counts a member failed exactly when its completion is UNCORRECTABLE

  ugr_seq_chk_member_failed_status :
  assert property (out_fire && is_member[out_tag] && verdict_seen_q[out_tag] |->
      (seq_out_cmd.cpl.status == CPL_UNCORRECTABLE) == !verdict_success_q[out_tag]);

  // decode requests carry the member rules
  ugr_seq_chk_bf_stripe :
  assert property (bf_fire |-> seq_bf_req.stripe.member == is_member[seq_bf_req.tag] &&
      seq_bf_req.stripe.crc_zero_page == (role_q[seq_bf_req.tag] == ROLE_PARITY &&
      xor_seq_bound[seq_bf_req.tag] && !xor_slot_status[stripe_slot_q[seq_bf_req.tag]].expected[0]));

  ugr_seq_chk_ms_stripe :
  assert property (ms_fire |-> seq_ms_req.drain_always == is_member[seq_ms_req.tag] &&
      seq_ms_req.stripe.member == is_member[seq_ms_req.tag] &&
      seq_ms_req.stripe.crc_zero_page == (role_q[seq_ms_req.tag] == ROLE_PARITY &&
      xor_seq_bound[seq_ms_req.tag] && !xor_slot_status[stripe_slot_q[seq_ms_req.tag]].expected[0]));

  // prior of min(m, 4) failed members
  logic [STRIPE_COUNT_W-1:0] assist_failed;
  logic [STRIPE_COUNT_W-1:0] assist_priors;

  assign assist_failed = xor_slot_status[seq_ms_req.assist.slot].failed;
  assign assist_priors = (assist_failed > STRIPE_COUNT_W'(PRIORS)) ? STRIPE_COUNT_W'(PRIORS) :
      assist_failed;

  ugr_seq_chk_assist :
  assert property (ms_fire && seq_ms_req.assist.valid |-> is_target[seq_ms_req.tag] &&
      !rebuild_job_q[seq_ms_req.tag] && seq_ms_req.assist.slot == stripe_slot_q[seq_ms_req.tag] &&
      STRIPE_COUNT_W'(seq_ms_req.assist.prior) + STRIPE_COUNT_W'(1) == assist_priors);

  ugr_seq_chk_assist_target :
  assert property (ms_fire && is_target[seq_ms_req.tag] |-> seq_ms_req.assist.valid);

  // rebuilds only for rebuild jobs, once each, and never a read or decode for them
  ugr_seq_chk_rebuild_job :
  assert property (seq_xor_rebuild_valid |-> live_q[seq_xor_rebuild.tag] &&
      rebuild_job_q[seq_xor_rebuild.tag] && !rebuild_sent_q[seq_xor_rebuild.tag] &&
      seq_xor_rebuild.slot == slot_q[seq_xor_rebuild.tag] &&
      seq_xor_rebuild.stripe == stripe_slot_q[seq_xor_rebuild.tag]);

  ugr_seq_chk_rebuild_stable :
  assert property (seq_xor_rebuild_valid && !xor_seq_rebuild_ready |=> seq_xor_rebuild_valid &&
      $stable(
      seq_xor_rebuild
  ));

  ugr_seq_chk_no_read_job :
  assert property (seq_sbuf_read_valid |-> !no_read_q[seq_sbuf_read.id.tag]);

  ugr_seq_chk_rebuild_no_decode :
  assert property (bf_fire |-> !rebuild_job_q[seq_bf_req.tag]);

  ugr_seq_chk_rebuild_no_soft_decode :
  assert property (ms_fire |-> !rebuild_job_q[seq_ms_req.tag]);

  // outcomes of targets
  ugr_seq_chk_refused :
  assert property (out_fire && refused_q[out_tag] |-> seq_out_cmd.cpl.status == CPL_UNCORRECTABLE &&
      seq_out_cmd.cpl.flags.stripe_error && !seq_out_cmd.admitted);

  ugr_seq_chk_mismatch :
  assert property (out_fire && mismatch_q[out_tag] |->
      seq_out_cmd.cpl.status == CPL_UNCORRECTABLE && seq_out_cmd.cpl.flags.stripe_error &&
      seq_out_cmd.admitted && !seq_out_cmd.slot_valid);

  ugr_seq_chk_parity :
  assert property (out_fire && seq_out_cmd.cpl.status == CPL_PARITY |-> rebuild_job_q[out_tag] &&
      rebuild_sent_q[out_tag] && seq_out_cmd.write_data && seq_out_cmd.cpl.corrected_bits == '0 &&
      seq_out_cmd.cpl.iterations == '0 && seq_out_cmd.cpl.steps == '0 &&
      seq_out_cmd.cpl.final_offsets == '0);

  ugr_seq_chk_parity_assist :
  assert property (out_fire |-> seq_out_cmd.cpl.flags.parity_assist == assisted_q[out_tag]);

  // calibrated comes with the success verdict of the previous cycle, which ugr_seq holds in v1
  logic verdict_v1_q;
  tag_t verdict_v1_tag_q;
  logic verdict_v1_success_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_v1_q         <= 1'b0;
      verdict_v1_tag_q     <= '0;
      verdict_v1_success_q <= 1'b0;
    end else begin
      verdict_v1_q         <= verdict_fire;
      verdict_v1_tag_q     <= verify_seq_verdict.tag;
      verdict_v1_success_q <= verify_seq_verdict.success;
    end
  end

  ugr_seq_chk_calibrated_verdict :
  assert property (cal_seq_calibrated_valid |-> verdict_v1_q && verdict_v1_success_q &&
      verdict_v1_tag_q == cal_seq_calibrated_tag);

  ugr_seq_chk_calibrated_flag :
  assert property (out_fire |-> seq_out_cmd.cpl.flags.calibrated == calibrated_q[out_tag]);

  // stripe_error and the end event of every job with a role
  ugr_seq_chk_stripe_error_aborted :
  assert property (out_fire && seq_out_cmd.cpl.status == CPL_ABORTED |->
      !seq_out_cmd.cpl.flags.stripe_error);

  ugr_seq_chk_stripe_error_cause :
  assert property (out_fire && seq_out_cmd.cpl.flags.stripe_error |-> check_error_q[out_tag] ||
      refused_q[out_tag] || mismatch_q[out_tag] || (is_member[out_tag] && !past_return_q[out_tag]));

  ugr_seq_chk_stripe_error_check :
  assert property (out_fire && check_error_q[out_tag] && seq_out_cmd.cpl.status != CPL_ABORTED |->
      seq_out_cmd.cpl.flags.stripe_error);

  ugr_seq_chk_stripe_error_pulse :
  assert property (seq_regs_stripe_error == (out_fire && seq_out_cmd.cpl.flags.stripe_error));

  ugr_seq_chk_end_with_cmd :
  assert property (seq_xor_end_valid |-> out_fire && seq_xor_end.tag == out_tag &&
      role_q[out_tag] != ROLE_NONE);

  ugr_seq_chk_end_due :
  assert property (out_fire && role_q[out_tag] != ROLE_NONE |-> seq_xor_end_valid);

  // a member breaks its slot exactly when it ends, not aborted, without a drain
  ugr_seq_chk_end_break :
  assert property (seq_xor_end_valid |-> seq_xor_end.break_slot == (is_member[out_tag] &&
      !past_return_q[out_tag] && seq_out_cmd.cpl.status != CPL_ABORTED));

  ugr_seq_chk_break_error :
  assert property (seq_xor_end_valid && seq_xor_end.break_slot |->
      seq_out_cmd.cpl.flags.stripe_error);

  // payload fields that no check compares
  logic unused;
  assign unused = ^{
      seq_sbuf_read,
      intake_seq_admit_job,
      bf_seq_result,
      verify_seq_verdict,
      ms_seq_result,
      seq_track_observe
  };

endmodule

bind ugr_seq ugr_seq_chk u_ugr_seq_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .top_init_done            (top_init_done),
    .intake_seq_admit_valid   (intake_seq_admit_valid),
    .intake_seq_admit_job     (intake_seq_admit_job),
    .flush_now                (flush_now),
    .intake_abort_vec         (intake_abort_vec),
    .rd_valid                 (rd_valid),
    .rd_ready                 (rd_ready),
    .rd_data                  (rd_data),
    .rd_cancel_valid          (rd_cancel_valid),
    .rd_cancel_ready          (rd_cancel_ready),
    .rd_cancel_id             (rd_cancel_id),
    .seq_sbuf_read_valid      (seq_sbuf_read_valid),
    .seq_sbuf_read            (seq_sbuf_read),
    .sbuf_seq_read_end_valid  (sbuf_seq_read_end_valid),
    .sbuf_seq_read_end        (sbuf_seq_read_end),
    .sbuf_seq_flush_done      (sbuf_seq_flush_done),
    .seq_sbuf_release_valid   (seq_sbuf_release_valid),
    .seq_sbuf_release_tag     (seq_sbuf_release_tag),
    .sbuf_seq_slot_free       (sbuf_seq_slot_free),
    .seq_sbuf_slot_claim_valid(seq_sbuf_slot_claim_valid),
    .seq_sbuf_slot_claim      (seq_sbuf_slot_claim),
    .seq_bf_req_valid         (seq_bf_req_valid),
    .seq_bf_req               (seq_bf_req),
    .bf_seq_req_ready         (bf_seq_req_ready),
    .bf_seq_result_valid      (bf_seq_result_valid),
    .bf_seq_result            (bf_seq_result),
    .seq_bf_result_ready      (seq_bf_result_ready),
    .seq_ms_req_valid         (seq_ms_req_valid),
    .seq_ms_req               (seq_ms_req),
    .ms_seq_req_ready         (ms_seq_req_ready),
    .ms_seq_result_valid      (ms_seq_result_valid),
    .ms_seq_result            (ms_seq_result),
    .seq_ms_result_ready      (seq_ms_result_ready),
    .seq_track_lookup_valid   (seq_track_lookup_valid),
    .track_seq_lookup_ready   (track_seq_lookup_ready),
    .seq_track_lookup         (seq_track_lookup),
    .seq_track_update_valid   (seq_track_update_valid),
    .track_seq_update_ready   (track_seq_update_ready),
    .seq_track_update         (seq_track_update),
    .seq_track_observe_valid  (seq_track_observe_valid),
    .seq_track_observe        (seq_track_observe),
    .seq_track_est_valid      (seq_track_est_valid),
    .track_seq_est_ready      (track_seq_est_ready),
    .seq_track_est            (seq_track_est),
    .verify_seq_verdict_valid (verify_seq_verdict_valid),
    .verify_seq_verdict       (verify_seq_verdict),
    .seq_verify_verdict_ready (seq_verify_verdict_ready),
    .cal_seq_calibrated_valid (cal_seq_calibrated_valid),
    .cal_seq_calibrated_tag   (cal_seq_calibrated_tag),
    .seq_verify_stat_valid    (seq_verify_stat_valid),
    .seq_verify_stat          (seq_verify_stat),
    .seq_out_cmd_valid        (seq_out_cmd_valid),
    .seq_out_cmd              (seq_out_cmd),
    .out_seq_cmd_ready        (out_seq_cmd_ready),
    .code_slot_cfg            (code_slot_cfg),
    .xor_slot_status          (xor_slot_status),
    .xor_seq_bound            (xor_seq_bound),
    .xor_seq_check_valid      (xor_seq_check_valid),
    .xor_seq_check            (xor_seq_check),
    .seq_xor_end_valid        (seq_xor_end_valid),
    .seq_xor_end              (seq_xor_end),
    .seq_xor_rebuild_valid    (seq_xor_rebuild_valid),
    .seq_xor_rebuild          (seq_xor_rebuild),
    .xor_seq_rebuild_ready    (xor_seq_rebuild_ready),
    .seq_regs_stripe_error    (seq_regs_stripe_error)
);
