module ugr_intake_tb
  import ugr_pkg::*;
;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned ADMIT_DELAY = 2;
  localparam int unsigned POOL_SEGS = 70;
  localparam int unsigned TARGET_WAIT_MAX = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // reset is asserted by an edge so that every flop leaves its random initial value
  initial #1 rst_n = 1'b0;

  logic top_init_done = 1'b0;
  logic [NUM_CHANS-1:0] req_valid = '0;
  logic [NUM_CHANS-1:0] req_ready;
  req_t [NUM_CHANS-1:0] req_data = '0;
  chan_cmd_t regs_intake_chan_cmd = '0;
  epoch_t regs_epoch_active = '0;
  logic regs_epoch_valid = 1'b0;
  code_cfg_vec_t code_slot_cfg = '0;
  logic intake_regs_admit_valid;
  slot_t intake_regs_admit_slot;
  chan_state_vec_t intake_regs_chan_state;
  logic intake_regs_dup_tag;
  logic [SEG_COUNT_W-1:0] sbuf_intake_free_segs = '0;
  logic intake_sbuf_reserve_valid;
  sbuf_reserve_t intake_sbuf_reserve;
  logic intake_seq_admit_valid;
  job_t intake_seq_admit_job;
  logic [NUM_CHANS-1:0] intake_seq_flush;
  tag_vec_t intake_abort_vec;
  tag_vec_t out_intake_tag_free = '0;
  stripe_status_vec_t xor_slot_status = '0;
  logic intake_xor_bind_valid;
  stripe_bind_t intake_xor_bind;
  logic [STRIPES-1:0] intake_regs_stripe_held;

  ugr_intake u_dut (.*);

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ugr_intake_tb: ERROR at %0t: %s", $time, what);
      if ($test$plusargs("stop_on_error")) begin
        $display("FAIL stopped at the first error");
        $finish;
      end
    end
  endtask

  // model of the tag table and the channel queues
  typedef struct {
    tag_t        tag;
    int unsigned cycle;
  } waiting_t;

  bit inflight[NUM_TAGS];
  bit admitted[NUM_TAGS];
  bit aborted[NUM_TAGS];
  bit inserted_last[NUM_TAGS];
  bit reserved[NUM_TAGS];
  chan_t tag_chan[NUM_TAGS];
  req_t tag_req[NUM_TAGS];
  int unsigned tag_segs[NUM_TAGS];
  waiting_t queue[NUM_CHANS][$];
  waiting_t order[$];
  int unsigned normal_stall = 0;
  int unsigned free_seen = 0;
  logic [1:0] normal_history = '0;

  typedef struct {
    bit          valid;
    tag_t        tag;
    chan_t       chan;
    bit          aborted;
    bit          refused;
    bit          rebuild;
    epoch_t      epoch;
    int unsigned segs;
  } decision_t;

  decision_t pending = '{
      valid: 1'b0,
      tag: '0,
      chan: '0,
      aborted: 1'b0,
      refused: 1'b0,
      rebuild: 1'b0,
      epoch: '0,
      segs: 0
  };

  // model of the stripe slots as ugr_xor shows them, one cycle after each event
  typedef enum int {
    TARGET_NONE,
    TARGET_REFUSED,
    TARGET_RECORDED
  } target_kind_e;

  stripe_state_e slot_state[STRIPES];
  logic [STRIPE_GEN_W-1:0] slot_generation[STRIPES];
  bit slot_target[STRIPES];
  bit slot_expect_target[STRIPES];
  int unsigned slot_failed[STRIPES];
  int unsigned slot_live[STRIPES];
  bit bound[NUM_TAGS];
  stripe_slot_t bound_slot[NUM_TAGS];
  target_kind_e target_kind[NUM_TAGS];
  bit target_released[NUM_TAGS];
  stripe_state_e target_release_state[NUM_TAGS];
  int unsigned target_release_failed[NUM_TAGS];
  int unsigned target_release_cycle[NUM_TAGS];
  bit bind_expected = 1'b0;
  stripe_bind_t bind_expected_data = '0;
  int unsigned last_apb_cycle = 0;

  int unsigned binds = 0;
  int unsigned stale = 0;
  int unsigned second_targets = 0;
  int unsigned recorded_targets = 0;
  int unsigned passed_while_waiting = 0;
  int unsigned refused_broken = 0;
  int unsigned refused_closed = 0;
  int unsigned rebuilds = 0;
  int unsigned plane_targets = 0;
  int unsigned aborted_targets = 0;
  bit enabled[NUM_CHANS];
  bit quiescing[NUM_CHANS];
  bit aborting[NUM_CHANS];
  bit accepted_last[NUM_CHANS];
  chan_t rr_last = '0;
  bit dup_expected = 1'b0;
  logic [NUM_CHANS-1:0] flush_expected = '0;
  int unsigned free_segs = POOL_SEGS;

  int unsigned accepts = 0;
  int unsigned dups = 0;
  int unsigned admits = 0;
  int unsigned aborted_admits = 0;
  int unsigned frees = 0;

  function automatic int unsigned need_of(input slot_t slot);
    return (int'(code_slot_cfg[slot].cols) + SEG_LINES - 1) / SEG_LINES;
  endfunction

  // binding at acceptance, from the slots as shown in the acceptance cycle
  task automatic accept_stripe(input tag_t tag, input chan_t chan, input req_t req,
                               input int unsigned cycle);
    automatic stripe_t stripe = req.stripe;
    automatic stripe_status_t view = xor_slot_status[stripe.slot];
    automatic
    bit
    is_bound = (stripe.role != ROLE_NONE) && (view.state != STRIPE_FREE) &&
        (view.generation == stripe.generation);
    if (stripe.role != ROLE_NONE && !is_bound) stale++;
    if (stripe.role == ROLE_TARGET) begin
      if (is_bound && !slot_expect_target[stripe.slot]) begin
        target_kind[tag] = TARGET_RECORDED;
        slot_expect_target[stripe.slot] = 1'b1;
        recorded_targets++;
        if (view.state != STRIPE_OPEN) begin
          target_released[tag] = 1'b1;
          target_release_state[tag] = view.state;
          target_release_failed[tag] = slot_failed[stripe.slot];
          target_release_cycle[tag] = cycle;
        end
      end else begin
        target_kind[tag] = TARGET_REFUSED;
        if (is_bound) second_targets++;
        is_bound = 1'b0;
      end
    end
    if (is_bound) begin
      bind_expected = 1'b1;
      bind_expected_data = '{
          tag: tag,
          role: stripe.role,
          slot: stripe.slot,
          die: {chan, req.die}
      };
      binds++;
    end
  endtask

  // firmware opens and closes slots at most every second cycle, as APB accesses do, and ugr_xor
  // makes an open slot ready or broken
  task automatic stripe_events(input int unsigned cycle);
    automatic int slot = $urandom_range(0, STRIPES - 1);
    automatic bit waiting = 1'b0;
    automatic bit apb_free = cycle >= last_apb_cycle + 2;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (inflight[tag] && !admitted[tag] && target_kind[tag] == TARGET_RECORDED && request_slot(
              tag
          ) == stripe_slot_t'(slot)) begin
        waiting = 1'b1;
      end
    end
    if ($urandom_range(0, 99) >= 3) return;
    case (slot_state[slot])
      STRIPE_FREE: begin
        if (apb_free && slot_live[slot] == 0) begin
          slot_state[slot] = STRIPE_OPEN;
          slot_generation[slot] = slot_generation[slot] + 1'b1;
          slot_target[slot] = 1'b0;
          slot_expect_target[slot] = 1'b0;
          slot_failed[slot] = 0;
          last_apb_cycle = cycle;
        end
      end
      STRIPE_OPEN: begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: begin
            slot_state[slot]  = STRIPE_READY;
            slot_failed[slot] = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(1, 3);
          end
          4, 5: slot_state[slot] = STRIPE_BROKEN;
          6: begin
            if (apb_free) begin
              slot_state[slot] = STRIPE_FREE;
              last_apb_cycle   = cycle;
            end
          end
          default: ;
        endcase
      end
      default: begin
        // a ready or broken slot is closed only once its target has left its wait
        if (apb_free && !waiting && $urandom_range(0, 3) == 0) begin
          slot_state[slot] = STRIPE_FREE;
          last_apb_cycle   = cycle;
        end
      end
    endcase
  endtask

  function automatic stripe_slot_t request_slot(input int tag);
    return tag_req[tag].stripe.slot;
  endfunction

  // a recorded target is released by the first state other than open that its slot shows
  task automatic release_targets(input int unsigned cycle);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      automatic stripe_slot_t slot = request_slot(tag);
      if (inflight[tag] && !admitted[tag] && target_kind[tag] == TARGET_RECORDED &&
          !target_released[tag] && slot_state[slot] != STRIPE_OPEN) begin
        target_released[tag] = 1'b1;
        target_release_state[tag] = slot_state[slot];
        target_release_failed[tag] = slot_failed[slot];
        target_release_cycle[tag] = cycle + 1;
      end
    end
  endtask

  function automatic req_t random_req();
    req_t req;
    req.tag = tag_t'($urandom_range(0, NUM_TAGS - 1));
    req.die = 3'($urandom());
    req.plane = 2'($urandom());
    req.block = 12'($urandom());
    req.page = 12'($urandom());
    req.ptype = 2'($urandom());
    req.bucket = 3'($urandom());
    req.stripe.slot = stripe_slot_t'($urandom());
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2: req.stripe.role = ROLE_MEMBER;
      3, 4: req.stripe.role = ROLE_PARITY;
      5, 6, 7, 8: req.stripe.role = ROLE_TARGET;
      default: req.stripe.role = ROLE_NONE;
    endcase
    req.stripe.generation = ($urandom_range(0, 3) != 0) ? slot_generation[req.stripe.slot] :
        STRIPE_GEN_W'($urandom());
    return req;
  endfunction

  // Requests presented for the next opening of a slot, seen in the cycle after. The interface
  // chapter refuses a STRIPE_OPEN whose access cycle follows such a request, whatever the port's
  // state and whether or not the request is accepted. A request at a disabled port stays until
  // the port is enabled and takes it.
  function automatic req_t stripe_req(input stripe_role_e role, input int slot,
                                      input int generation);
    req_t req = random_req();
    req.stripe = '{
        role: role,
        slot: stripe_slot_t'(slot),
        generation: STRIPE_GEN_W'(generation)
    };
    return req;
  endfunction

  task automatic held_drive(input logic [NUM_CHANS-1:0] valid, input req_t requests[NUM_CHANS],
                            input logic [NUM_CHANS-1:0] enable, input logic [NUM_CHANS-1:0] quiesce,
                            input logic [NUM_CHANS-1:0] ready, input string what);
    @(negedge clk);
    req_valid = valid;
    for (int chan = 0; chan < NUM_CHANS; chan++) req_data[chan] = requests[chan];
    regs_intake_chan_cmd = '0;
    regs_intake_chan_cmd.enable = enable;
    regs_intake_chan_cmd.quiesce = quiesce;
    #1;
    check(req_ready == ready, $sformatf("ready %b, expected %b (%s)", req_ready, ready, what));
  endtask

  task automatic held_step(input logic [NUM_CHANS-1:0] valid, input req_t requests[NUM_CHANS],
                           input logic [NUM_CHANS-1:0] enable, input logic [NUM_CHANS-1:0] quiesce,
                           input logic [NUM_CHANS-1:0] ready, input logic [STRIPES-1:0] expected,
                           input string what);
    held_drive(valid, requests, enable, quiesce, ready, what);
    check(intake_regs_stripe_held == expected, $sformatf(
          "held slots %b, expected %b (%s)", intake_regs_stripe_held, expected, what));
  endtask

  task automatic held_slots(input int generation[STRIPES], input stripe_state_e state[STRIPES]);
    for (int slot = 0; slot < STRIPES; slot++) begin
      xor_slot_status[slot] = '0;
      xor_slot_status[slot].state = state[slot];
      xor_slot_status[slot].generation = STRIPE_GEN_W'(generation[slot]);
    end
  endtask

  task automatic test_stripe_held();
    req_t r[NUM_CHANS];
    int generation[STRIPES] = '{5, 15, 0, 9};
    stripe_state_e state[STRIPES] = '{STRIPE_FREE, STRIPE_FREE, STRIPE_FREE, STRIPE_OPEN};

    // from reset, with every port disabled and no epoch
    @(negedge clk);
    req_valid = '0;
    regs_intake_chan_cmd = '0;
    out_intake_tag_free = '0;
    regs_epoch_valid = 1'b0;
    rst_n = 1'b0;
    held_slots(generation, state);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    foreach (r[chan]) r[chan] = random_req();
    held_step('0, r, '0, '0, '0, '0, "idle");
    held_step('0, r, '0, '0, '0, '0, "idle");

    // slot 0 is at generation 5, so its next opening is 6
    r[0] = stripe_req(ROLE_MEMBER, 0, 6);
    held_step(4'b0001, r, '0, '0, '0, 4'b0000, "member presented in this cycle only");
    held_step(4'b0001, r, '0, '0, '0, 4'b0001, "member held at a disabled port");
    held_step(4'b0001, r, 4'b0001, '0, '0, 4'b0001, "member held, port enabled");
    held_step(4'b0001, r, '0, '0, 4'b0001, 4'b0001, "member held and accepted");
    held_step(4'b0000, r, '0, '0, '0, 4'b0001, "member accepted in the cycle before");
    held_step(4'b0000, r, '0, '0, '0, 4'b0000, "member presented two cycles before only");

    r[0] = stripe_req(ROLE_TARGET, 0, 6);
    held_step(4'b0001, r, '0, '0, 4'b0001, 4'b0000, "target presented and accepted in this cycle");
    held_step(4'b0000, r, '0, '0, '0, 4'b0001, "target accepted in the cycle before");
    held_step(4'b0000, r, '0, '0, '0, 4'b0000, "target presented two cycles before only");

    // another slot, the present and the second next generation, and role NONE
    r[0] = stripe_req(ROLE_MEMBER, 1, 6);
    r[1] = stripe_req(ROLE_PARITY, 0, 5);
    r[2] = stripe_req(ROLE_MEMBER, 0, 7);
    r[3] = stripe_req(ROLE_NONE, 0, 6);
    held_step(4'b1111, r, '0, '0, 4'b0001, 4'b0000, "other slot, generations and role NONE");
    held_step(4'b1110, r, '0, '0, '0, 4'b0000, "the same in the cycle before");
    held_step(4'b1110, r, '0, '0, '0, 4'b0000, "the same held");

    // Slot 0 opens generation 6, so the held member of 7 names its next opening. No access cycle
    // can follow the access cycle of the open directly, so the cycle after the change is free.
    generation[0] = 6;
    held_slots(generation, state);
    held_drive(4'b1110, r, '0, '0, '0, "slot 0 reopened");
    held_step(4'b1110, r, '0, '0, '0, 4'b0001, "held member names the next opening");

    // ports 1 to 3 take their requests in turn, then are disabled again
    held_step(4'b1110, r, 4'b1110, '0, '0, 4'b0001, "held, ports enabled");
    held_step(4'b1110, r, '0, '0, 4'b0010, 4'b0001, "parity accepted");
    held_step(4'b1100, r, '0, '0, 4'b0100, 4'b0001, "member of 7 accepted");
    held_step(4'b1000, r, '0, '0, 4'b1000, 4'b0001, "role NONE accepted");
    held_step(4'b0000, r, '0, 4'b1110, '0, 4'b0000, "ports quiesced");

    // slot 1 wraps from 15 to 0, and slot 3 counts although it is open
    r[0] = stripe_req(ROLE_NONE, 2, 1);
    r[1] = stripe_req(ROLE_MEMBER, 1, 0);
    r[2] = stripe_req(ROLE_TARGET, 3, 10);
    r[3] = stripe_req(ROLE_PARITY, 2, 1);
    held_step(4'b1110, r, '0, '0, '0, 4'b0000, "three slots named in this cycle");
    held_step(4'b1110, r, '0, '0, '0, 4'b1110, "three slots named and held");
    held_step(4'b1111, r, '0, '0, 4'b0001, 4'b1110, "role NONE for slot 2 accepted");
    held_step(4'b1110, r, 4'b1110, '0, '0, 4'b1110, "three slots held, ports enabled");
    held_step(4'b1110, r, '0, '0, 4'b0010, 4'b1110, "slot 1 member accepted");
    held_step(4'b1100, r, '0, '0, 4'b0100, 4'b1110, "slot 3 target accepted");
    held_step(4'b1000, r, '0, '0, 4'b1000, 4'b1100, "slot 2 parity accepted");
    held_step(4'b0000, r, '0, '0, '0, 4'b0100, "slot 2 parity accepted in the cycle before");
    held_step(4'b0000, r, '0, '0, '0, 4'b0000, "idle again");
  endtask

  initial begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      code_slot_cfg[slot].cols = COL_W'(ROWS_MIN + INFO_COLS + $urandom_range(0, 4));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    top_init_done = 1'b1;
  end

  initial begin
    automatic int unsigned cycle = 0;
    automatic logic [NUM_CHANS-1:0] accepted = '0;
    automatic logic [NUM_CHANS-1:0] presented_valid = '0;
    automatic req_t [NUM_CHANS-1:0] presented_data = '0;
    automatic logic [STRIPE_GEN_W-1:0] presented_generation[STRIPES] = '{default: '0};
    automatic int unsigned held_checks = 0;

    wait (rst_n);
    repeat (2) @(negedge clk);
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;

      // inputs of this cycle
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (accepted[chan] || !req_valid[chan]) begin
          req_valid[chan] = ($urandom_range(0, 99) < 20);
          req_data[chan]  = random_req();
        end
      end
      regs_intake_chan_cmd = '0;
      if ($urandom_range(0, 99) < 3) begin
        automatic int chan = $urandom_range(0, NUM_CHANS - 1);
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4: regs_intake_chan_cmd.enable[chan] = 1'b1;
          5, 6: regs_intake_chan_cmd.quiesce[chan] = 1'b1;
          7, 8: regs_intake_chan_cmd.abort_jobs[chan] = 1'b1;
          // half of the flushes name every channel at once, as a write of 0xF to CHAN_FLUSH does
          default:
          regs_intake_chan_cmd.flush = ($urandom_range(0, 1) != 0) ? '1 : NUM_CHANS'(1 << chan);
        endcase
      end
      if (cycle == 40) regs_epoch_valid = 1'b1;
      if ($urandom_range(0, 999) < 2) begin
        regs_epoch_active.slot   = slot_t'((32'(regs_epoch_active.slot) + 1) % NUM_SLOTS);
        regs_epoch_active.number = regs_epoch_active.number + 1'b1;
      end
      out_intake_tag_free = '0;
      for (int tries = 0; tries < 3; tries++) begin
        automatic int tag = $urandom_range(0, NUM_TAGS - 1);
        if (admitted[tag] && ($urandom_range(0, 99) < 25)) out_intake_tag_free[tag] = 1'b1;
      end
      sbuf_intake_free_segs = SEG_COUNT_W'(free_segs);
      for (int slot = 0; slot < STRIPES; slot++) begin
        xor_slot_status[slot] = '{
            state: slot_state[slot],
            target: slot_target[slot],
            binding: 1'b0,
            generation: slot_generation[slot],
            expected: STRIPE_COUNT_W'(3),
            accumulated: '0,
            failed: STRIPE_COUNT_W'(slot_failed[slot]),
            cols: code_slot_cfg[0].cols,
            live: STRIPE_LIVE_W'(slot_live[slot])
        };
      end
      #1;

      // acceptance: the first candidate after the last port taken
      begin
        logic [NUM_CHANS-1:0] accepting;
        automatic int expected_chan = -1;
        for (int chan = 0; chan < NUM_CHANS; chan++) begin
          accepting[chan] = top_init_done && enabled[chan] &&
              !regs_intake_chan_cmd.quiesce[chan] && !regs_intake_chan_cmd.abort_jobs[chan];
        end
        for (int step = 1; step <= NUM_CHANS; step++) begin
          automatic int chan = (int'(rr_last) + step) % NUM_CHANS;
          if (expected_chan < 0 && req_valid[chan] && accepting[chan]) expected_chan = chan;
        end
        accepted = req_valid & req_ready;
        check(accepted == (expected_chan < 0 ? '0 : (4'b1 << expected_chan)), $sformatf(
              "acceptance %b, expected port %0d", accepted, expected_chan));
        check((req_ready & ~req_valid) == '0, "ready without valid");
      end

      // A request of the last cycle for the next opening of its slot is seen now. The check is
      // made where an open could have its access cycle, that is with the generation unchanged.
      for (int slot = 0; slot < STRIPES; slot++) begin
        automatic bit named = 1'b0;
        automatic logic [STRIPE_GEN_W-1:0] next = xor_slot_status[slot].generation + 1'b1;
        for (int chan = 0; chan < NUM_CHANS; chan++) begin
          if (presented_valid[chan] && presented_data[chan].stripe.role != ROLE_NONE &&
              presented_data[chan].stripe.slot == stripe_slot_t'(slot) &&
              presented_data[chan].stripe.generation == next) begin
            named = 1'b1;
          end
        end
        if (presented_generation[slot] == xor_slot_status[slot].generation) begin
          check(intake_regs_stripe_held[slot] == named, $sformatf("held bit of slot %0d", slot));
          if (named) held_checks++;
        end
      end
      presented_valid = req_valid;
      presented_data  = req_data;
      for (int slot = 0; slot < STRIPES; slot++) begin
        presented_generation[slot] = xor_slot_status[slot].generation;
      end

      check(intake_regs_dup_tag == dup_expected, "dup report");
      check(intake_xor_bind_valid == bind_expected, "bind pulse");
      if (intake_xor_bind_valid && bind_expected) begin
        check(intake_xor_bind == bind_expected_data, $sformatf(
              "bind of tag %0d, expected tag %0d", intake_xor_bind.tag, bind_expected_data.tag));
      end
      check(intake_seq_flush == flush_expected, "flush pass-through");
      // a tag inserted in the last cycle is not in the table yet and shows its abort a cycle later
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        automatic bit in_table = inflight[tag] && !inserted_last[tag];
        automatic bit abort_now = in_table && regs_intake_chan_cmd.abort_jobs[tag_chan[tag]];
        check(intake_abort_vec[tag] == (aborted[tag] || abort_now), $sformatf(
              "abort bit of tag %0d", tag));
      end
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        automatic bit busy = accepted_last[chan];
        for (int tag = 0; tag < NUM_TAGS; tag++) begin
          if (inflight[tag] && tag_chan[tag] == chan_t'(chan)) busy = 1'b1;
        end
        check(intake_regs_chan_state[chan].idle == !busy, $sformatf("idle of channel %0d", chan));
        check(
            intake_regs_chan_state[chan].enabled == enabled[chan] &&
                  intake_regs_chan_state[chan].quiescing == quiescing[chan] &&
                  intake_regs_chan_state[chan].aborting == aborting[chan],
            $sformatf("state of channel %0d", chan));
      end

      // admission outputs carry the decision of the previous cycle
      check(intake_seq_admit_valid == pending.valid, "admission output without its decision");
      if (intake_seq_admit_valid && pending.valid) begin
        check(
            intake_seq_admit_job.req == tag_req[pending.tag] &&
                  intake_seq_admit_job.chan == pending.chan,
            $sformatf(
            "admitted tag %0d channel %0d, expected tag %0d channel %0d",
            intake_seq_admit_job.req.tag,
            intake_seq_admit_job.chan,
            pending.tag,
            pending.chan
            ));
        check(intake_seq_admit_job.aborted == pending.aborted, "aborted flag of the admission");
        check(intake_seq_admit_job.stripe_refused == pending.refused, $sformatf(
              "stripe_refused of tag %0d", pending.tag));
        check(intake_seq_admit_job.rebuild == pending.rebuild, $sformatf(
              "rebuild of tag %0d", pending.tag));
        // the epoch and plane size are those of the output cycle, when the live count is taken
        pending.epoch = regs_epoch_active;
        pending.segs  = need_of(regs_epoch_active.slot);
        check(intake_seq_admit_job.epoch == pending.epoch, "captured epoch");
        check(
            intake_regs_admit_valid == !(pending.aborted || pending.refused) &&
                  intake_sbuf_reserve_valid == !(pending.aborted || pending.refused ||
                                                 pending.rebuild),
            "live count and reservation of the admission");
        check(intake_regs_admit_slot == pending.epoch.slot, "live count slot");
        if (!(pending.aborted || pending.refused || pending.rebuild)) begin
          check(
              intake_sbuf_reserve.tag == pending.tag &&
                    32'(intake_sbuf_reserve.segs) == pending.segs,
              "reservation");
          free_segs -= pending.segs;
          reserved[pending.tag] = 1'b1;
          tag_segs[pending.tag] = pending.segs;
        end
      end else begin
        check(!intake_regs_admit_valid && !intake_sbuf_reserve_valid, "stray live count");
      end

      // decision of this cycle: aborted heads at once, lowest channel first; normal jobs oldest
      // first, each within a bounded number of cycles once it may go
      begin
        automatic int best = -1;
        automatic int unsigned need = need_of(regs_epoch_active.slot);
        automatic bit room = regs_epoch_valid && (free_seen >= need) && (normal_history == '0);
        automatic bit normal_ready;
        automatic bit decided = u_dut.admit;
        automatic bit stripe_taken = u_dut.exit_take;
        automatic bit plane_taken = 1'b0;
        automatic bit waiting_target = 1'b0;
        for (int tag = 0; tag < NUM_TAGS; tag++) begin
          if (inflight[tag] && !admitted[tag] && target_kind[tag] == TARGET_RECORDED) begin
            waiting_target = 1'b1;
          end
        end
        for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
          if (queue[chan].size() != 0 && queue[chan][0].cycle + ADMIT_DELAY <= cycle &&
              aborted[queue[chan][0].tag]) begin
            best = chan;
          end
        end
        normal_ready = (best < 0) && room && (order.size() != 0) &&
            (order[0].cycle + ADMIT_DELAY <= cycle);
        pending.refused = 1'b0;
        pending.rebuild = 1'b0;
        if (best >= 0) begin
          check(decided && !stripe_taken, $sformatf("aborted head of channel %0d not admitted", best
                ));
          stripe_taken = 1'b0;
        end else if (decided && stripe_taken) begin
          // a target or refused job leaves: its outcome comes from the slot as it was released
          automatic tag_t tag = u_dut.exit_tag_q;
          automatic
          bit
          leaving = inflight[tag] && !admitted[tag] && !inserted_last[tag] &&
              (target_kind[tag] == TARGET_REFUSED || aborted[tag] || target_released[tag]);
          check(leaving, $sformatf("stripe job of tag %0d leaves before it may", tag));
          pending.tag = tag;
          pending.chan = tag_chan[tag];
          pending.aborted = aborted[tag];
          if (!aborted[tag]) begin
            if (target_kind[tag] == TARGET_REFUSED ||
                target_release_state[tag] != STRIPE_READY) begin
              pending.refused = 1'b1;
            end else if (target_release_failed[tag] == 0) begin
              pending.rebuild = 1'b1;
              check(regs_epoch_valid, "rebuild admitted without an epoch");
            end else begin
              plane_taken = 1'b1;
              check(room, "target admitted with a plane but no room");
            end
          end
          if (target_kind[tag] == TARGET_RECORDED) begin
            if (aborted[tag]) aborted_targets++;
            else if (pending.refused && target_release_state[tag] == STRIPE_BROKEN)
              refused_broken++;
            else if (pending.refused) refused_closed++;
            else if (pending.rebuild) rebuilds++;
            else plane_targets++;
          end
        end else if (decided) begin
          check(normal_ready, "admission of a job that may not go");
          if (normal_ready) best = int'(tag_chan[order[0].tag]);
          if (waiting_target) passed_while_waiting++;
        end
        if (normal_ready && !decided) begin
          normal_stall++;
          check(normal_stall <= NUM_TAGS + 2, "normal admission stalled");
        end else begin
          normal_stall = 0;
        end
        pending.valid = decided && (best >= 0 || stripe_taken);
        normal_history = {
          normal_history[0], (decided && !stripe_taken && normal_ready) || plane_taken
        };
        free_seen = int'(sbuf_intake_free_segs);
        if (pending.valid && stripe_taken) begin
          pending.epoch = regs_epoch_active;
          pending.segs  = need;
          if (pending.aborted) aborted_admits++;
          admitted[pending.tag] = 1'b1;
          admits++;
        end else if (pending.valid) begin
          pending.tag = queue[best][0].tag;
          pending.chan = chan_t'(best);
          pending.aborted = aborted[pending.tag];
          pending.epoch = regs_epoch_active;
          pending.segs = need;
          if (normal_ready) order.pop_front();
          if (pending.aborted) aborted_admits++;
          admitted[pending.tag] = 1'b1;
          queue[best].pop_front();
          admits++;
        end
      end

      // a target whose slot has been released leaves in bounded time, unless it needs room
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (inflight[tag] && !admitted[tag] && target_kind[tag] == TARGET_RECORDED &&
            target_released[tag] && !(target_release_state[tag] == STRIPE_READY &&
                                      target_release_failed[tag] != 0)) begin
          check(cycle - target_release_cycle[tag] <= TARGET_WAIT_MAX, $sformatf(
                "released target of tag %0d still waits", tag));
        end
      end

      // model update at the coming edge: dup lookup sees the tags freed in this cycle
      dup_expected  = 1'b0;
      bind_expected = 1'b0;
      for (int chan = 0; chan < NUM_CHANS; chan++) accepted_last[chan] = accepted[chan];
      for (int tag = 0; tag < NUM_TAGS; tag++) inserted_last[tag] = 1'b0;
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (accepted[chan]) begin
          automatic tag_t tag = req_data[chan].tag;
          accepts++;
          rr_last = chan_t'(chan);
          if (inflight[tag]) begin
            dup_expected = 1'b1;
            dups++;
          end else begin
            inflight[tag] = 1'b1;
            tag_chan[tag] = chan_t'(chan);
            tag_req[tag] = req_data[chan];
            inserted_last[tag] = 1'b1;
            target_kind[tag] = TARGET_NONE;
            target_released[tag] = 1'b0;
            accept_stripe(tag, chan_t'(chan), req_data[chan], cycle);
            if (target_kind[tag] == TARGET_NONE) begin
              queue[chan].push_back('{tag: tag, cycle: cycle});
              order.push_back('{tag: tag, cycle: cycle});
            end
          end
        end
      end
      stripe_events(cycle);
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) begin
          frees++;
          if (bound[tag]) begin
            slot_live[bound_slot[tag]]--;
            if (target_kind[tag] == TARGET_RECORDED) slot_state[bound_slot[tag]] = STRIPE_FREE;
          end
          bound[tag] = 1'b0;
          target_kind[tag] = TARGET_NONE;
          if (reserved[tag]) free_segs += tag_segs[tag];
          inflight[tag] = 1'b0;
          admitted[tag] = 1'b0;
          aborted[tag]  = 1'b0;
          reserved[tag] = 1'b0;
        end
      end
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (inflight[tag] && regs_intake_chan_cmd.abort_jobs[tag_chan[tag]]) aborted[tag] = 1'b1;
      end
      for (int index = order.size() - 1; index >= 0; index--) begin
        if (regs_intake_chan_cmd.abort_jobs[tag_chan[order[index].tag]]) order.delete(index);
      end
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (regs_intake_chan_cmd.enable[chan]) begin
          enabled[chan]   = 1'b1;
          quiescing[chan] = 1'b0;
          aborting[chan]  = 1'b0;
        end else if (regs_intake_chan_cmd.abort_jobs[chan]) begin
          enabled[chan]   = 1'b0;
          quiescing[chan] = 1'b1;
          aborting[chan]  = 1'b1;
        end else if (regs_intake_chan_cmd.quiesce[chan]) begin
          enabled[chan]   = 1'b0;
          quiescing[chan] = 1'b1;
        end
      end
      flush_expected = regs_intake_chan_cmd.flush;
      if (intake_xor_bind_valid) begin
        bound[intake_xor_bind.tag] = 1'b1;
        bound_slot[intake_xor_bind.tag] = intake_xor_bind.slot;
        slot_live[intake_xor_bind.slot]++;
        if (intake_xor_bind.role == ROLE_TARGET) slot_target[intake_xor_bind.slot] = 1'b1;
      end
      release_targets(cycle);
    end

    check(
        binds > 100 && stale > 50 && second_targets > 10 && recorded_targets > 30 &&
              passed_while_waiting > 100 && rebuilds > 3 && plane_targets > 3 &&
              aborted_targets > 0 && refused_broken > 0 &&
              refused_closed > 0,
        $sformatf(
        "too few stripe cases: %0d binds, %0d stale, %0d second targets, %0d recorded, %0d %s",
        binds,
        stale,
        second_targets,
        recorded_targets,
        passed_while_waiting,
        $sformatf(
            "passed, %0d rebuilds, %0d with a plane, %0d aborted, %0d broken, %0d closed",
            rebuilds,
            plane_targets,
            aborted_targets,
            refused_broken,
            refused_closed
        )
        ));
    check(held_checks > 20, $sformatf("%0d cycles with a slot held", held_checks));
    check(accepts > 1000 && dups > 50 && admits > 500 && aborted_admits > 10 && frees > 300,
          $sformatf(
          "too little traffic: %0d accepted, %0d dups, %0d admitted, %0d aborted, %0d freed",
          accepts,
          dups,
          admits,
          aborted_admits,
          frees
          ));
    test_stripe_held();
    if (errors != 0) begin
      $display("ugr_intake_tb: %0d of %0d checks failed", errors, checks);
      $fatal(1, "ugr_intake_tb FAIL");
    end
    $display("ugr_intake_tb PASS, %0d checks, %0d accepted, %0d dups, %0d admitted, %0d aborted",
             checks, accepts, dups, admits, aborted_admits);
    $display("ugr_intake_tb stripes: %0d binds, %0d stale, %0d second targets, %0d recorded, %s",
             binds, stale, second_targets, recorded_targets,
             $sformatf("%0d rebuilds, %0d with a plane, %0d aborted, %0d broken, %0d closed",
                       rebuilds, plane_targets, aborted_targets, refused_broken, refused_closed));
    $display("ugr_intake_tb held slots: %0d slot cycles named by a request of the last cycle",
             held_checks);
    $finish;
  end

endmodule
