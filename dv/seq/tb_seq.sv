module tb_seq
  import ugr_pkg::*;
;

  localparam int unsigned CYCLES_MAX = 20000;
  localparam int unsigned PHASE_CYCLES_MAX = 8000;
  localparam int unsigned READ_DELAY = 12;
  localparam int unsigned READ_NEVER = 1_000_000;
  localparam int unsigned DECODE_DELAY = 9;
  localparam int unsigned VERDICT_DELAY = 7;
  localparam int unsigned ANSWER_DELAY = 3;
  localparam int unsigned COLS = 145;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // reset is asserted by an edge so that every flop leaves its random initial value
  initial #1 rst_n = 1'b0;

  // dut ports
  logic                                top_init_done = 1'b0;
  logic                                intake_seq_admit_valid = 1'b0;
  job_t                                intake_seq_admit_job = '0;
  logic               [ NUM_CHANS-1:0] intake_seq_flush = '0;
  tag_vec_t                            intake_abort_vec = '0;
  epoch_t                              regs_epoch_active = '0;
  code_cfg_vec_t                       code_slot_cfg = '0;
  logic                                seq_regs_retry_valid;
  retry_rd_req_t                       seq_regs_retry_req;
  offsets_t                            regs_seq_retry_offsets = '0;
  retry_rows_t                         regs_seq_retry_rows = '0;
  soft_cfg_vec_t                       regs_seq_soft_cfg = '0;
  timeout_t                            regs_seq_sense_timeout = '0;
  timeout_t                            regs_seq_cancel_timeout = '0;
  logic                                seq_regs_sense_timeout;
  logic               [ NUM_CHANS-1:0] seq_regs_cancel_timeout;
  logic               [ NUM_CHANS-1:0] seq_regs_chan_synced;
  logic               [ NUM_CHANS-1:0] seq_regs_flush_done;
  logic               [ NUM_CHANS-1:0] rd_valid;
  logic               [ NUM_CHANS-1:0] rd_ready = '0;
  rd_req_t            [ NUM_CHANS-1:0] rd_data;
  logic               [ NUM_CHANS-1:0] rd_cancel_valid;
  logic               [ NUM_CHANS-1:0] rd_cancel_ready;
  read_id_t           [ NUM_CHANS-1:0] rd_cancel_id;
  logic                                seq_sbuf_read_valid;
  sbuf_read_t                          seq_sbuf_read;
  logic               [ NUM_CHANS-1:0] seq_sbuf_flush;
  logic               [ NUM_CHANS-1:0] sbuf_seq_read_end_valid = '0;
  read_end_t          [ NUM_CHANS-1:0] sbuf_seq_read_end = '0;
  logic               [ NUM_CHANS-1:0] sbuf_seq_flush_done = '0;
  logic                                seq_sbuf_release_valid;
  tag_t                                seq_sbuf_release_tag;
  tag_vec_t                            sbuf_seq_plane_ready = '1;
  logic                                seq_bf_req_valid;
  bf_req_t                             seq_bf_req;
  logic                                bf_seq_req_ready = 1'b0;
  logic                                bf_seq_result_valid = 1'b0;
  dec_result_t                         bf_seq_result = '0;
  logic                                seq_bf_result_ready;
  logic                                seq_ms_req_valid;
  ms_req_t                             seq_ms_req;
  logic                                ms_seq_req_ready = 1'b0;
  logic                                ms_seq_result_valid = 1'b0;
  dec_result_t                         ms_seq_result = '0;
  logic                                seq_ms_result_ready;
  logic               [SOFT_SLOTS-1:0] sbuf_seq_slot_free = '1;
  logic                                seq_sbuf_slot_claim_valid;
  soft_claim_t                         seq_sbuf_slot_claim;
  logic                                seq_track_lookup_valid;
  logic                                track_seq_lookup_ready = 1'b1;
  hist_lookup_t                        seq_track_lookup;
  logic                                track_seq_lookup_rsp_valid = 1'b0;
  hist_rsp_t                           track_seq_lookup_rsp = '0;
  logic                                seq_track_update_valid;
  logic                                track_seq_update_ready = 1'b1;
  hist_update_t                        seq_track_update;
  logic                                seq_track_observe_valid;
  est_observe_t                        seq_track_observe;
  logic                                seq_track_est_valid;
  logic                                track_seq_est_ready = 1'b1;
  est_req_t                            seq_track_est;
  logic                                track_seq_est_rsp_valid = 1'b0;
  est_rsp_t                            track_seq_est_rsp = '0;
  logic                                verify_seq_verdict_valid = 1'b0;
  verdict_t                            verify_seq_verdict = '0;
  logic                                seq_verify_verdict_ready;
  logic                                cal_seq_calibrated_valid = 1'b0;
  tag_t                                cal_seq_calibrated_tag = '0;
  logic                                seq_verify_stat_valid;
  stat_event_t                         seq_verify_stat;
  stripe_status_vec_t                  xor_slot_status = '0;
  tag_vec_t                            xor_seq_bound = '0;
  logic                                xor_seq_check_valid = 1'b0;
  stripe_check_t                       xor_seq_check = '0;
  logic                                seq_xor_end_valid;
  stripe_end_t                         seq_xor_end;
  logic                                seq_xor_rebuild_valid;
  rebuild_req_t                        seq_xor_rebuild;
  logic                                xor_seq_rebuild_ready;
  logic                                seq_regs_stripe_error;
  logic                                seq_out_cmd_valid;
  out_cmd_t                            seq_out_cmd;
  logic                                out_seq_cmd_ready = 1'b0;

  ugr_seq u_dut (.*);

  // stalled read and cancel ports, as a sequencer may hold them
  logic [NUM_CHANS-1:0] rd_stall = '0;
  logic [NUM_CHANS-1:0] cancel_stall = '0;

  assign rd_cancel_ready = ~cancel_stall;

  // random backpressure on the read ports, the decoders and the completion port
  always @(negedge clk) begin
    rd_ready          <= NUM_CHANS'($urandom()) & ~rd_stall;
    bf_seq_req_ready  <= $urandom_range(0, 3) != 0;
    ms_seq_req_ready  <= $urandom_range(0, 3) != 0;
    out_seq_cmd_ready <= $urandom_range(0, 2) != 0;
  end

  // the rebuild port of tag 14 is held for a few cycles, and the tag is aborted while it waits
  localparam tag_t HELD_REBUILD_TAG = 6'd14;
  localparam int unsigned HELD_REBUILD_CYCLES = 6;

  int unsigned rebuild_held = 0;

  assign xor_seq_rebuild_ready = !(seq_xor_rebuild_valid && seq_xor_rebuild.tag == HELD_REBUILD_TAG &&
                                   rebuild_held < HELD_REBUILD_CYCLES);

  always @(posedge clk) begin
    if (seq_xor_rebuild_valid && !xor_seq_rebuild_ready) rebuild_held <= rebuild_held + 1;
  end

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 30) $display("tb_seq: ERROR at %0t: %s", $time, what);
      if ($test$plusargs("stop_on_error")) begin
        $display("FAIL stopped at the first error");
        $finish;
      end
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // What each job meets and what its completion must be, written from the interface chapter
  typedef enum int {
    DEC_CONVERGE,
    DEC_FAIL,
    DEC_ERASED
  } dec_outcome_e;

  typedef struct {
    bit           used;
    int           chan;
    stripe_t      stripe;
    bit           aborted_at_admit;
    bit           refused;
    bit           rebuild;
    bit           bound;
    bit           read_fails;
    bit           first_read_fails;
    int unsigned  end_latency;
    int unsigned  read_delay;
    int unsigned  first_read_delay;
    int           abort_after_read;
    dec_outcome_e decodes[$];
    bit           verdict_pass;
    bit           check_error;
    int           abort_after_ms_result;
    int           abort_after_admit;
    cpl_status_e  want_status;
    bit           want_admitted;
    bit           want_slot_valid;
    bit           want_write;
    bit           want_stripe_error;
    bit           want_parity_assist;
    bit           want_break;
    bit           want_crc_zero;
    bit           want_assist;
    logic [1:0]   want_prior;
    bit           want_release;
    bit           want_sense_error;
  } job_plan_t;

  job_plan_t plan[NUM_TAGS];
  bit done[NUM_TAGS];
  bit released[NUM_TAGS];
  int unsigned admit_cycle[NUM_TAGS];
  bit soft_loaded[NUM_TAGS];
  bit calibrated_sent[NUM_TAGS];
  int calibrated_count = 0;

  // timed answers of the models around the unit
  typedef struct {
    int unsigned due;
    int          chan;
    read_id_t    id;
    read_end_e   result;
    bit          beat_taken;
    bit          aborted;
    int unsigned deliver;
  } read_end_ev_t;

  typedef struct {
    int unsigned due;
    dec_result_t result;
  } result_ev_t;

  typedef struct {
    int unsigned due;
    tag_t        tag;
    bit          pass;
  } verdict_ev_t;

  typedef struct {
    int unsigned due;
    tag_t        tag;
    bit          error;
  } check_ev_t;

  typedef struct {
    int unsigned due;
    tag_t        tag;
  } answer_ev_t;

  read_end_ev_t read_ends      [        $];
  result_ev_t   bf_results     [        $];
  result_ev_t   ms_results     [        $];
  verdict_ev_t  verdicts       [        $];
  check_ev_t    stripe_checks  [        $];
  answer_ev_t   lookups        [        $];
  answer_ev_t   estimates      [        $];
  int unsigned  flush_due      [NUM_CHANS];
  bit           flush_owed     [NUM_CHANS];
  bit           flush_pending  [NUM_CHANS];
  int unsigned  abort_due      [ NUM_TAGS];
  bit           ms_drain_always[ NUM_TAGS];
  bit           ms_member      [ NUM_TAGS];
  bit           unconverged    [ NUM_TAGS];
  bit           bf_member      [ NUM_TAGS];
  int           ms_results_seen[ NUM_TAGS];
  int           reads_seen     [ NUM_TAGS];
  read_id_t     first_read_id  [ NUM_TAGS];
  rd_req_t      last_read      [ NUM_TAGS];

  function automatic void schedule_drain(tag_t tag, bit member);
    verdict_ev_t verdict;
    check_ev_t   stripe_check;
    verdict.due  = cycle + VERDICT_DELAY;
    verdict.tag  = tag;
    verdict.pass = plan[tag].verdict_pass;
    verdicts.push_back(verdict);
    if (member) begin
      stripe_check.due   = cycle + 2;
      stripe_check.tag   = tag;
      stripe_check.error = plan[tag].check_error;
      stripe_checks.push_back(stripe_check);
    end
  endfunction

  function automatic dec_result_t next_result(tag_t tag);
    dec_result_t  result;
    dec_outcome_e outcome;
    result     = '0;
    result.tag = tag;
    outcome    = DEC_FAIL;
    if (plan[tag].decodes.size() != 0) outcome = plan[tag].decodes.pop_front();
    else check(0, $sformatf("tag %0d decoded more often than planned", tag));
    result.converged      = outcome != DEC_FAIL;
    result.erased         = outcome == DEC_ERASED;
    result.iterations     = 8'd3;
    result.corrected_bits = 16'd5;
    return result;
  endfunction

  // sequencer, sense buffer, history, decoders, verifier and stripe slots
  always @(posedge clk) begin
    if (!rst_n) begin
      sbuf_seq_read_end_valid <= '0;
      sbuf_seq_flush_done <= '0;
    end else begin
      sbuf_seq_read_end_valid <= '0;
      sbuf_seq_flush_done <= '0;
      bf_seq_result_valid <= 1'b0;
      ms_seq_result_valid <= ms_seq_result_valid && !seq_ms_result_ready;
      verify_seq_verdict_valid <= 1'b0;
      cal_seq_calibrated_valid <= 1'b0;
      xor_seq_check_valid <= 1'b0;
      track_seq_lookup_rsp_valid <= 1'b0;
      track_seq_est_rsp_valid <= 1'b0;

      // The pages of reads taken before a flush's FLUSH request are discarded up to its
      // marker, so those reads never end here.
      for (int c = 0; c < NUM_CHANS; c++) begin
        if (seq_sbuf_flush[c]) begin
          flush_pending[c] = 1;
          for (int i = read_ends.size() - 1; i >= 0; i--) begin
            if (read_ends[i].chan == c) read_ends.delete(i);
          end
        end
        if (flush_owed[c] && cycle >= flush_due[c]) begin
          flush_owed[c] = 0;
          sbuf_seq_flush_done[c] <= 1'b1;
        end
        if (rd_valid[c] && rd_ready[c] && rd_data[c].cmd == RD_FLUSH) begin
          flush_pending[c] = 0;
          flush_owed[c]    = 1;
          flush_due[c]     = cycle + ANSWER_DELAY;
        end
        if (rd_valid[c] && rd_ready[c] && rd_data[c].cmd == RD_READ) begin
          read_end_ev_t ev;
          tag_t         tag;
          tag = rd_data[c].id.tag;
          reads_seen[tag]++;
          if (reads_seen[tag] == 1) first_read_id[tag] = rd_data[c].id;
          last_read[tag] = rd_data[c];
          ev.due = cycle + (reads_seen[tag] == 1 ? plan[tag].first_read_delay : plan[tag].read_delay);
          ev.chan = c;
          ev.id = rd_data[c].id;
          ev.result = READ_OK;
          ev.beat_taken = 0;
          ev.aborted = 0;
          ev.deliver = 0;
          if (plan[tag].read_fails && reads_seen[tag] > 1) ev.result = READ_MALFORMED;
          if (plan[tag].first_read_fails && reads_seen[tag] == 1) ev.result = READ_MALFORMED;
          if (!flush_pending[c]) read_ends.push_back(ev);
          if (reads_seen[tag] == 1 && plan[tag].abort_after_read >= 0) begin
            abort_due[tag] = cycle + plan[tag].abort_after_read;
          end
        end

        // a cancel ends its read with a marker, and a cancel of a read that has ended is ignored
        if (rd_cancel_valid[c] && rd_cancel_ready[c]) begin
          foreach (read_ends[i]) begin
            if (read_ends[i].chan == c && read_ends[i].id == rd_cancel_id[c] &&
                !read_ends[i].beat_taken) begin
              read_ends[i].due    = cycle + 2;
              read_ends[i].result = READ_CANCELLED;
            end
          end
        end
      end

      // The end beat takes the abort bit of its tag, and the end reaches the unit end_latency
      // cycles later, as through the line slots and event stages of the sense buffer.
      foreach (read_ends[i]) begin
        if (cycle >= read_ends[i].due && !read_ends[i].beat_taken) begin
          read_ends[i].beat_taken = 1;
          read_ends[i].aborted    = intake_abort_vec[read_ends[i].id.tag];
          read_ends[i].deliver    = cycle + plan[read_ends[i].id.tag].end_latency;
        end
      end
      for (int i = 0; i < read_ends.size(); i++) begin
        if (read_ends[i].beat_taken && cycle >= read_ends[i].deliver &&
            !sbuf_seq_read_end_valid[read_ends[i].chan]) begin
          sbuf_seq_read_end_valid[read_ends[i].chan] <= 1'b1;
          sbuf_seq_read_end[read_ends[i].chan].tag <= read_ends[i].id.tag;
          sbuf_seq_read_end[read_ends[i].chan].result <= read_ends[i].result;
          sbuf_seq_read_end[read_ends[i].chan].aborted <= read_ends[i].aborted;
          read_ends.delete(i);
          break;
        end
      end

      if (seq_track_lookup_valid && track_seq_lookup_ready) begin
        lookups.push_back('{due: cycle + ANSWER_DELAY, tag: seq_track_lookup.tag});
      end
      if (lookups.size() != 0 && cycle >= lookups[0].due) begin
        track_seq_lookup_rsp_valid <= 1'b1;
        track_seq_lookup_rsp <= '{tag: lookups[0].tag, hit: 1'b0, offsets: '0};
        void'(lookups.pop_front());
      end
      if (seq_track_est_valid && track_seq_est_ready) begin
        estimates.push_back('{due: cycle + ANSWER_DELAY, tag: seq_track_est.tag});
      end
      if (estimates.size() != 0 && cycle >= estimates[0].due) begin
        track_seq_est_rsp_valid <= 1'b1;
        track_seq_est_rsp <= '{tag: estimates[0].tag, offsets: '0};
        void'(estimates.pop_front());
      end

      if (seq_bf_req_valid && bf_seq_req_ready) begin
        bf_member[seq_bf_req.tag] = seq_bf_req.stripe.member;
        bf_results.push_back('{due: cycle + DECODE_DELAY, result: next_result(seq_bf_req.tag)});
      end
      if (bf_results.size() != 0 && cycle >= bf_results[0].due) begin
        result_ev_t  ev;
        dec_result_t result;
        ev     = bf_results.pop_front();
        result = ev.result;
        bf_seq_result_valid <= 1'b1;
        bf_seq_result <= result;
        if (result.converged && !result.erased) begin
          unconverged[result.tag] = 1'b0;
          schedule_drain(result.tag, bf_member[result.tag]);
        end
      end

      if (seq_ms_req_valid && ms_seq_req_ready) begin
        soft_loaded[seq_ms_req.tag] = 1'b1;
        ms_drain_always[seq_ms_req.tag] = seq_ms_req.drain_always;
        ms_member[seq_ms_req.tag] = seq_ms_req.stripe.member;
        ms_results.push_back('{due: cycle + DECODE_DELAY, result: next_result(seq_ms_req.tag)});
      end
      if (ms_seq_result_valid && seq_ms_result_ready) begin
        tag_t tag;
        tag = ms_seq_result.tag;
        ms_results_seen[tag]++;
        if (ms_seq_result.converged || ms_drain_always[tag]) begin
          unconverged[tag] = !ms_seq_result.converged;
          schedule_drain(tag, ms_member[tag]);
        end
        if (plan[tag].abort_after_ms_result >= 0) intake_abort_vec[tag] <= 1'b1;
      end
      if (!(ms_seq_result_valid && !seq_ms_result_ready) && ms_results.size() != 0 &&
          cycle >= ms_results[0].due) begin
        result_ev_t ev;
        ev = ms_results.pop_front();
        ms_seq_result_valid <= 1'b1;
        ms_seq_result <= ev.result;
      end

      if (seq_xor_rebuild_valid && !xor_seq_rebuild_ready && rebuild_held == 2) begin
        intake_abort_vec[seq_xor_rebuild.tag] <= 1'b1;
      end
      if (seq_xor_rebuild_valid && xor_seq_rebuild_ready) begin
        unconverged[seq_xor_rebuild.tag] = 1'b0;
        verdicts.push_back('{due: cycle + VERDICT_DELAY, tag: seq_xor_rebuild.tag,
                           pass: plan[seq_xor_rebuild.tag].verdict_pass});
      end

      if (stripe_checks.size() != 0 && cycle >= stripe_checks[0].due) begin
        xor_seq_check_valid <= 1'b1;
        xor_seq_check <= '{tag: stripe_checks[0].tag, stripe_error: stripe_checks[0].error};
        void'(stripe_checks.pop_front());
      end
      // the calibration adds every successful soft decode, in the cycle after its verdict
      if (verify_seq_verdict_valid && verify_seq_verdict.success &&
          soft_loaded[verify_seq_verdict.tag]) begin
        cal_seq_calibrated_valid <= 1'b1;
        cal_seq_calibrated_tag   <= verify_seq_verdict.tag;
        calibrated_sent[verify_seq_verdict.tag] = 1'b1;
        calibrated_count++;
      end
      if (verdicts.size() != 0 && cycle >= verdicts[0].due) begin
        verify_seq_verdict_valid <= 1'b1;
        verify_seq_verdict <= '{
            tag: verdicts[0].tag,
            syndrome_ok: verdicts[0].pass,
            crc_ok: verdicts[0].pass,
            success: verdicts[0].pass && !unconverged[verdicts[0].tag],
            out_slot: 2'd1
        };
        void'(verdicts.pop_front());
      end

      for (int t = 0; t < NUM_TAGS; t++) begin
        if (plan[t].used && plan[t].abort_after_admit >= 0 && admit_cycle[t] != 0 &&
            cycle == admit_cycle[t] + plan[t].abort_after_admit) begin
          intake_abort_vec[t] <= 1'b1;
        end
        if (abort_due[t] != 0 && cycle == abort_due[t]) begin
          abort_due[t] = 0;
          intake_abort_vec[t] <= 1'b1;
        end
      end
    end
  end

  // requests seen by the decoders and ugr_xor
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_bf_req_valid && bf_seq_req_ready) begin
        tag_t tag;
        tag = seq_bf_req.tag;
        check(seq_bf_req.stripe.member == (plan[tag].stripe.role inside {ROLE_MEMBER, ROLE_PARITY}),
              $sformatf("tag %0d bf request member flag", tag));
        check(seq_bf_req.stripe.crc_zero_page == plan[tag].want_crc_zero, $sformatf(
              "tag %0d bf request crc_zero_page", tag));
      end
      if (seq_ms_req_valid && ms_seq_req_ready) begin
        tag_t tag;
        bit   member;
        tag    = seq_ms_req.tag;
        member = plan[tag].stripe.role inside {ROLE_MEMBER, ROLE_PARITY};
        check(seq_ms_req.stripe.member == member && seq_ms_req.drain_always == member, $sformatf(
              "tag %0d ms request member and drain_always", tag));
        check(seq_ms_req.assist.valid == plan[tag].want_assist, $sformatf(
              "tag %0d ms request assist", tag));
        if (plan[tag].want_assist) begin
          check(
              seq_ms_req.assist.slot == plan[tag].stripe.slot &&
                seq_ms_req.assist.prior == plan[tag].want_prior,
              $sformatf(
              "tag %0d assist slot %0d prior %0d",
              tag,
              seq_ms_req.assist.slot,
              seq_ms_req.assist.prior
              ));
        end else begin
          check(seq_ms_req.assist == '0, $sformatf("tag %0d assist fields not zero", tag));
        end
      end
      if (seq_xor_rebuild_valid && xor_seq_rebuild_ready) begin
        tag_t tag;
        tag = seq_xor_rebuild.tag;
        check(plan[tag].rebuild && seq_xor_rebuild.stripe == plan[tag].stripe.slot, $sformatf(
              "tag %0d rebuild request", tag));
      end
      if (rd_valid != '0) begin
        for (int c = 0; c < NUM_CHANS; c++) begin
          if (rd_valid[c] && rd_data[c].cmd == RD_READ) begin
            check(!plan[rd_data[c].id.tag].rebuild && !plan[rd_data[c].id.tag].refused, $sformatf(
                  "tag %0d read of a job that must not read", rd_data[c].id.tag));
            check(!(rd_cancel_valid[c] && rd_cancel_id[c] == rd_data[c].id), $sformatf(
                  "READ %0d.%0d presented on channel %0d while a cancel of its id waits",
                  rd_data[c].id.gen,
                  rd_data[c].id.tag,
                  c
                  ));
          end
        end
      end
    end
  end

  // completions, end events, releases and statistics
  logic     release_due = 1'b0;
  tag_t     release_due_tag;
  out_cmd_t last_cmd;
  logic     stat_due = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(
          release_due == seq_sbuf_release_valid &&
            (!release_due || release_due_tag == seq_sbuf_release_tag),
          "release after the command");
      check(
          stat_due == seq_verify_stat_valid &&
            (!stat_due || seq_verify_stat.status == last_cmd.cpl.status),
          "statistics event");
      release_due <= 1'b0;
      stat_due <= 1'b0;
      if (seq_xor_end_valid) begin
        check(seq_out_cmd_valid && out_seq_cmd_ready && seq_xor_end.tag == seq_out_cmd.cpl.tag,
              "end event without its command");
      end
      check(
          seq_regs_stripe_error == (seq_out_cmd_valid && out_seq_cmd_ready &&
                                      seq_out_cmd.cpl.flags.stripe_error),
          "stripe_error pulse");
      if (seq_out_cmd_valid && out_seq_cmd_ready) begin
        out_cmd_t  cmd;
        job_plan_t p;
        tag_t      tag;
        cmd = seq_out_cmd;
        tag = cmd.cpl.tag;
        p   = plan[tag];
        last_cmd <= cmd;
        stat_due <= 1'b1;
        check(p.used && !done[tag], $sformatf("tag %0d unplanned or repeated completion", tag));
        done[tag] = 1;
        check(cmd.cpl.status == p.want_status, $sformatf(
              "tag %0d status %s, want %s", tag, cmd.cpl.status.name(), p.want_status.name()));
        check(cmd.admitted == p.want_admitted, $sformatf("tag %0d admitted %0d", tag, cmd.admitted
              ));
        check(cmd.slot_valid == p.want_slot_valid && cmd.write_data == p.want_write, $sformatf(
              "tag %0d slot_valid %0d write_data %0d", tag, cmd.slot_valid, cmd.write_data));
        check(cmd.cpl.flags.stripe_error == p.want_stripe_error, $sformatf(
              "tag %0d stripe_error %0d", tag, cmd.cpl.flags.stripe_error));
        check(cmd.cpl.flags.parity_assist == p.want_parity_assist, $sformatf(
              "tag %0d parity_assist %0d", tag, cmd.cpl.flags.parity_assist));
        check(cmd.cpl.flags.calibrated == calibrated_sent[tag], $sformatf(
              "tag %0d calibrated %0d", tag, cmd.cpl.flags.calibrated));
        check(cmd.cpl.flags.sense_error == p.want_sense_error, $sformatf(
              "tag %0d sense_error %0d", tag, cmd.cpl.flags.sense_error));
        check(seq_xor_end_valid == (p.stripe.role != ROLE_NONE), $sformatf(
              "tag %0d end event %0d", tag, seq_xor_end_valid));
        if (seq_xor_end_valid) begin
          check(seq_xor_end.break_slot == p.want_break, $sformatf(
                "tag %0d break_slot %0d", tag, seq_xor_end.break_slot));
        end
        if (cmd.cpl.status == CPL_PARITY) begin
          check(
              cmd.cpl.corrected_bits == '0 && cmd.cpl.iterations == '0 && cmd.cpl.steps == '0 &&
                cmd.cpl.final_offsets == '0,
              $sformatf("tag %0d PARITY fields not zero", tag));
        end
        release_due <= p.want_release;
        release_due_tag <= tag;
      end
    end
  end

  // stimulus
  bit admitting = 0;

  // one admission at a time, whichever case thread asks
  task automatic admit(input tag_t tag);
    job_t job;
    while (admitting) @(negedge clk);
    admitting             = 1;
    done[tag]             = 0;
    reads_seen[tag]       = 0;
    soft_loaded[tag]      = 0;
    calibrated_sent[tag]  = 0;
    abort_due[tag]        = 0;
    intake_abort_vec[tag] = 1'b0;
    job                   = '0;
    job.req.tag           = tag;
    job.req.die           = DIE_W'(tag % NUM_DIES);
    job.req.ptype         = PTYPE_W'(tag % NUM_PTYPES);
    job.req.stripe        = plan[tag].stripe;
    job.chan              = CHAN_W'(plan[tag].chan);
    job.epoch.slot        = '0;
    job.epoch.number      = 16'd1;
    job.age               = AGE_W'(tag);
    job.aborted           = plan[tag].aborted_at_admit;
    job.stripe_refused    = plan[tag].refused;
    job.rebuild           = plan[tag].rebuild;
    if (plan[tag].bound) xor_seq_bound[tag] = 1'b1;
    @(negedge clk);
    intake_seq_admit_valid = 1'b1;
    intake_seq_admit_job   = job;
    admit_cycle[tag]       = cycle;
    @(negedge clk);
    intake_seq_admit_valid = 1'b0;
    repeat (2) @(negedge clk);
    admitting = 0;
  endtask

  task automatic wait_done(input tag_t tag);
    int unsigned start;
    start = cycle;
    while (!done[tag] && cycle < start + PHASE_CYCLES_MAX) @(negedge clk);
    check(done[tag], $sformatf("tag %0d never completed", tag));
  endtask

  function automatic job_plan_t base_plan(tag_t tag, stripe_role_e role, int slot);
    job_plan_t p;
    p.used                  = 1;
    p.chan                  = int'(tag) % NUM_CHANS;
    p.stripe.role           = role;
    p.stripe.slot           = STRIPE_W'(slot);
    p.stripe.generation     = 4'd1;
    p.aborted_at_admit      = 0;
    p.refused               = 0;
    p.rebuild               = 0;
    p.bound                 = role != ROLE_NONE;
    p.read_fails            = 0;
    p.first_read_fails      = 0;
    p.end_latency           = 0;
    p.read_delay            = READ_DELAY;
    p.first_read_delay      = READ_DELAY;
    p.abort_after_read      = -1;
    p.decodes               = {};
    p.verdict_pass          = 1;
    p.check_error           = 0;
    p.abort_after_ms_result = -1;
    p.abort_after_admit     = -1;
    p.want_status           = CPL_HARD;
    p.want_admitted         = 1;
    p.want_slot_valid       = 1;
    p.want_write            = 1;
    p.want_stripe_error     = 0;
    p.want_parity_assist    = 0;
    p.want_break            = 0;
    p.want_crc_zero         = 0;
    p.want_assist           = 0;
    p.want_prior            = '0;
    p.want_release          = 1;
    p.want_sense_error      = 0;
    return p;
  endfunction

  // shared steps of the cancel, flush and abort cases
  function automatic job_plan_t aborted_plan(tag_t tag, int chan, int unsigned read_delay);
    job_plan_t p;
    p                  = base_plan(tag, ROLE_NONE, 0);
    p.chan             = chan;
    p.read_delay       = read_delay;
    p.first_read_delay = read_delay;
    p.want_status      = CPL_ABORTED;
    p.want_slot_valid  = 0;
    p.want_write       = 0;
    return p;
  endfunction

  task automatic wait_cancel(input int chan, input tag_t tag, input string what);
    int unsigned start;
    start = cycle;
    while (!(rd_cancel_valid[chan] && rd_cancel_id[chan].tag == tag) &&
           cycle < start + PHASE_CYCLES_MAX) begin
      @(negedge clk);
    end
    check(rd_cancel_valid[chan] && rd_cancel_id[chan].tag == tag, what);
  endtask

  task automatic wait_reads_taken(input int unsigned first, input int unsigned count);
    int unsigned start;
    bit          taken;
    start = cycle;
    taken = 0;
    while (!taken && cycle < start + PHASE_CYCLES_MAX) begin
      @(negedge clk);
      taken = 1;
      for (int unsigned i = 0; i < count; i++) begin
        if (reads_seen[first+i] == 0) taken = 0;
      end
    end
    check(taken, $sformatf("reads of tags %0d to %0d taken", first, first + count - 1));
  endtask

  task automatic flush_chans(input logic [NUM_CHANS-1:0] chans);
    intake_seq_flush = chans;
    @(negedge clk);
    intake_seq_flush = '0;
  endtask

  // The job is aborted 10 cycles after its read is taken, with the cancel port of its channel
  // held. The read ends by its page or, when flush is set, by a flush of the channel 20 cycles
  // after the cancel is presented. The cancel must still wait when the job has completed.
  task automatic abort_with_cancel_waiting(input tag_t tag, input int chan, input bit flush,
                                           output read_id_t waiting);
    plan[tag] = aborted_plan(tag, chan, flush ? READ_NEVER : 60);
    plan[tag].abort_after_read = 10;
    cancel_stall[chan] = 1'b1;
    admit(tag);
    if (flush) begin
      wait_cancel(chan, tag, $sformatf("cancel of tag %0d before the flush", tag));
      repeat (20) @(negedge clk);
      flush_chans(NUM_CHANS'(1) << chan);
    end
    wait_done(tag);
    waiting = rd_cancel_id[chan];
    check(rd_cancel_valid[chan] && waiting == first_read_id[tag], $sformatf(
          "cancel of the read of tag %0d waits after its job", tag));
  endtask

  task automatic run_hard_jobs(input tag_t tag, input int chan, input int count);
    for (int job = 0; job < count; job++) begin
      plan[tag] = base_plan(tag, ROLE_NONE, 0);
      plan[tag].chan = chan;
      plan[tag].decodes = {DEC_CONVERGE};
      admit(tag);
      wait_done(tag);
    end
  endtask

  // Cancels that outlive their reads. Tag 17 (channel 1) has its stage-H read timed out, and the
  // cancel waits on the stalled port while the job goes through two retry rows and stage T, so
  // its strobe read is the fourth read after the cancelled one and carries the same id. The
  // port opens 20 cycles after the soft slot claim, while a strobe read issued at once would
  // still be outstanding.
  task automatic run_cancel_timeout();
    tag_t        tag;
    read_id_t    waiting;
    int unsigned start;
    tag = 6'd17;
    plan[tag] = base_plan(tag, ROLE_NONE, 0);
    plan[tag].first_read_delay = 1400;
    plan[tag].read_delay = 60;
    plan[tag].decodes = {DEC_FAIL, DEC_FAIL, DEC_FAIL, DEC_CONVERGE};
    plan[tag].want_status = CPL_SOFT;
    plan[tag].want_sense_error = 1;
    cancel_stall[plan[tag].chan] = 1'b1;
    admit(tag);
    start = cycle;
    while (!(seq_sbuf_slot_claim_valid && seq_sbuf_slot_claim.tag == tag) &&
           cycle < start + PHASE_CYCLES_MAX) begin
      @(negedge clk);
    end
    check(seq_sbuf_slot_claim_valid && seq_sbuf_slot_claim.tag == tag, "soft slot claim of tag 17");
    waiting = rd_cancel_id[plan[tag].chan];
    check(rd_cancel_valid[plan[tag].chan] && waiting == first_read_id[tag],
          "cancel of the stage-H read of tag 17 waits at its soft slot claim");
    repeat (20) @(negedge clk);
    cancel_stall[plan[tag].chan] = 1'b0;
    wait_done(tag);
    check(last_read[tag].strobes > 1 && last_read[tag].id == waiting,
          "strobe read of tag 17 carries the id of its stage-H read");
  endtask

  // Tag 18 (channel 2) is aborted while its read is outstanding, and its cancel waits past the
  // job's completion. The tag then runs four HARD jobs of one read each, and the port opens 30
  // cycles after the admission of the last, whose read carries the id of the cancel.
  task automatic run_cancel_reuse();
    tag_t     tag;
    read_id_t waiting;
    tag = 6'd18;
    abort_with_cancel_waiting(tag, 2, 1'b0, waiting);
    run_hard_jobs(tag, 2, 3);
    plan[tag] = base_plan(tag, ROLE_NONE, 0);
    plan[tag].read_delay = 60;
    plan[tag].first_read_delay = 60;
    plan[tag].decodes = {DEC_CONVERGE};
    admit(tag);
    repeat (30) @(negedge clk);
    cancel_stall[2] = 1'b0;
    wait_done(tag);
    check(first_read_id[tag] == waiting, "read of the fourth job of tag 18 carries the cancel id");
  endtask

  // Cancels taken after their jobs completed: tag 19 (channel 3) ends its read with the last
  // page and tag 20 (channel 0) with a flush, both aborted with the cancel waiting.
  task automatic run_cancel_late(input tag_t tag, input bit flush);
    int       chan;
    read_id_t waiting;
    chan = int'(tag) % NUM_CHANS;
    abort_with_cancel_waiting(tag, chan, flush, waiting);
    repeat (20) @(negedge clk);
    cancel_stall[chan] = 1'b0;
    repeat (2) @(negedge clk);
    check(!rd_cancel_valid[chan], $sformatf("cancel of tag %0d taken", tag));
  endtask

  // A cancel on one channel meets a read of the same id on another. Tag 21 is aborted on channel
  // 2 with its cancel waiting and then runs on channel 3, where the fourth read after the
  // cancelled one carries the same id, must not be held, times out and has its own cancel
  // waiting. Channel 2 takes its old cancel 20 cycles later, which must not start the cancel
  // timeout of channel 3, whose port opens 1,300 cycles later.
  int unsigned cancel_timeouts = 0;

  always @(posedge clk) begin
    if (rst_n && seq_regs_cancel_timeout != '0) cancel_timeouts++;
  end

  task automatic run_cancel_cross();
    tag_t     tag;
    read_id_t waiting;
    tag = 6'd21;
    cancel_stall[3] = 1'b1;
    abort_with_cancel_waiting(tag, 2, 1'b0, waiting);
    run_hard_jobs(tag, 3, 3);
    plan[tag] = base_plan(tag, ROLE_NONE, 0);
    plan[tag].chan = 3;
    plan[tag].first_read_delay = READ_NEVER;
    plan[tag].decodes = {DEC_CONVERGE};
    plan[tag].want_status = CPL_RETRY;
    plan[tag].want_sense_error = 1;
    admit(tag);

    wait_cancel(3, tag, "read of tag 21 on channel 3 held by the cancel on channel 2");
    check(rd_cancel_valid[2] && rd_cancel_id[2] == waiting && rd_cancel_id[3] == waiting,
          "cancels of one id on channels 2 and 3");
    repeat (20) @(negedge clk);
    cancel_stall[2] = 1'b0;
    repeat (1300) @(negedge clk);
    cancel_stall[3] = 1'b0;
    wait_done(tag);
    check(cancel_timeouts == 0, $sformatf("%0d cancel timeouts", cancel_timeouts));
  endtask

  // A flush of twelve outstanding reads, on one channel or on two at once, and of a READ held
  // at the port of channel 0, with the abort of those channels visible 1 to 16 cycles after the
  // flush. The held READ is taken 4 cycles after the abort. The flush fails every read in its
  // cycle, before the abort, so every job completes ABORTED with sense_error.
  localparam int unsigned SWEEP_JOBS = 13;
  localparam int unsigned SWEEP_TAG = 24;
  localparam int unsigned SWEEP_CYCLES_MAX = 16;

  task automatic run_flush_sweep();
    for (int chans = 1; chans <= 2; chans++) begin
      for (int unsigned delay = 1; delay <= SWEEP_CYCLES_MAX; delay++) begin
        tag_t                        tag;
        int unsigned                 start;
        logic        [NUM_CHANS-1:0] flushed;
        flushed = '0;
        for (int unsigned i = 0; i < SWEEP_JOBS; i++) begin
          tag = TAG_W'(SWEEP_TAG + i);
          plan[tag] = aborted_plan(tag, i < SWEEP_JOBS - 1 ? i % chans : 0, READ_NEVER);
          plan[tag].want_sense_error = 1;
          flushed[plan[tag].chan] = 1'b1;
        end
        for (int unsigned i = 0; i < SWEEP_JOBS - 1; i++) admit(TAG_W'(SWEEP_TAG + i));
        wait_reads_taken(SWEEP_TAG, SWEEP_JOBS - 1);

        tag = TAG_W'(SWEEP_TAG + SWEEP_JOBS - 1);
        rd_stall[0] = 1'b1;
        admit(tag);
        start = cycle;
        while (!(rd_valid[0] && rd_data[0].cmd == RD_READ && rd_data[0].id.tag == tag) &&
               cycle < start + PHASE_CYCLES_MAX) begin
          @(negedge clk);
        end
        check(rd_valid[0] && rd_data[0].cmd == RD_READ && rd_data[0].id.tag == tag, $sformatf(
              "sweep READ held at the port, delay %0d", delay));

        flush_chans(flushed);
        repeat (delay - 1) @(negedge clk);
        for (int unsigned i = 0; i < SWEEP_JOBS; i++) intake_abort_vec[SWEEP_TAG+i] = 1'b1;
        repeat (4) @(negedge clk);
        rd_stall[0] = 1'b0;
        for (int unsigned i = 0; i < SWEEP_JOBS; i++) wait_done(TAG_W'(SWEEP_TAG + i));

        start = cycle;
        while ((seq_regs_chan_synced & flushed) != flushed && cycle < start + PHASE_CYCLES_MAX) begin
          @(negedge clk);
        end
        check((seq_regs_chan_synced & flushed) == flushed, "sweep channels synced again");
      end
    end
  endtask

  // A failed end beat taken close to an abort. Tag 40 (channel 1) has its first page malformed,
  // and the end reaches the unit 4 cycles after its beat. The abort is visible from 0 to 5
  // cycles after the beat. The read fails before the abort unless the abort is visible in the
  // cycle of the beat.
  localparam int unsigned END_LATENCY = 4;
  localparam int unsigned END_READ_DELAY = 40;

  task automatic run_end_abort_sweep();
    tag_t tag;
    tag = 6'd40;
    for (int offset = -1; offset <= int'(END_LATENCY); offset++) begin
      plan[tag] = aborted_plan(tag, 1, END_READ_DELAY);
      plan[tag].first_read_fails = 1;
      plan[tag].end_latency = END_LATENCY;
      plan[tag].abort_after_read = int'(END_READ_DELAY) + offset;
      plan[tag].want_sense_error = offset >= 0;
      admit(tag);
      wait_done(tag);
    end
  endtask

  // Aborts long before the sense timeout. Tags 44 to 46 (channel 2) have their reads taken and
  // never answered, and the cancel port is held, so only the first cancel can be queued. The
  // abort stops the sense timer of all three, so no timeout fires in the 2,300 cycles before
  // the port opens, and each read ends with its marker.
  localparam int unsigned TIMER_TAG = 44;
  localparam int unsigned TIMER_JOBS = 3;

  int unsigned sense_timeouts = 0;

  always @(posedge clk) begin
    if (rst_n && seq_regs_sense_timeout) sense_timeouts++;
  end

  task automatic run_abort_timer();
    int unsigned timeouts_before;
    cancel_stall[2] = 1'b1;
    for (int unsigned i = 0; i < TIMER_JOBS; i++) begin
      tag_t tag;
      tag = TAG_W'(TIMER_TAG + i);
      plan[tag] = aborted_plan(tag, 2, READ_NEVER);
      admit(tag);
    end
    wait_reads_taken(TIMER_TAG, TIMER_JOBS);

    repeat (100) @(negedge clk);
    timeouts_before = sense_timeouts;
    for (int unsigned i = 0; i < TIMER_JOBS; i++) intake_abort_vec[TIMER_TAG+i] = 1'b1;
    repeat (2300) @(negedge clk);
    check(sense_timeouts == timeouts_before, $sformatf(
          "%0d sense timeouts after the abort", sense_timeouts - timeouts_before));
    cancel_stall[2] = 1'b0;
    for (int unsigned i = 0; i < TIMER_JOBS; i++) wait_done(TAG_W'(TIMER_TAG + i));
  endtask

  initial begin
    for (int t = 0; t < NUM_TAGS; t++) plan[t].used = 0;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      code_slot_cfg[s].cols = COL_W'(COLS);
      for (int p = 0; p < NUM_PTYPES; p++) begin
        regs_seq_soft_cfg[s][p].pairs = 2'd1;
        regs_seq_soft_cfg[s][p].step  = 8'd4;
      end
    end
    regs_epoch_active.number = 16'd1;

    // slot 0 open with an even N, slot 1 ready and exact, slot 2 ready with another C, slot 3
    // ready with two failed members
    xor_slot_status[0] = '{
        state: STRIPE_OPEN,
        target: 1'b0,
        binding: 1'b0,
        generation: 4'd1,
        expected: 5'd4,
        accumulated: 5'd0,
        failed: 5'd0,
        cols: COL_W'(COLS),
        live: '0
    };
    xor_slot_status[1] = '{
        state: STRIPE_READY,
        target: 1'b1,
        binding: 1'b0,
        generation: 4'd1,
        expected: 5'd3,
        accumulated: 5'd3,
        failed: 5'd0,
        cols: COL_W'(COLS),
        live: '0
    };
    xor_slot_status[2] = '{
        state: STRIPE_READY,
        target: 1'b1,
        binding: 1'b0,
        generation: 4'd1,
        expected: 5'd3,
        accumulated: 5'd3,
        failed: 5'd0,
        cols: COL_W'(COLS + 4),
        live: '0
    };
    xor_slot_status[3] = '{
        state: STRIPE_READY,
        target: 1'b1,
        binding: 1'b0,
        generation: 4'd1,
        expected: 5'd5,
        accumulated: 5'd5,
        failed: 5'd2,
        cols: COL_W'(COLS),
        live: '0
    };

    // role NONE, corrected at stage H
    plan[0] = base_plan(0, ROLE_NONE, 0);
    plan[0].decodes = {DEC_CONVERGE};

    // member corrected at stage H
    plan[1] = base_plan(1, ROLE_MEMBER, 0);
    plan[1].decodes = {DEC_CONVERGE};

    // member whose stage-S decode fails and drains, with a member check error, aborted after the
    // result was taken
    plan[2] = base_plan(2, ROLE_MEMBER, 0);
    plan[2].decodes = {DEC_FAIL, DEC_FAIL, DEC_FAIL};
    plan[2].verdict_pass = 0;
    plan[2].check_error = 1;
    plan[2].abort_after_ms_result = 0;
    plan[2].want_status = CPL_UNCORRECTABLE;
    plan[2].want_write = 0;
    plan[2].want_stripe_error = 1;

    // erased member
    plan[3] = base_plan(3, ROLE_MEMBER, 0);
    plan[3].decodes = {DEC_ERASED};
    plan[3].want_status = CPL_ERASED;
    plan[3].want_slot_valid = 0;
    plan[3].want_write = 0;
    plan[3].want_stripe_error = 1;
    plan[3].want_break = 1;

    // member whose stage-H decode fails and whose stage-T reads both fail
    plan[4] = base_plan(4, ROLE_MEMBER, 0);
    plan[4].decodes = {DEC_FAIL};
    plan[4].read_fails = 1;
    plan[4].want_sense_error = 1;
    plan[4].want_status = CPL_UNCORRECTABLE;
    plan[4].want_slot_valid = 0;
    plan[4].want_write = 0;
    plan[4].want_stripe_error = 1;
    plan[4].want_break = 1;

    // exact rebuild
    plan[5] = base_plan(5, ROLE_TARGET, 1);
    plan[5].rebuild = 1;
    plan[5].want_status = CPL_PARITY;
    plan[5].want_release = 0;

    // rebuild whose C differs from its slot
    plan[6] = base_plan(6, ROLE_TARGET, 2);
    plan[6].rebuild = 1;
    plan[6].want_status = CPL_UNCORRECTABLE;
    plan[6].want_slot_valid = 0;
    plan[6].want_write = 0;
    plan[6].want_stripe_error = 1;
    plan[6].want_release = 0;

    // target refused before admission
    plan[7] = base_plan(7, ROLE_TARGET, 0);
    plan[7].refused = 1;
    plan[7].bound = 0;
    plan[7].want_status = CPL_UNCORRECTABLE;
    plan[7].want_admitted = 0;
    plan[7].want_slot_valid = 0;
    plan[7].want_write = 0;
    plan[7].want_stripe_error = 1;
    plan[7].want_release = 0;

    // target with two failed members, assisted stage S
    plan[8] = base_plan(8, ROLE_TARGET, 3);
    plan[8].decodes = {DEC_FAIL, DEC_FAIL, DEC_CONVERGE};
    plan[8].want_status = CPL_SOFT;
    plan[8].want_parity_assist = 1;
    plan[8].want_assist = 1;
    plan[8].want_prior = 2'd1;

    // bound PARITY with an even N
    plan[9] = base_plan(9, ROLE_PARITY, 0);
    plan[9].decodes = {DEC_CONVERGE};
    plan[9].want_crc_zero = 1;

    // member aborted before admission
    plan[10] = base_plan(10, ROLE_MEMBER, 0);
    plan[10].aborted_at_admit = 1;
    plan[10].want_status = CPL_ABORTED;
    plan[10].want_admitted = 0;
    plan[10].want_slot_valid = 0;
    plan[10].want_write = 0;
    plan[10].want_release = 0;

    // stale PARITY, checked as a plain page, with a member check error
    plan[11] = base_plan(11, ROLE_PARITY, 0);
    plan[11].bound = 0;
    plan[11].decodes = {DEC_CONVERGE};
    plan[11].check_error = 1;
    plan[11].want_stripe_error = 1;

    // member aborted soon after its admission
    plan[12] = base_plan(12, ROLE_MEMBER, 0);
    plan[12].abort_after_admit = 4;
    plan[12].want_status = CPL_ABORTED;
    plan[12].want_slot_valid = 0;
    plan[12].want_write = 0;

    // member corrected at stage S
    plan[13] = base_plan(13, ROLE_MEMBER, 0);
    plan[13].decodes = {DEC_FAIL, DEC_FAIL, DEC_CONVERGE};
    plan[13].want_status = CPL_SOFT;

    // rebuild aborted while its request waits at the port
    plan[14] = base_plan(14, ROLE_TARGET, 1);
    plan[14].rebuild = 1;
    plan[14].want_status = CPL_PARITY;
    plan[14].want_release = 0;

    // rebuild whose verdict fails
    plan[15] = base_plan(15, ROLE_TARGET, 1);
    plan[15].rebuild = 1;
    plan[15].verdict_pass = 0;
    plan[15].want_status = CPL_UNCORRECTABLE;
    plan[15].want_write = 0;
    plan[15].want_release = 0;

    // member whose stage-S decode drains without converging and passes both checks
    plan[16] = base_plan(16, ROLE_MEMBER, 0);
    plan[16].decodes = {DEC_FAIL, DEC_FAIL, DEC_FAIL};
    plan[16].want_status = CPL_UNCORRECTABLE;
    plan[16].want_write = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    top_init_done = 1'b1;
    repeat (20) @(negedge clk);

    for (int t = 0; t < NUM_TAGS; t++) begin
      if (plan[t].used) admit(TAG_W'(t));
    end

    while (cycle < CYCLES_MAX) begin
      bit all_done;
      all_done = 1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (plan[t].used && !done[t]) all_done = 0;
      end
      if (all_done) break;
      @(negedge clk);
    end
    repeat (10) @(negedge clk);

    // stale and late cancels on all four channels, with the sense timeout at one unit and two
    // retry rows for tag 17
    regs_seq_sense_timeout = TIMEOUT_W'(1);
    regs_seq_retry_rows[0][17%NUM_PTYPES] = RETRY_COUNT_W'(2);
    fork
      run_cancel_timeout();
      run_cancel_reuse();
      run_cancel_late(6'd19, 1'b0);
      run_cancel_late(6'd20, 1'b1);
    join
    regs_seq_cancel_timeout = TIMEOUT_W'(1);
    run_cancel_cross();
    regs_seq_sense_timeout  = '0;
    regs_seq_cancel_timeout = '0;
    repeat (10) @(negedge clk);

    run_flush_sweep();
    repeat (10) @(negedge clk);

    run_end_abort_sweep();
    regs_seq_sense_timeout = TIMEOUT_W'(1);
    run_abort_timer();
    regs_seq_sense_timeout = '0;
    repeat (10) @(negedge clk);

    for (int t = 0; t < NUM_TAGS; t++) begin
      if (plan[t].used) begin
        check(done[t], $sformatf("tag %0d never completed", t));
        check(plan[t].decodes.size() == 0, $sformatf("tag %0d decoded less often than planned", t));
      end
    end
    check(ms_results_seen[2] == 1, "tag 2 stage-S result");
    check(calibrated_count > 0, "no job was calibrated");
    check(rebuild_held == HELD_REBUILD_CYCLES, "rebuild port of tag 14 held");

    if (errors == 0) $display("tb_seq: PASS, %0d checks", checks);
    else $display("tb_seq: FAIL with %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
