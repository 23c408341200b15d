module tb_xor;
  import ugr_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_CYCLE = 30000;
  localparam int unsigned VERDICT_DELAY = 6;
  localparam int unsigned VERDICTS_OWED = 2;
  localparam int unsigned ASSIST_READS = 12;
  localparam int unsigned WORDS = LINE_W / 32;

  // epoch slot 2 has a different C, which breaks a slot that was started at 149 columns
  localparam logic [COL_W-1:0] SLOT_COLS[NUM_SLOTS] = '{8'd149, 8'd149, 8'd146};

  typedef enum int {
    PHASE_IDLE,
    PHASE_MEMBER,
    PHASE_DRAINING,
    PHASE_VERDICT,
    PHASE_DONE,
    PHASE_ENDING,
    PHASE_STALE,
    PHASE_PLAIN,
    PHASE_TARGET,
    PHASE_REBUILD,
    PHASE_STREAM,
    PHASE_ASSIST
  } phase_e;

  typedef struct {
    tag_t tag;
    logic ok;
    int   due;
  } verdict_entry_t;

  typedef struct {
    tag_t         tag;
    slot_t        slot;
    age_t         age;
    stripe_slot_t stripe;
    int           cols;
  } rebuild_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  stripe_status_vec_t               slot_status;
  tag_vec_t                         bound;
  logic                             open_valid = 1'b0;
  stripe_open_t                     open_cmd = '0;
  logic               [STRIPES-1:0] close_cmd = '0;
  logic                             bind_valid = 1'b0;
  stripe_bind_t                     bind_cmd = '0;
  logic                             end_valid = 1'b0;
  stripe_end_t                      end_cmd = '0;
  code_cfg_vec_t                    slot_cfg;
  logic                             pair_valid = 1'b0;
  dec_pair_t                        pair = '0;
  logic                             check_valid;
  stripe_check_t                    check;
  logic                             verdict_valid = 1'b0;
  verdict_t                         verdict = '0;
  logic                             verdict_ready = 1'b0;
  tag_vec_t                         unconverged = '0;
  logic                             rebuild_valid = 1'b0;
  rebuild_req_t                     rebuild = '0;
  logic                             rebuild_ready;
  logic                             dec_valid;
  dec_pair_t                        dec;
  logic                             dec_ready = 1'b0;
  logic                             assist_valid = 1'b0;
  xor_rd_req_t                      assist_req = '0;
  line_t                            assist_data;

  always_comb begin
    slot_cfg = '0;
    for (int s = 0; s < NUM_SLOTS; s++) slot_cfg[s].cols = SLOT_COLS[s];
  end

  ugr_xor u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .xor_slot_status         (slot_status),
      .xor_seq_bound           (bound),
      .regs_xor_open_valid     (open_valid),
      .regs_xor_open           (open_cmd),
      .regs_xor_close          (close_cmd),
      .intake_xor_bind_valid   (bind_valid),
      .intake_xor_bind         (bind_cmd),
      .seq_xor_end_valid       (end_valid),
      .seq_xor_end             (end_cmd),
      .code_slot_cfg           (slot_cfg),
      .verify_xor_pair_valid   (pair_valid),
      .verify_xor_pair         (pair),
      .xor_seq_check_valid     (check_valid),
      .xor_seq_check           (check),
      .verify_seq_verdict_valid(verdict_valid),
      .verify_seq_verdict      (verdict),
      .seq_verify_verdict_ready(verdict_ready),
      .seq_xor_rebuild_valid   (rebuild_valid),
      .seq_xor_rebuild         (rebuild),
      .xor_seq_rebuild_ready   (rebuild_ready),
      .xor_verify_dec_valid    (dec_valid),
      .xor_verify_dec          (dec),
      .verify_xor_dec_ready    (dec_ready),
      .llr_xor_rd_valid        (assist_valid),
      .llr_xor_rd_req          (assist_req),
      .xor_llr_rd_data         (assist_data)
  );

  // reference slots
  stripe_state_e         m_state                [ STRIPES];
  int                    m_generation           [ STRIPES];
  int                    m_expected             [ STRIPES];
  int                    m_reserved             [ STRIPES];
  int                    m_accumulated          [ STRIPES];
  int                    m_failed               [ STRIPES];
  logic           [31:0] m_dies                 [ STRIPES];
  int                    m_cols                 [ STRIPES];
  int                    m_live                 [ STRIPES];
  logic                  m_target               [ STRIPES];
  tag_t                  m_target_tag           [ STRIPES];
  line_t                 m_acc                  [ STRIPES] [COLS_MAX];

  // reference jobs
  logic                  m_bound                [NUM_TAGS];
  stripe_role_e          m_role                 [NUM_TAGS];
  stripe_slot_t          m_slot                 [NUM_TAGS];
  int                    m_die                  [NUM_TAGS];
  logic                  m_accepted             [NUM_TAGS];

  // stimulus state of every tag
  phase_e                phase                  [NUM_TAGS];
  int                    end_due                [NUM_TAGS];
  logic                  end_break              [NUM_TAGS];
  int                    assist_left            [NUM_TAGS];

  int                    bind_count             [ STRIPES];
  logic           [31:0] bind_dies              [ STRIPES];

  verdict_entry_t        verdicts               [       $];
  rebuild_entry_t        rebuilds               [       $];
  line_t                 assist_expect          [       $];
  logic                  assist_check           [       $];

  int                    errors = 0;
  int                    cycle = 0;

  // member drain in progress
  logic                  drain_busy = 1'b0;
  tag_t                  drain_tag;
  int                    drain_pair;
  int                    drain_cols;
  slot_t                 drain_epoch_slot;
  age_t                  drain_age;
  logic                  drain_member;
  logic                  drain_accepted;
  stripe_slot_t          drain_stripe;
  logic                  check_expected = 1'b0;
  stripe_check_t         check_expect;

  logic                  rebuild_taken = 1'b0;
  logic                  open_first = 1'b0;

  // rebuild stream in progress
  rebuild_entry_t        stream;
  logic                  stream_busy = 1'b0;
  int                    stream_pair;

  // counts reported at the end
  int                    n_accept = 0;
  int                    n_reject = 0;
  int                    n_stale = 0;
  int                    n_not_open = 0;
  int                    n_full = 0;
  int                    n_die_taken = 0;
  int                    n_break = 0;
  int                    n_ready = 0;
  int                    n_counted = 0;
  int                    n_unconverged_pass = 0;
  int                    n_rebuild_pairs = 0;
  int                    n_rebuilds = 0;
  int                    n_assist = 0;
  int                    n_frees = 0;
  int                    n_resets = 0;
  int                    n_meet_close = 0;
  int                    n_meet_break = 0;

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < WORDS; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // a member counts as a success only if its decode converged and both checks passed
  function automatic logic counts_failed(verdict_t result, logic not_converged);
    return !(result.syndrome_ok && result.crc_ok && !not_converged);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("tb_xor ERROR cycle %0d: %s", cycle, what);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < STRIPES; s++) begin
      m_state[s] = STRIPE_FREE;
      m_generation[s] = 0;
      m_expected[s] = 0;
      m_reserved[s] = 0;
      m_accumulated[s] = 0;
      m_failed[s] = 0;
      m_dies[s] = '0;
      m_cols[s] = 0;
      m_live[s] = 0;
      m_target[s] = 1'b0;
      m_target_tag[s] = '0;
      bind_count[s] = 0;
      bind_dies[s] = '0;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      m_bound[t] = 1'b0;
      m_role[t] = ROLE_NONE;
      m_slot[t] = '0;
      m_die[t] = 0;
      m_accepted[t] = 1'b0;
      phase[t] = PHASE_IDLE;
      end_due[t] = 0;
      end_break[t] = 1'b0;
      assist_left[t] = 0;
    end
    verdicts.delete();
    rebuilds.delete();
    assist_expect.delete();
    assist_check.delete();
    drain_busy = 1'b0;
    stream_busy = 1'b0;
    check_expected = 1'b0;
  endfunction

  // status and bound bits against the reference
  function automatic void compare_status();
    for (int s = 0; s < STRIPES; s++) begin
      stripe_status_t got;
      got = slot_status[s];
      if (got.state != m_state[s] || got.target != m_target[s] ||
          int'(got.generation) != m_generation[s] % 16 || int'(got.expected) != m_expected[s] ||
          int'(got.accumulated) != m_accumulated[s] || int'(got.failed) != m_failed[s] ||
          int'(got.cols) != m_cols[s] || int'(got.live) != m_live[s]) begin
        fail($sformatf(
             "slot %0d status state %0d/%0d target %0d/%0d gen %0d/%0d N %0d/%0d acc %0d/%0d failed %0d/%0d cols %0d/%0d live %0d/%0d",
             s,
             got.state,
             m_state[s],
             got.target,
             m_target[s],
             got.generation,
             m_generation[s] % 16,
             got.expected,
             m_expected[s],
             got.accumulated,
             m_accumulated[s],
             got.failed,
             m_failed[s],
             got.cols,
             m_cols[s],
             got.live,
             m_live[s]
             ));
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (bound[t] != m_bound[t])
        fail($sformatf("tag %0d bound %0d, expected %0d", t, bound[t], m_bound[t]));
    end
  endfunction

  function automatic int pick_tag(phase_e wanted);
    int candidates[$];
    for (int t = 0; t < NUM_TAGS; t++) if (phase[t] == wanted) candidates.push_back(t);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // check of a member at pair 0, from the slot as it was before this cycle's events
  function automatic logic [1:0] member_check(tag_t tag, int cols);
    stripe_slot_t s;
    if (!m_bound[tag] || !(m_role[tag] inside {ROLE_MEMBER, ROLE_PARITY})) return 2'd0;
    s = m_slot[tag];
    if (m_state[s] != STRIPE_OPEN || m_reserved[s] >= m_expected[s] || m_dies[s][m_die[tag]])
      return 2'd0;
    if (m_reserved[s] != 0 && m_cols[s] != cols) return 2'd2;
    return 2'd1;
  endfunction

  task automatic drive_cycle();
    int         ended_tag = -1;
    logic [1:0] check_result;
    logic       count_now = 1'b0;
    int         count_slot_now = 0;
    logic       count_failed_now = 1'b0;
    logic       break_now               [STRIPES] = '{default: 1'b0};
    logic       free_now                [STRIPES] = '{default: 1'b0};
    logic       reserve_now = 1'b0;
    int         reserve_tag = 0;
    int         open_slot = -1;

    open_valid = 1'b0;
    close_cmd = '0;
    bind_valid = 1'b0;
    end_valid = 1'b0;
    pair_valid = 1'b0;
    verdict_valid = 1'b0;
    verdict_ready = 1'b0;
    dec_ready = 1'b0;
    assist_valid = 1'b0;

    // member drains, one codeword at a time
    if (!drain_busy && verdicts.size() < VERDICTS_OWED && $urandom_range(0, 99) < 30) begin
      int tag;
      tag = pick_tag(PHASE_MEMBER);
      if (tag >= 0 && $urandom_range(0, 99) < 85) begin
        phase[tag]   = PHASE_DRAINING;
        drain_member = 1'b1;
      end else if ($urandom_range(0, 99) < 25) begin
        tag = pick_tag(PHASE_IDLE);
        if (tag >= 0) begin
          phase[tag]   = $urandom_range(0, 3) == 0 ? PHASE_PLAIN : PHASE_STALE;
          drain_member = (phase[tag] == PHASE_STALE);
        end
      end else begin
        tag = -1;
      end
      if (tag >= 0) begin
        drain_busy = 1'b1;
        drain_tag = tag_t'(tag);
        drain_pair = 0;
        drain_epoch_slot = $urandom_range(0, 19) == 0 ? slot_t'(2) : slot_t'($urandom_range(0, 1));
        drain_cols = int'(SLOT_COLS[drain_epoch_slot]);
        drain_age = age_t'($urandom);
        drain_accepted = 1'b0;
      end
    end

    if (drain_busy && $urandom_range(0, 99) < 75) begin
      int last_pair;
      last_pair = (drain_cols + 1) / 2 - 1;
      pair_valid = drain_member;
      pair.tag = drain_tag;
      pair.slot = drain_epoch_slot;
      pair.age = drain_age;
      pair.stripe.member = 1'b1;
      pair.stripe.crc_zero_page = 1'($urandom_range(0, 1));
      pair.pair = pair_t'(drain_pair);
      pair.cols_valid = {2 * drain_pair + 1 < drain_cols, 1'b1};
      pair.last = (drain_pair == last_pair);
      pair.data[0] = random_line();
      pair.data[1] = random_line();
      if (drain_member && drain_pair == 0) begin
        check_result = member_check(drain_tag, drain_cols);
        check_expected = 1'b1;
        check_expect.tag = drain_tag;
        check_expect.stripe_error = (check_result != 2'd1);
        if (check_result == 2'd1) begin
          n_accept++;
          drain_accepted = 1'b1;
          drain_stripe = m_slot[drain_tag];
          reserve_now = 1'b1;
          reserve_tag = int'(drain_tag);
        end else if (check_result == 2'd2) begin
          n_break++;
          break_now[m_slot[drain_tag]] = 1'b1;
        end else begin
          n_reject++;
          if (!m_bound[drain_tag]) n_stale++;
          else if (m_state[m_slot[drain_tag]] != STRIPE_OPEN) n_not_open++;
          else if (m_reserved[m_slot[drain_tag]] >= m_expected[m_slot[drain_tag]]) n_full++;
          else n_die_taken++;
        end
      end
      if (drain_member && drain_accepted) begin
        m_acc[drain_stripe][2*drain_pair] ^= pair.data[0];
        if (pair.cols_valid[1]) m_acc[drain_stripe][2*drain_pair+1] ^= pair.data[1];
      end
      drain_pair++;
      if (pair.last) begin
        verdict_entry_t entry;
        drain_busy = 1'b0;
        entry.tag = drain_tag;
        entry.ok = $urandom_range(0, 99) < 70;
        unconverged[drain_tag] = $urandom_range(0, 99) >= 80;
        entry.due = cycle + VERDICT_DELAY;
        verdicts.push_back(entry);
        if (phase[drain_tag] == PHASE_DRAINING) phase[drain_tag] = PHASE_VERDICT;
      end
    end

    // verdicts in order, with backpressure from ugr_seq
    if (verdicts.size() > 0 && verdicts[0].due <= cycle) begin
      verdict_valid = 1'b1;
      verdict.tag = verdicts[0].tag;
      verdict.syndrome_ok = verdicts[0].ok || $urandom_range(0, 1) == 0;
      verdict.crc_ok = verdicts[0].ok || !verdict.syndrome_ok;
      verdict.success = verdict.syndrome_ok && verdict.crc_ok && !unconverged[verdicts[0].tag];
      verdict.out_slot = '0;
      verdict_ready = $urandom_range(0, 99) < 70;
      if (verdict_ready) begin
        tag_t tag;
        tag = verdicts[0].tag;
        void'(verdicts.pop_front());
        if (m_bound[tag] && m_accepted[tag]) begin
          count_now = 1'b1;
          count_slot_now = int'(m_slot[tag]);
          count_failed_now = counts_failed(verdict, unconverged[tag]);
          if (verdict.syndrome_ok && verdict.crc_ok && unconverged[tag]) n_unconverged_pass++;
          n_counted++;
        end
        if (phase[tag] == PHASE_VERDICT) begin
          phase[tag] = PHASE_DONE;
          end_due[tag] = cycle + $urandom_range(1, 30);
          end_break[tag] = $urandom_range(0, 99) < 4;
        end else if (phase[tag] == PHASE_STALE) begin
          phase[tag] = PHASE_DONE;
          end_due[tag] = cycle + $urandom_range(1, 10);
          end_break[tag] = 1'($urandom_range(0, 1));
        end else begin
          phase[tag] = PHASE_IDLE;
        end
      end
    end

    // a member that never drains: aborted before its drain, or no final decode
    if ($urandom_range(0, 999) < 5) begin
      int tag;
      tag = pick_tag(PHASE_MEMBER);
      if (tag >= 0) begin
        phase[tag] = PHASE_DONE;
        end_due[tag] = cycle + $urandom_range(1, 10);
        end_break[tag] = 1'($urandom_range(0, 1));
      end
    end

    // targets leave their wait
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (phase[t] == PHASE_TARGET) begin
        stripe_slot_t s;
        s = m_slot[t];
        if (m_state[s] == STRIPE_BROKEN || m_state[s] == STRIPE_FREE) begin
          phase[t] = PHASE_DONE;
          end_due[t] = cycle + $urandom_range(1, 20);
          end_break[t] = 1'b0;
        end else if (m_state[s] == STRIPE_READY && m_failed[s] == 0) begin
          phase[t] = PHASE_REBUILD;
        end else if (m_state[s] == STRIPE_READY) begin
          phase[t] = PHASE_ASSIST;
          assist_left[t] = $urandom_range(1, ASSIST_READS);
        end
      end
    end

    // completion commands, one per cycle, sometimes a breaking one in the cycle of a count
    begin
      int candidates[$];
      if (count_now && $urandom_range(0, 99) < 25) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (phase[t] == PHASE_MEMBER && int'(m_slot[t]) == count_slot_now) begin
            phase[t] = PHASE_DONE;
            end_due[t] = cycle;
            end_break[t] = 1'b1;
            candidates.push_back(t);
            break;
          end
        end
      end
      if (candidates.size() == 0) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (phase[t] == PHASE_DONE && end_due[t] <= cycle) candidates.push_back(t);
        end
      end
      if (candidates.size() > 0) begin
        int tag;
        tag = candidates[$urandom_range(0, candidates.size()-1)];
        end_valid = 1'b1;
        end_cmd.tag = tag_t'(tag);
        end_cmd.break_slot = end_break[tag];
        ended_tag = tag;
        phase[tag] = PHASE_IDLE;
      end
    end

    // rebuild requests, held until taken
    if (rebuild_taken) begin
      rebuild_valid = 1'b0;
      rebuild_taken = 1'b0;
    end
    if (!rebuild_valid) begin
      int tag;
      tag = pick_tag(PHASE_REBUILD);
      if (tag >= 0 && $urandom_range(0, 99) < 50) begin
        rebuild_valid = 1'b1;
        rebuild.tag = tag_t'(tag);
        rebuild.stripe = m_slot[tag];
        rebuild.slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
        rebuild.age = age_t'($urandom);
      end
    end

    // assisted reads of one target at a time
    begin
      int tag;
      tag = pick_tag(PHASE_ASSIST);
      if (tag >= 0 && $urandom_range(0, 99) < 60) begin
        int col;
        col = $urandom_range(0, m_cols[m_slot[tag]] - 1);
        assist_valid = 1'b1;
        assist_req.slot = m_slot[tag];
        assist_req.col = COL_W'(col);
        assist_expect.push_back(m_acc[m_slot[tag]][col]);
        assist_left[tag]--;
        n_assist++;
        if (assist_left[tag] == 0) begin
          phase[tag] = PHASE_DONE;
          end_due[tag] = cycle + $urandom_range(3, 20);
          end_break[tag] = 1'b0;
        end
      end
    end
    assist_check.push_back(assist_valid);

    // binds at acceptance
    if ($urandom_range(0, 99) < 30) begin
      int tag;
      int slots[$];
      tag = pick_tag(PHASE_IDLE);

      // mostly as firmware binds them: N members on different dies, and the odd extra one
      for (int s = 0; s < STRIPES; s++) begin
        logic wanted;
        logic late;
        wanted = m_state[s] == STRIPE_OPEN && (bind_count[s] < m_expected[s] + 1 || !m_target[s]);
        late   = m_state[s] != STRIPE_FREE && $urandom_range(0, 199) == 0;
        if (wanted || late) slots.push_back(s);
      end
      if (tag >= 0 && tag != ended_tag && slots.size() > 0) begin
        stripe_slot_t s;
        s = stripe_slot_t'(slots[$urandom_range(0, slots.size()-1)]);
        bind_valid = 1'b1;
        bind_cmd.tag = tag_t'(tag);
        bind_cmd.slot = s;
        bind_cmd.die = STRIPE_DIE_W'($urandom_range(0, STRIPE_DIES - 1));
        for (int tries = 0; tries < 8 && bind_dies[s][bind_cmd.die]; tries++) begin
          bind_cmd.die = STRIPE_DIE_W'($urandom_range(0, STRIPE_DIES - 1));
        end
        if (bind_dies[s] != '0 && $urandom_range(0, 99) < 8) begin
          while (!bind_dies[s][bind_cmd.die]) bind_cmd.die = bind_cmd.die + 1'b1;
        end
        if (!m_target[s] && (bind_count[s] >= m_expected[s] || $urandom_range(0, 99) < 10)) begin
          bind_cmd.role = ROLE_TARGET;
        end else begin
          bind_cmd.role = $urandom_range(0, 4) == 0 ? ROLE_PARITY : ROLE_MEMBER;
          bind_count[s]++;
          bind_dies[s][bind_cmd.die] = 1'b1;
        end
        phase[tag] = (bind_cmd.role == ROLE_TARGET) ? PHASE_TARGET : PHASE_MEMBER;
      end
    end

    // open and close through the registers
    if (open_first || $urandom_range(0, 99) < 4) begin
      int slots[$];
      for (int s = 0; s < STRIPES; s++)
      if (m_state[s] == STRIPE_FREE && m_live[s] == 0) slots.push_back(s);
      if (slots.size() > 0) begin
        int roll;
        open_slot = slots[$urandom_range(0, slots.size()-1)];
        roll = $urandom_range(0, 99);
        open_valid = 1'b1;
        open_cmd.slot = stripe_slot_t'(open_slot);
        open_cmd.expected =
            STRIPE_COUNT_W'(roll < 70 ? $urandom_range(1, 3) : roll < 95 ? $urandom_range(4, 8) :
                            $urandom_range(9, STRIPE_MEMBERS_MAX));
      end
    end
    open_first = 1'b0;
    if ($urandom_range(0, 999) < 3) begin
      int s;
      s = $urandom_range(0, STRIPES - 1);
      if (s != open_slot) close_cmd[s] = 1'b1;
    end
    for (int s = 0; s < STRIPES; s++) begin
      logic met;
      logic finished;

      // a close in the cycle of another event of the slot, and the close of a finished slot
      met = (reserve_now && int'(m_slot[reserve_tag]) == s) ||
          (count_now && count_slot_now == s) || (bind_valid && int'(bind_cmd.slot) == s);
      finished = (m_state[s] == STRIPE_READY || m_state[s] == STRIPE_BROKEN) && !m_target[s];
      if (met && s != open_slot && $urandom_range(0, 99) == 0) close_cmd[s] = 1'b1;
      if (finished && $urandom_range(0, 99) < 2) close_cmd[s] = 1'b1;
    end

    // the rebuild stream into ugr_verify
    dec_ready = $urandom_range(0, 99) < 70;
    #1;
    if (dec_valid && dec_ready) begin
      int last_pair;
      if (!stream_busy) begin
        if (rebuilds.size() == 0) begin
          fail("rebuild pair with no rebuild taken");
        end else begin
          stream = rebuilds.pop_front();
          stream_busy = 1'b1;
          stream_pair = 0;
        end
      end
      last_pair = (stream.cols + 1) / 2 - 1;
      if (dec.tag != stream.tag || dec.slot != stream.slot || dec.age != stream.age ||
          dec.stripe != '0 || int'(dec.pair) != stream_pair || dec.last != (stream_pair == last_pair) ||
          dec.cols_valid != {2 * stream_pair + 1 < stream.cols, 1'b1}) begin
        fail($sformatf(
             "rebuild of tag %0d pair %0d: header tag %0d pair %0d last %0d cols %b",
             stream.tag,
             stream_pair,
             dec.tag,
             dec.pair,
             dec.last,
             dec.cols_valid
             ));
      end
      if (dec.data[0] != m_acc[stream.stripe][2*stream_pair]) begin
        fail($sformatf("rebuild of tag %0d column %0d differs", stream.tag, 2 * stream_pair));
      end
      if (2 * stream_pair + 1 < stream.cols && dec.data[1] != m_acc[stream.stripe][2*stream_pair+1]) begin
        fail($sformatf("rebuild of tag %0d column %0d differs", stream.tag, 2 * stream_pair + 1));
      end
      n_rebuild_pairs++;
      stream_pair++;
      if (stream_pair > last_pair) begin
        stream_busy = 1'b0;
        n_rebuilds++;
        phase[stream.tag] = PHASE_DONE;
        end_due[stream.tag] = cycle + $urandom_range(1, 10);
        end_break[stream.tag] = 1'b0;
      end
    end
    if (rebuild_valid && rebuild_ready) begin
      rebuild_entry_t entry;
      entry.tag = rebuild.tag;
      entry.slot = rebuild.slot;
      entry.age = rebuild.age;
      entry.stripe = rebuild.stripe;
      entry.cols = m_cols[rebuild.stripe];
      rebuilds.push_back(entry);
      phase[rebuild.tag] = PHASE_STREAM;
      rebuild_taken = 1'b1;
    end

    // events that meet on one slot in this cycle
    for (int s = 0; s < STRIPES; s++) begin
      if (close_cmd[s] && m_state[s] != STRIPE_FREE &&
          ((reserve_now && int'(m_slot[reserve_tag]) == s) || (count_now && count_slot_now == s) ||
           (bind_valid && int'(bind_cmd.slot) == s))) begin
        n_meet_close++;
      end
      if (break_now[s] && count_now && count_slot_now == s) n_meet_break++;
    end

    // reference update for the coming edge
    if (bind_valid) begin
      m_bound[bind_cmd.tag] = 1'b1;
      m_role[bind_cmd.tag] = bind_cmd.role;
      m_slot[bind_cmd.tag] = bind_cmd.slot;
      m_die[bind_cmd.tag] = int'(bind_cmd.die);
      m_accepted[bind_cmd.tag] = 1'b0;
      m_live[bind_cmd.slot]++;
      if (bind_cmd.role == ROLE_TARGET) begin
        m_target[bind_cmd.slot] = 1'b1;
        m_target_tag[bind_cmd.slot] = bind_cmd.tag;
      end
    end
    if (end_valid && m_bound[end_cmd.tag]) begin
      stripe_slot_t s;
      s = m_slot[end_cmd.tag];
      m_live[s]--;
      if (end_cmd.break_slot) break_now[s] = 1'b1;
      if (m_target[s] && m_target_tag[s] == end_cmd.tag) free_now[s] = 1'b1;
      m_bound[end_cmd.tag] = 1'b0;
      m_accepted[end_cmd.tag] = 1'b0;
    end
    if (reserve_now) begin
      stripe_slot_t s;
      s = m_slot[reserve_tag];
      if (m_reserved[s] == 0) m_cols[s] = drain_cols;
      m_reserved[s]++;
      m_dies[s][m_die[reserve_tag]] = 1'b1;
      m_accepted[reserve_tag] = 1'b1;
    end
    if (count_now) begin
      m_accumulated[count_slot_now]++;
      if (count_failed_now) m_failed[count_slot_now]++;
      m_accepted[verdict.tag] = 1'b0;
    end
    for (int s = 0; s < STRIPES; s++) begin
      if (close_cmd[s] || free_now[s]) begin
        if (m_state[s] != STRIPE_FREE) n_frees++;
        m_state[s] = STRIPE_FREE;
      end else if (m_state[s] == STRIPE_OPEN && break_now[s]) begin
        m_state[s] = STRIPE_BROKEN;
      end else if (m_state[s] == STRIPE_OPEN && m_accumulated[s] == m_expected[s]) begin
        m_state[s] = STRIPE_READY;
        n_ready++;
      end
    end
    if (open_slot >= 0) begin
      m_state[open_slot] = STRIPE_OPEN;
      m_generation[open_slot]++;
      m_expected[open_slot] = int'(open_cmd.expected);
      m_reserved[open_slot] = 0;
      m_accumulated[open_slot] = 0;
      m_failed[open_slot] = 0;
      m_dies[open_slot] = '0;
      m_cols[open_slot] = 0;
      m_target[open_slot] = 1'b0;
      m_target_tag[open_slot] = '0;
      bind_count[open_slot] = 0;
      bind_dies[open_slot] = '0;
      for (int col = 0; col < COLS_MAX; col++) m_acc[open_slot][col] = '0;
    end
  endtask

  // checks of the outputs after each edge
  task automatic check_cycle();
    compare_status();
    if (check_valid != check_expected) begin
      fail($sformatf("member check valid %0d, expected %0d", check_valid, check_expected));
    end else if (check_valid && check != check_expect) begin
      fail($sformatf(
           "member check tag %0d error %0d, expected tag %0d error %0d",
           check.tag,
           check.stripe_error,
           check_expect.tag,
           check_expect.stripe_error
           ));
    end
    check_expected = 1'b0;
    if (assist_check.size() > 1) begin
      if (assist_check.pop_front()) begin
        line_t expected;
        expected = assist_expect.pop_front();
        if (assist_data != expected) fail("assisted read data differs");
      end
    end
  endtask

  // reset in mid-traffic, with an open in the first cycle after it
  task automatic reset_cycle();
    idle_inputs();
    rebuild_taken = 1'b0;
    rst_n = 1'b0;
    unconverged = '0;
    model_reset();
    n_resets++;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    compare_status();
    open_first = 1'b1;
  endtask

  // every request input low
  task automatic idle_inputs();
    open_valid = 1'b0;
    close_cmd = '0;
    bind_valid = 1'b0;
    end_valid = 1'b0;
    pair_valid = 1'b0;
    verdict_valid = 1'b0;
    verdict_ready = 1'b0;
    rebuild_valid = 1'b0;
    dec_ready = 1'b0;
    assist_valid = 1'b0;
  endtask

  // directed case: two members of one slot, the second passing both checks without converging
  task automatic directed_step();
    @(negedge clk);
    check_cycle();
    idle_inputs();
  endtask

  task automatic directed_member(tag_t tag, logic converged);
    int cols;
    int last_pair;
    cols = int'(SLOT_COLS[0]);
    last_pair = (cols + 1) / 2 - 1;

    // drain
    for (int p = 0; p <= last_pair; p++) begin
      pair_valid = 1'b1;
      pair.tag = tag;
      pair.slot = '0;
      pair.age = '0;
      pair.stripe.member = 1'b1;
      pair.stripe.crc_zero_page = 1'b0;
      pair.converged = converged;
      pair.pair = pair_t'(p);
      pair.cols_valid = {2 * p + 1 < cols, 1'b1};
      pair.last = (p == last_pair);
      pair.data[0] = random_line();
      pair.data[1] = random_line();
      if (p == 0) begin
        check_expected = 1'b1;
        check_expect.tag = tag;
        check_expect.stripe_error = 1'b0;
        if (m_reserved[0] == 0) m_cols[0] = cols;
        m_reserved[0]++;
        m_dies[0][m_die[tag]] = 1'b1;
        m_accepted[tag] = 1'b1;
      end
      m_acc[0][2*p] ^= pair.data[0];
      if (pair.cols_valid[1]) m_acc[0][2*p+1] ^= pair.data[1];
      directed_step();
    end
    unconverged[tag] = !converged;
    repeat (VERDICT_DELAY) directed_step();

    // verdict with both checks passed
    verdict_valid = 1'b1;
    verdict_ready = 1'b1;
    verdict.tag = tag;
    verdict.syndrome_ok = 1'b1;
    verdict.crc_ok = 1'b1;
    verdict.success = converged;
    verdict.out_slot = '0;
    m_accumulated[0]++;
    if (counts_failed(verdict, unconverged[tag])) m_failed[0]++;
    m_accepted[tag] = 1'b0;
    if (m_accumulated[0] == m_expected[0]) m_state[0] = STRIPE_READY;
    directed_step();
  endtask

  task automatic directed_unconverged();
    int errors_before;
    errors_before = errors;
    idle_inputs();

    // open slot 0 for two members
    open_valid = 1'b1;
    open_cmd.slot = '0;
    open_cmd.expected = STRIPE_COUNT_W'(2);
    m_state[0] = STRIPE_OPEN;
    m_generation[0]++;
    m_expected[0] = 2;
    for (int col = 0; col < COLS_MAX; col++) m_acc[0][col] = '0;
    directed_step();

    // bind the members on dies 0 and 1
    for (int t = 0; t < 2; t++) begin
      bind_valid = 1'b1;
      bind_cmd.tag = tag_t'(t);
      bind_cmd.slot = '0;
      bind_cmd.die = STRIPE_DIE_W'(t);
      bind_cmd.role = ROLE_MEMBER;
      m_bound[t] = 1'b1;
      m_role[t] = ROLE_MEMBER;
      m_slot[t] = '0;
      m_die[t] = t;
      m_accepted[t] = 1'b0;
      m_live[0]++;
      directed_step();
    end

    directed_member(tag_t'(0), 1'b1);
    directed_member(tag_t'(1), 1'b0);
    directed_step();
    if (m_state[0] != STRIPE_READY || m_failed[0] != 1) begin
      fail("directed case did not leave slot 0 ready with one failed member");
    end
    $display("tb_xor: directed unconverged member %s, failed count %0d",
             errors == errors_before ? "PASS" : "FAIL", slot_status[0].failed);
  endtask

  initial begin
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    directed_unconverged();
    reset_cycle();
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == RESET_CYCLE) reset_cycle();
      drive_cycle();
      @(negedge clk);
      check_cycle();
    end
    $display("tb_xor: %0d accepted, %0d rejected, %0d broke a slot, %0d counted, %0d ready",
             n_accept, n_reject, n_break, n_counted, n_ready);
    $display(
        "tb_xor: rejected %0d stale, %0d with the slot not open, %0d past N, %0d on a die taken",
        n_stale, n_not_open, n_full, n_die_taken);
    $display("tb_xor: %0d rebuilds of %0d pairs, %0d assisted reads, %0d frees, %0d resets",
             n_rebuilds, n_rebuild_pairs, n_assist, n_frees, n_resets);
    $display("tb_xor: %0d closes met a check, count or bind of their slot, %0d breaks met a count",
             n_meet_close, n_meet_break);
    $display("tb_xor: %0d counted with both checks passed but not converged", n_unconverged_pass);
    if (n_rebuilds == 0 || n_assist == 0 || n_break == 0 || n_reject == 0 || n_ready == 0 ||
        n_unconverged_pass == 0) begin
      fail("a part of the unit was never exercised");
    end
    if (errors != 0) $display("tb_xor FAIL, %0d errors", errors);
    else $display("tb_xor PASS");
    $finish;
  end

endmodule
