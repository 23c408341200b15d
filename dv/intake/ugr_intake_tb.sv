module ugr_intake_tb
  import ugr_pkg::*;
;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned ADMIT_DELAY = 2;
  localparam int unsigned POOL_SEGS = 70;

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

  ugr_intake u_dut (.*);

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ugr_intake_tb: ERROR at %0t: %s", $time, what);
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
    epoch_t      epoch;
    int unsigned segs;
  } decision_t;

  decision_t pending = '{valid: 1'b0, tag: '0, chan: '0, aborted: 1'b0, epoch: '0, segs: 0};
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

  function automatic req_t random_req();
    req_t req;
    req.tag = tag_t'($urandom_range(0, NUM_TAGS - 1));
    req.die = 3'($urandom());
    req.plane = 2'($urandom());
    req.block = 12'($urandom());
    req.page = 12'($urandom());
    req.ptype = 2'($urandom());
    req.bucket = 3'($urandom());
    return req;
  endfunction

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

      check(intake_regs_dup_tag == dup_expected, "dup report");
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
        // the epoch and plane size are those of the output cycle, when the live count is taken
        pending.epoch = regs_epoch_active;
        pending.segs  = need_of(regs_epoch_active.slot);
        check(intake_seq_admit_job.epoch == pending.epoch, "captured epoch");
        check(
            intake_regs_admit_valid == !pending.aborted &&
                  intake_sbuf_reserve_valid == !pending.aborted,
            "live count and reservation of the admission");
        check(intake_regs_admit_slot == pending.epoch.slot, "live count slot");
        if (!pending.aborted) begin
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
        for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
          if (queue[chan].size() != 0 && queue[chan][0].cycle + ADMIT_DELAY <= cycle &&
              aborted[queue[chan][0].tag]) begin
            best = chan;
          end
        end
        normal_ready = (best < 0) && room && (order.size() != 0) &&
            (order[0].cycle + ADMIT_DELAY <= cycle);
        if (best >= 0) begin
          check(decided, $sformatf("aborted head of channel %0d not admitted", best));
        end else if (decided) begin
          check(normal_ready, "admission of a job that may not go");
          if (normal_ready) best = int'(tag_chan[order[0].tag]);
        end
        if (normal_ready && !decided) begin
          normal_stall++;
          check(normal_stall <= NUM_TAGS + 2, "normal admission stalled");
        end else begin
          normal_stall = 0;
        end
        pending.valid = decided && (best >= 0);
        normal_history = {normal_history[0], decided && normal_ready};
        free_seen = int'(sbuf_intake_free_segs);
        if (pending.valid) begin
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

      // model update at the coming edge: dup lookup sees the tags freed in this cycle
      dup_expected = 1'b0;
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
            queue[chan].push_back('{tag: tag, cycle: cycle});
            order.push_back('{tag: tag, cycle: cycle});
          end
        end
      end
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) begin
          frees++;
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
    end

    check(accepts > 1000 && dups > 50 && admits > 500 && aborted_admits > 10 && frees > 300,
          $sformatf(
          "too little traffic: %0d accepted, %0d dups, %0d admitted, %0d aborted, %0d freed",
          accepts,
          dups,
          admits,
          aborted_admits,
          frees
          ));
    if (errors != 0) begin
      $display("ugr_intake_tb: %0d of %0d checks failed", errors, checks);
      $fatal(1, "ugr_intake_tb FAIL");
    end
    $display("ugr_intake_tb PASS, %0d checks, %0d accepted, %0d dups, %0d admitted, %0d aborted",
             checks, accepts, dups, admits, aborted_admits);
    $finish;
  end

endmodule
