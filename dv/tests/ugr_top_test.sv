module ugr_top_test;
  import ugr_pkg::*;
  import ugr_tb_pkg::*;

  // hard-path targets of the specification
  localparam int HARD_LATENCY_LIMIT = 1500;
  localparam int RATE_NUM = 2;
  localparam int RATE_DEN = 3;
  localparam real STREAMING_MIN = 0.95 * RATE_NUM / RATE_DEN;

  // initialization limit plus the reset synchronizer and the setup phase of the first access
  localparam longint INIT_CYCLES_LIMIT = 4096 + 8;

  ugr_tb_harness tb ();

  string  test_name;
  string  case_dir;
  longint init_cycles;
  int     want_status = -1;
  int     drain_cycles = 2000;

  function automatic tag_t line_tag(int c, int index);
    return req_lines[c][index].tag;
  endfunction

  // a line of a channel's request list
  typedef struct {
    int chan;
    int index;
  } line_ref_t;

  // knob overrides for experiments from the command line
  task automatic apply_overrides();
    int value;
    int tr_min;
    int tr_max;
    if ($value$plusargs("tr_min=%d", tr_min) && $value$plusargs("tr_max=%d", tr_max)) begin
      for (int c = 0; c < NUM_CHANS; c++) tb.set_tr(c, tr_min, tr_max);
    end
    if ($value$plusargs("dram_ready_pct=%d", value)) begin
      tb.u_dram.aw_ready_pct = value;
      tb.u_dram.w_ready_pct  = value;
    end
    if ($value$plusargs("cpl_ready_pct=%d", value)) tb.u_sb.cpl_ready_pct = value;
    if ($value$plusargs("order_random=%d", value)) tb.set_order_random(value != 0);
  endtask

  // case flow
  task automatic boot();
    apply_overrides();
    tb.reset_block(16);
    tb.wait_init(init_cycles);
    if (init_cycles > INIT_CYCLES_LIMIT)
      tb_error($sformatf("initialization took %0d cycles", init_cycles));
  endtask

  task automatic start_script();
    fork
      tb.u_apb.replay({case_dir, "/apb.txt"});
    join_none
  endtask

  task automatic finish_traffic();
    tb.wait_traffic_done();
    repeat (drain_cycles) @(posedge tb.clk);
    tb.u_sb.final_check();
    if (tb.u_dram.outstanding != 0)
      tb_error($sformatf("%0d write addresses unanswered at the end", tb.u_dram.outstanding));
  endtask

  task automatic read_counter(logic [APB_ADDR_W-1:0] addr, string name, int expected);
    logic [APB_DATA_W-1:0] data;
    tb.u_apb.read(addr, data);
    $display("FIGURE %s %0d", name, data[UGR_ERR_COUNT_W-1:0]);
    if (int'(data[UGR_ERR_COUNT_W-1:0]) != expected)
      tb_error($sformatf("%s reads %0d, expected %0d", name, data[UGR_ERR_COUNT_W-1:0], expected));
  endtask

  task automatic check_irq(int bit_index, string name);
    logic [APB_DATA_W-1:0] data;
    tb.u_apb.read(UGR_REG_IRQ_STATUS, data);
    if (!data[bit_index]) tb_error($sformatf("IRQ_STATUS %h lacks %s", data, name));
  endtask

  function automatic void report();
    $display("FIGURE completions %0d", tb.u_sb.completions);
    for (int s = 0; s < 8; s++) begin
      if (tb.u_sb.status_count[s] > 0)
        $display("FIGURE status %s %0d", status_name(3'(s)), tb.u_sb.status_count[s]);
    end
    $display("FIGURE %s", tb.u_sb.latency_report());
    $display("FIGURE cycles %0d", cycle);
    if (want_status >= 0 && tb.u_sb.status_count[want_status] == 0)
      tb_error($sformatf("no job completed %s", status_name(3'(want_status))));
  endfunction

  task automatic conclude();
    tb.done = 1;
    report();
    if (tb.u_sb.completions == 0) tb_error("no job completed");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  // sequencers and dram with random backpressure everywhere
  task automatic random_backpressure();
    tb.set_sequencers(100, 3000, 1, 1, 30, 60, 40);
    tb.u_dram.aw_ready_pct = 60;
    tb.u_dram.w_ready_pct = 60;
    tb.u_dram.b_latency_min = 1;
    tb.u_dram.b_latency_max = 60;
    tb.u_dram.b_valid_delay_pct = 30;
    tb.u_sb.cpl_ready_pct = 60;
  endtask

  // scenarios
  task automatic run_plain();
    boot();
    start_script();
    finish_traffic();
  endtask

  // duplicates of live tags on the job's own channel and on the next one
  task automatic run_duplicate();
    random_backpressure();
    for (int c = 0; c < NUM_CHANS; c++) begin
      tb.u_req.plan_duplicate(c, 1, c);
      tb.u_req.plan_duplicate(c, 2, (c + 1) % NUM_CHANS);
    end
    run_plain();
    if (dups_accepted != tb.u_req.dups_planned)
      tb_error($sformatf("%0d of %0d duplicates were taken", dups_accepted, tb.u_req.dups_planned));
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG", dups_accepted);
    check_irq(UGR_IRQ_DUP_TAG_LSB, "DUP_TAG");
  endtask

  // Faults on the reads that fail.txt names. Read k of a job gets its fault once read k - 1
  // has been issued, which is at least tR before read k can be.
  task automatic plan_fails(inj_kind_e kinds[$], int args[$]);
    if (tb.u_sb.fail_plan.size() == 0) tb_error("the case names no read to fail");
    foreach (tb.u_sb.fail_plan[i]) begin
      tb.u_sb.fail_plan[i].kind = kinds[i%kinds.size()];
      tb.u_sb.fail_plan[i].arg  = args[i%args.size()];
    end
  endtask

  always @(posedge tb.clk) begin
    int   c;
    int   index;
    tag_t t;
    foreach (tb.u_sb.fail_plan[i]) begin
      c = tb.u_sb.fail_plan[i].chan;
      index = tb.u_sb.fail_plan[i].index;
      if (tb.u_sb.fail_plan[i].done || tb.u_sb.fail_plan[i].kind == INJ_NONE) continue;
      if (index >= req_lines[c].size()) continue;
      t = req_lines[c][index].tag;
      if (tag_live[t] && job_chan[t] == c && job_index[t] == index &&
          job_reads[t].size() == tb.u_sb.fail_plan[i].read) begin
        tb.inject(c, t, tb.u_sb.fail_plan[i].kind, tb.u_sb.fail_plan[i].arg);
        tb.u_sb.fail_plan[i].done = 1;
      end
    end
  end

  function automatic void fails_done();
    foreach (tb.u_sb.fail_plan[i])
    if (!tb.u_sb.fail_plan[i].done)
      tb_error($sformatf(
               "channel %0d line %0d never issued read %0d, which the case makes fail",
               tb.u_sb.fail_plan[i].chan,
               tb.u_sb.fail_plan[i].index + 1,
               tb.u_sb.fail_plan[i].read
               ));
  endfunction

  task automatic run_malformed();
    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 4);
    plan_fails('{INJ_SHORT, INJ_LONG, INJ_WRONG_STROBE, INJ_SHORT}, '{1, 4, 0, 300});
    start_script();
    finish_traffic();
    fails_done();
    read_counter(UGR_REG_ERR_MALFORMED, "ERR_MALFORMED", malformed_injected);
    check_irq(UGR_IRQ_SENSE_ERROR_LSB, "SENSE_ERROR");
  endtask

  task automatic run_stale();
    boot();
    for (int c = 0; c < NUM_CHANS; c++) begin
      tb.inject(c, line_tag(c, 0), INJ_STALE_AFTER, 50);
      tb.inject(c, line_tag(c, 1), INJ_STALE_BEFORE, 100);
    end
    start_script();
    finish_traffic();
    if (stale_injected == 0) tb_error("no stale page was sent");
    read_counter(UGR_REG_ERR_STALE, "ERR_STALE", stale_injected);
    check_irq(UGR_IRQ_STALE_PAGE_LSB, "STALE_PAGE");
  endtask

  // a read that never returns and one that would return too late are cancelled by the timeout
  task automatic run_sense_timeout();
    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 2);
    plan_fails('{INJ_HANG, INJ_LATE}, '{0, 20_000});
    start_script();
    finish_traffic();
    fails_done();
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 2);
    check_irq(UGR_IRQ_SENSE_ERROR_LSB, "SENSE_ERROR");
  endtask

  // one data burst of the first job answers SLVERR
  task automatic run_axi_error();
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.u_dram.inject_error(
        {data_base[AXI_ADDR_W-1:12], 12'h0} + AXI_ADDR_W'(line_tag(0, 0)) * DATA_STRIDE,
        {data_base[AXI_ADDR_W-1:12], 12'h0} + (AXI_ADDR_W'(line_tag(0, 0)) + 1) * DATA_STRIDE);
    finish_traffic();
    if (tb.u_dram.error_count != 1)
      tb_error($sformatf("%0d error responses were sent", tb.u_dram.error_count));
    read_counter(UGR_REG_ERR_XFER, "ERR_XFER", 1);
    check_irq(UGR_IRQ_XFER_ERROR_LSB, "XFER_ERROR");
  endtask

  // every tag in flight while every read is held
  task automatic fill_tags_held();
    boot();
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 1);
    start_script();
    while (in_flight < NUM_TAGS) begin
      @(posedge tb.clk);
      if (cycle > 200_000) break;
    end
    $display("FIGURE jobs_in_flight %0d", in_flight);
    if (in_flight < NUM_TAGS) tb_error($sformatf("only %0d jobs were accepted", in_flight));
  endtask

  // 64 jobs accepted while every read is held, so the sense buffer fills
  task automatic run_full_buffer();
    fill_tags_held();
    repeat (2000) @(posedge tb.clk);
    if (in_flight < NUM_TAGS) tb_error("a job completed while every read was held");
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    finish_traffic();
    $display("FIGURE max_in_flight %0d", max_in_flight);
  endtask

  // reset with reads owed by the sequencers, two of which keep them across the reset
  task automatic run_reset_traffic();
    int target;
    random_backpressure();
    tb.set_reset_with_block(2, 0);
    tb.set_reset_with_block(3, 0);
    tb.u_dram.reset_with_block = 0;
    boot();
    start_script();
    target = u_total_lines() / 3;
    while (tb.u_sb.completions < target) @(posedge tb.clk);
    while (tb.sequencer_owed(2) == 0 && tb.sequencer_owed(3) == 0) @(posedge tb.clk);
    $display("FIGURE owed_at_reset %0d %0d %0d %0d", tb.sequencer_owed(0), tb.sequencer_owed(1),
             tb.sequencer_owed(2), tb.sequencer_owed(3));
    boot();
    start_script();
    finish_traffic();
  endtask

  function automatic int u_total_lines();
    return tb.u_req.lines_total();
  endfunction

  // every port sees a transfer in the first cycle after the reset input rises
  task automatic run_first_cycle();
    longint                  release_cycle;
    longint                  accept_cycle = -1;
    longint                  init_seen = -1;
    string                   port;
    logic   [APB_DATA_W-1:0] status;
    bit                      apb_done;

    tb.rst_n = 1'b0;
    block_reset_seen();
    repeat (16) @(posedge tb.clk);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_reset_with_block(c, 0);
    tb.g_seq[0].u_bfm.stray_page(1);
    tb.g_seq[1].u_bfm.stray_page(2);
    tb.g_seq[2].u_bfm.stray_page(3);
    tb.g_seq[3].u_bfm.stray_page(4);
    tb.u_dram.stray_response();
    repeat (4) @(posedge tb.clk);

    fork
      begin
        tb.u_apb.read(UGR_REG_STATUS, status);
        apb_done = 1;
      end
    join_none
    traffic_go = 1;
    tb.u_sb.cpl_ready_pct = 100;
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);
    release_cycle = cycle;

    // The first access completes once initialization has ended, and no port takes anything
    // before then. The end is the rise of top_init_done, which the bound checker also watches.
    while (!apb_done) begin
      @(posedge tb.clk);
      if (init_seen < 0 && tb.u_dut.top_init_done) init_seen = cycle;
      if (init_seen < 0 && accept_cycle < 0) begin
        if (tb.req_ready != '0) port = "req_ready";
        else if (tb.sense_tready != '0) port = "sense_tready";
        else if (tb.rd_valid != '0) port = "rd_valid";
        else if (tb.rd_cancel_valid != '0) port = "rd_cancel_valid";
        else if (tb.cpl_valid != '0) port = "cpl_valid";
        else if (tb.axi_awvalid || tb.axi_wvalid) port = "axi write";
        else if (tb.axi_bready) port = "axi_bready";
        else if (tb.apb_psel && tb.apb_penable && tb.apb_pready) port = "apb_pready";
        else port = "";
        if (port != "") begin
          accept_cycle = cycle;
          tb_error($sformatf(
                   "%s high %0d cycles after reset, before initialization ended",
                   port,
                   cycle - release_cycle
                   ));
        end
      end
    end
    init_cycles = init_seen - release_cycle;
    $display("FIGURE init_cycles %0d first_access_cycles %0d", init_cycles, cycle - release_cycle);
    if (init_seen < 0) tb_error("the first access completed before initialization ended");
    if (!status[UGR_STATUS_INIT_DONE_LSB])
      tb_error($sformatf("first access returned STATUS %h", status));
    if (init_cycles > INIT_CYCLES_LIMIT)
      tb_error($sformatf("initialization took %0d cycles", init_cycles));
    traffic_go = 0;
    start_script();
    finish_traffic();
  endtask

  // Sense input at the rated 2.4 GB/s on four channels. Every port must stream at the rated
  // rate from its first beat to its last, or the stall count would measure nothing. Pages come
  // back in read order, so that the request lists, which reuse tags in order, keep every
  // channel supplied.
  task automatic run_throughput(int tr_min, int tr_max);
    rated_setup(tr_min, tr_max);
    boot();
    start_script();
    finish_traffic();
    rated_checks();
  endtask

  function automatic void rated_setup(int tr_min, int tr_max);
    tb.set_sequencers(tr_min, tr_max, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    $display("FIGURE throughput_setup tR %0d to %0d cycles, %0d/%0d beat per cycle", tr_min,
             tr_max, RATE_NUM, RATE_DEN);
    tb.u_dram.aw_ready_pct  = 75;
    tb.u_dram.w_ready_pct   = 75;
    tb.u_dram.b_latency_min = 10;
    tb.u_dram.b_latency_max = 30;
  endfunction

  // stall cycles and stream rate of every sense port, and the hard latency
  function automatic void rated_checks();
    real rate;
    bit  stalled = 0;

    for (int c = 0; c < NUM_CHANS; c++) begin
      rate = tb.stream_rate(c);
      $display("FIGURE sense_port %0d stall_cycles %0d beats %0d beats_per_cycle %0.3f", c,
               tb.stall_cycles(c), tb.beats_sent(c), rate);
      $display("FIGURE sense_port %0d idle_no_read %0d idle_read_not_ready %0d", c, tb.idle_cycles(
               c, 0), tb.idle_cycles(c, 1));
      if (tb.stall_cycles(c) != 0) stalled = 1;
      if (rate < STREAMING_MIN)
        tb_error($sformatf(
                 "channel %0d streamed %0.3f beats per cycle, below %0.3f", c, rate, STREAMING_MIN
                 ));
    end
    $display("FIGURE hard_latency average %0d maximum %0d limit %0d codewords %0d",
             tb.u_sb.average_latency(), tb.u_sb.hard_latency_max, HARD_LATENCY_LIMIT,
             tb.u_sb.hard_latency_count);
    if (stalled) tb_error("sense ports stalled at the rated input");
    if (tb.u_sb.hard_latency_max > longint'(HARD_LATENCY_LIMIT))
      tb_error($sformatf("a hard codeword took %0d cycles", tb.u_sb.hard_latency_max));
    if (tb.u_sb.hard_latency_count == 0) tb_error("no hard codeword was measured");
  endfunction

  // The read of channel 0 that runs ugr_bf to its limit passes the hold. Once every sequencer
  // has a page ready, the holds are released together, so the pages land behind that decode.
  task automatic land_behind_limit(tag_t failing);
    tb.g_seq[0].u_bfm.pass[failing] = 1;
    while (reads_done[failing] == 0) @(posedge tb.clk);
    tb.g_seq[0].u_bfm.pass[failing] = 0;
    for (int c = 0; c < NUM_CHANS; c++) begin
      while (!tb.sequencer_has_ready(c)) @(posedge tb.clk);
    end
    repeat (100) @(posedge tb.clk);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    finish_traffic();
  endtask

  // one codeword at the iteration limit, then four pages landing together
  task automatic run_latency();
    tag_t   failing;
    tag_t   hard_tags [NUM_CHANS];
    longint worst = 0;

    tb.set_sequencers(500, 500, 1, 1, 0, 100, 100);
    failing = line_tag(0, 0);
    for (int c = 0; c < NUM_CHANS; c++) hard_tags[c] = line_tag(c, (c == 0) ? 1 : 0);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 1);
    boot();
    start_script();
    land_behind_limit(failing);
    for (int c = 0; c < NUM_CHANS; c++) begin
      $display("FIGURE latency_case channel %0d tag %0d cycles %0d", c, hard_tags[c],
               tb.u_sb.latency_of_tag[hard_tags[c]]);
      if (tb.u_sb.latency_of_tag[hard_tags[c]] > worst)
        worst = tb.u_sb.latency_of_tag[hard_tags[c]];
      if (tb.u_sb.latency_of_tag[hard_tags[c]] == 0)
        tb_error($sformatf("tag %0d was not measured as a hard codeword", hard_tags[c]));
    end
    $display("FIGURE latency_case maximum %0d limit %0d", worst, HARD_LATENCY_LIMIT);
    if (worst > longint'(HARD_LATENCY_LIMIT))
      tb_error($sformatf("a hard codeword behind the failing one took %0d cycles", worst));
  endtask

  // a page owed from before a reset arrives after the new job of its tag has issued its read
  task automatic run_stale_after_reset();
    tag_t   tag = line_tag(0, 0);
    longint reset_cycle;

    // the job of channel 1 takes the tag of the job that channel 0 still owes a page for
    tb.u_req.retag(1, 0, tag);
    tb.u_sb.retag(1, 0, tag);
    tb.set_sequencers(200, 200, 1, 1, 0, 100, 100);
    tb.set_reset_with_block(0, 0);
    tb.u_req.pause[1] = 1;
    tb.set_hold(0, 1);
    boot();
    start_script();
    while (!read_busy[tag]) @(posedge tb.clk);
    repeat (10) @(posedge tb.clk);

    tb.u_req.pause[0] = 1;
    tb.u_req.pause[1] = 0;
    tb.set_tr(1, 3000, 3000);
    boot();
    reset_cycle = cycle;
    start_script();
    while (!(read_busy[tag] && read_busy_chan[tag] == 1 && read_issue_cycle[tag] > reset_cycle))
      @(posedge tb.clk);
    tb.set_hold(0, 0);
    tb_note($sformatf("channel 0 now sends the old page of tag %0d", tag));
    while (tb.sequencer_owed(0) != 0) @(posedge tb.clk);
    if (!read_busy[tag]) tb_error("the new read ended before the old page arrived");
    tb.u_req.pause[0] = 0;
    finish_traffic();
  endtask

  // port monitors of the channel-control and commit tests
  longint irq_rise_cycle = -1;
  logic irq_before = 1'b0;
  longint cancel_cycle[NUM_CHANS][NUM_TAGS];
  longint req_taken_cycle[NUM_CHANS] = '{default: -1};

  // the output flops hold their random initial state until the first edge in reset
  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.irq && !irq_before) irq_rise_cycle = cycle;
    irq_before = tb.rst_n && tb.irq;
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (tb.rd_cancel_valid[c] && tb.rd_cancel_ready[c])
        cancel_cycle[c][tb.rd_cancel_id[c].tag] = cycle;
      if (tb.req_valid[c] && tb.req_ready[c]) req_taken_cycle[c] = cycle;
    end
  end

  function automatic int chan_in_flight(int c);
    int count = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (tag_live[t] && job_chan[t] == c) count++;
    return count;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge tb.clk);
  endtask

  task automatic wait_line_live(int c, int index, string what);
    longint start = cycle;
    while (line_state[c].size() <= index || line_state[c][index] == LINE_WAITING) begin
      @(posedge tb.clk);
      if (cycle - start > 100_000) begin
        tb_error($sformatf("channel %0d line %0d (%s) was never accepted", c, index + 1, what));
        return;
      end
    end
  endtask

  task automatic wait_chan_idle(int c);
    longint start = cycle;
    while (chan_in_flight(
        c
    ) != 0) begin
      @(posedge tb.clk);
      if (cycle - start > 200_000) begin
        tb_error($sformatf("channel %0d still has %0d jobs in flight", c, chan_in_flight(c)));
        return;
      end
    end
  endtask

  task automatic chan_status_check(int c, int bit_index, bit value, string what);
    logic [UGR_CHAN_STATUS_STRIDE-1:0] status;
    tb.u_apb.chan_status(c, status);
    if (status[bit_index] != value)
      tb_error($sformatf("%s: CHAN_STATUS of channel %0d reads %b", what, c, status));
  endtask

  task automatic irq_status_check(int bit_index, bit value, string what);
    logic [APB_DATA_W-1:0] data;
    tb.u_apb.read(UGR_REG_IRQ_STATUS, data);
    if (data[bit_index] != value) tb_error($sformatf("%s: IRQ_STATUS reads %h", what, data));
  endtask

  // completions of every channel but one, to show that the others kept running
  function automatic void others_flowing(int skip, int done_before[NUM_CHANS], string window);
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (c == skip) continue;
      $display("FIGURE %s channel %0d completions %0d", window, c,
               tb.u_sb.chan_completions[c] - done_before[c]);
      if (tb.u_sb.chan_completions[c] == done_before[c])
        tb_error($sformatf("channel %0d completed nothing %s", c, window));
    end
  endfunction

  // Where the abort found each job of the channel, which fixes how it may end. A job with
  // its completion presented or a DRAM write done is past its verdict, a job with a read owed
  // or with none issued yet is before it, and the rest may be either.
  function automatic void abort_snapshot(int c, longint abort_cycle);
    for (int t = 0; t < NUM_TAGS; t++) begin
      string where;
      if (!tag_live[t] || job_chan[t] != c) continue;
      if ((tb.cpl_valid[c] && tb.cpl_data[c].tag == tag_t'(t)) || words_written[t] != '0) begin
        abort_class[t] = ABORT_PAST_VERDICT;
        where = "past its verdict";
      end else if (read_busy[t] || job_reads[t].size() == 0) begin
        abort_class[t] = ABORT_MUST;
        where = read_busy[t] ? "with a read owed" : "with no read issued";
      end else begin
        abort_class[t] = ABORT_EITHER;
        where = $sformatf("%0d cycles after its read %0d ended", abort_cycle - job_last_event[t],
                          reads_done[t]);
      end
      $display("FIGURE abort channel %0d line %0d tag %0d %s", c, job_index[t] + 1, t, where);
    end
  endfunction

  task automatic abort_channel(int c, output longint abort_cycle);
    tb.u_apb.chan_abort(4'(1 << c));
    abort_cycle = cycle;
    abort_snapshot(c, abort_cycle);
  endtask

  // Abort with jobs waiting for admission before the first commit, then under traffic with
  // jobs past their verdict, in a decode, with a page half landed, with reads held and with
  // reads not yet issued. Channel 2 is aborted, the others keep streaming.
  task automatic run_abort();
    localparam int CHAN = 2;
    localparam int FIRST_TRAFFIC_LINE = 4;
    localparam int LINE_PAST = 4;
    localparam int LINE_DECODE = 5;
    localparam int LINE_HALF = 6;
    localparam int LINE_HELD = 7;
    localparam int LINE_NO_READ = 9;
    localparam int LINE_AFTER = 11;
    localparam int BF_LIMIT = 60;
    longint abort_cycle;
    longint decode_end;
    int     done_before [NUM_CHANS];
    tag_t   past_tag;
    tag_t   decode_tag;
    tag_t   half_tag;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.set_order_random(0);
    tb.set_tr(CHAN, 300, 300);
    boot();

    // waiting for admission: no epoch is valid before the first commit
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.pause[c] = (c != CHAN);
    tb.u_req.hold_from[CHAN] = FIRST_TRAFFIC_LINE;
    tb.u_apb.chan_enable(4'(1 << CHAN));
    traffic_go = 1;
    for (int i = 0; i < FIRST_TRAFFIC_LINE; i++) wait_line_live(CHAN, i, "before the first commit");
    wait_cycles(500);
    if (chan_in_flight(CHAN) != FIRST_TRAFFIC_LINE)
      tb_error("a job completed before the first commit");
    for (int t = 0; t < NUM_TAGS; t++)
      if (tag_live[t] && job_reads[t].size() != 0)
        tb_error($sformatf("tag %0d issued a read before the first commit", t));
    abort_channel(CHAN, abort_cycle);
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 1, "abort before the first commit");
    wait_chan_idle(CHAN);
    chan_status_check(CHAN, UGR_CHAN_STATUS_IDLE_LSB, 1, "abort before the first commit");
    traffic_go = 0;
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.pause[c] = 0;

    // under traffic, channel 2 slowed to a quarter beat per cycle and its pages held
    past_tag = line_tag(CHAN, LINE_PAST);
    decode_tag = line_tag(CHAN, LINE_DECODE);
    half_tag = line_tag(CHAN, LINE_HALF);
    tb.g_seq[CHAN].u_bfm.rate_den = 4;
    tb.set_hold(CHAN, 1);
    tb.g_seq[CHAN].u_bfm.pass[past_tag] = 1;
    tb.g_seq[CHAN].u_bfm.pass[decode_tag] = 1;
    tb.g_seq[CHAN].u_bfm.pass[half_tag] = 1;
    cpl_hold[past_tag] = 1'b1;
    tb.u_req.hold_from[CHAN] = LINE_NO_READ;
    start_script();
    while (reads_done[decode_tag] == 0) @(posedge tb.clk);
    while (!(tb.cpl_valid[CHAN] && tb.cpl_data[CHAN].tag == past_tag)) begin
      @(posedge tb.clk);
      if (cycle - first_read_end[decode_tag] > 1000) begin
        tb_error("the job past its verdict has no completion presented");
        break;
      end
    end
    decode_end = first_read_end[decode_tag] + longint'(BF_LIMIT) * longint'((longint'(page_cols) + 1) / 2);

    // jobs admitted while the sequencer takes no read
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 0;
    tb.u_req.hold_from[CHAN] = LINE_AFTER;
    wait_line_live(CHAN, LINE_NO_READ + 1, "waiting for a read");
    wait_cycles(200);
    if (tb.g_seq[CHAN].u_bfm.current == null || tb.g_seq[CHAN].u_bfm.current.id.tag != half_tag)
      tb_error("the page of the half-landed job is not streaming at the abort");
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    abort_channel(CHAN, abort_cycle);
    $display("FIGURE abort_cycle %0d", abort_cycle);
    $display("FIGURE abort_decode cycles_after_last_beat %0d decode_cannot_end_before %0d",
             abort_cycle - first_read_end[decode_tag], decode_end - first_read_end[decode_tag]);
    // a decode that cannot converge runs to its iteration limit, so it is still running
    if (abort_cycle < decode_end) abort_class[decode_tag] = ABORT_MUST;
    else tb_error("the abort came after the failing decode could have ended");
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 1, "abort under traffic");

    // release the held pages, the held completion and the read port in turn
    wait_cycles(100);
    tb.set_hold(CHAN, 0);
    wait_cycles(200);
    // cpl_ready follows cpl_hold at once, so change it away from the rising edge
    @(negedge tb.clk);
    cpl_hold[past_tag] = 1'b0;
    wait_cycles(300);
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 100;
    wait_chan_idle(CHAN);
    $display("FIGURE abort_to_idle cycles %0d", cycle - abort_cycle);
    others_flowing(CHAN, done_before, "between the abort and idle");
    chan_status_check(CHAN, UGR_CHAN_STATUS_IDLE_LSB, 1, "abort under traffic");
    if (req_taken_cycle[CHAN] > abort_cycle)
      tb_error(
          $sformatf(
          "channel %0d accepted a request at cycle %0d while aborting", CHAN, req_taken_cycle[CHAN]
          ));

    // back in service
    tb.g_seq[CHAN].u_bfm.rate_den = 1;
    tb.u_apb.chan_enable(4'(1 << CHAN));
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 0, "enable after the abort");
    chan_status_check(CHAN, UGR_CHAN_STATUS_ENABLED_LSB, 1, "enable after the abort");
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
    if (tb.u_sb.status_count[CPL_ABORTED] == 0) tb_error("no job completed ABORTED");
  endtask

  // Quiesce channel 1 with retry jobs in flight; the others keep streaming.
  task automatic run_quiesce();
    localparam int CHAN = 1;
    localparam longint IDLE_LATENCY = 64;
    logic   [UGR_CHAN_STATUS_STRIDE-1:0] status;
    longint                              quiesce_cycle;
    longint                              idle_cycle = -1;
    int                                  done_before      [NUM_CHANS];
    bit                                  waiting_seen = 0;

    boot();
    tb.u_apb.write(UGR_REG_IRQ_ENABLE, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(3000);
    if (chan_in_flight(CHAN) == 0) tb_error("channel 1 has no job in flight at the quiesce");
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    $display("FIGURE quiesce jobs_in_flight %0d", chan_in_flight(CHAN));
    tb.u_apb.chan_quiesce(4'(1 << CHAN));
    quiesce_cycle = cycle;
    tb.u_apb.chan_status(CHAN, status);
    if (!status[UGR_CHAN_STATUS_QUIESCING_LSB])
      tb_error($sformatf("CHAN_STATUS of channel 1 reads %b after the quiesce", status));
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 0, "jobs still in flight");

    // idle exactly when no job of the channel is in flight
    while (idle_cycle < 0) begin
      tb.u_apb.chan_status(CHAN, status);
      if (status[UGR_CHAN_STATUS_IDLE_LSB]) begin
        idle_cycle = cycle;
        @(posedge tb.clk);
        if (chan_in_flight(CHAN) != 0)
          tb_error($sformatf("channel 1 reads idle with %0d jobs in flight", chan_in_flight(CHAN)));
      end else if (chan_in_flight(
              CHAN
          ) == 0 && cycle - tb.u_sb.last_cpl_cycle[CHAN] > IDLE_LATENCY) begin
        tb_error("channel 1 does not read idle with no job in flight");
        break;
      end
      if (tb.req_valid[CHAN]) waiting_seen = 1;
      if (cycle - quiesce_cycle > 200_000) begin
        tb_error("channel 1 never became idle");
        break;
      end
    end
    $display("FIGURE quiesce_to_idle cycles %0d", idle_cycle - quiesce_cycle);
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 1, "channel 1 idle");
    if (irq_rise_cycle < tb.u_sb.last_cpl_cycle[CHAN] ||
        irq_rise_cycle > tb.u_sb.last_cpl_cycle[CHAN] + IDLE_LATENCY)
      tb_error($sformatf(
               "irq rose at cycle %0d, the last completion of channel 1 was at %0d",
               irq_rise_cycle,
               tb.u_sb.last_cpl_cycle[CHAN]
               ));

    // requests keep waiting while the channel stays quiesced
    wait_cycles(2000);
    if (tb.req_valid[CHAN]) waiting_seen = 1;
    if (!waiting_seen) tb_error("no request of channel 1 waited during the quiesce");
    if (req_taken_cycle[CHAN] > quiesce_cycle)
      tb_error($sformatf(
               "channel 1 accepted a request at cycle %0d while quiescing", req_taken_cycle[CHAN]));
    others_flowing(CHAN, done_before, "during the quiesce");

    tb.u_apb.chan_enable(4'(1 << CHAN));
    tb.u_apb.chan_status(CHAN, status);
    if (status[UGR_CHAN_STATUS_QUIESCING_LSB] || !status[UGR_CHAN_STATUS_ENABLED_LSB])
      tb_error($sformatf("CHAN_STATUS of channel 1 reads %b after the enable", status));
    finish_traffic();
  endtask

  // A read that never answers its cancel: sense timeout, cancel timeout, sequencer reset and
  // flush by firmware, with the read port of channel 3 held so the flush marker waits.
  task automatic run_flush();
    localparam int CHAN = 3;
    localparam longint TIMEOUT = 2;
    localparam longint TIMER_SLACK = 16;
    localparam longint TIMEOUT_MIN = TIMEOUT * TIMEOUT_UNIT_CYCLES;
    localparam longint TIMEOUT_MAX = (TIMEOUT + 1) * TIMEOUT_UNIT_CYCLES + TIMER_SLACK;
    localparam int REPEATS = 3;
    tag_t                                tag = line_tag(CHAN, 0);
    longint                              issue;
    longint                              cancel;
    longint                              start;
    longint                              ready_cycle;
    longint                              rise;
    int                                  flushes_before;
    int                                  markers_before;
    int                                  reads_before;
    int                                  flushes;
    int                                  markers;
    int                                  chan_done;
    int                                  done_before             [NUM_CHANS];
    logic   [UGR_CHAN_STATUS_STRIDE-1:0] status;

    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, APB_DATA_W'(TIMEOUT));
    tb.u_apb.write(UGR_REG_CANCEL_TIMEOUT, APB_DATA_W'(TIMEOUT));
    tb.u_apb.write(UGR_REG_IRQ_ENABLE, 32'(1) << UGR_IRQ_CANCEL_TIMEOUT_LSB);
    tb.inject(CHAN, tag, INJ_HANG_DEAF);
    cancel_cycle[CHAN][tag] = -1;
    start_script();
    while (irq_rise_cycle < 0) begin
      @(posedge tb.clk);
      if (cycle > 100_000) begin
        tb_error("no CANCEL_TIMEOUT interrupt");
        break;
      end
    end
    issue  = job_first_read[tag];
    cancel = cancel_cycle[CHAN][tag];
    $display("FIGURE timeouts read_to_cancel %0d cancel_to_irq %0d window %0d to %0d",
             cancel - issue, irq_rise_cycle - cancel, TIMEOUT_MIN, TIMEOUT_MAX);
    if (cancel < 0 || cancel - issue < TIMEOUT_MIN || cancel - issue > TIMEOUT_MAX)
      tb_error("the sense timeout cancel is outside its window");
    if (irq_rise_cycle - cancel < TIMEOUT_MIN || irq_rise_cycle - cancel > TIMEOUT_MAX)
      tb_error("the cancel timeout is outside its window");
    read_counter(UGR_REG_ERR_CANCEL_TIMEOUT, "ERR_CANCEL_TIMEOUT", 1);
    irq_status_check(UGR_IRQ_CANCEL_TIMEOUT_LSB, 1, "cancel timeout");
    chan_status_check(CHAN, UGR_CHAN_STATUS_CANCEL_ERROR_LSB, 1, "cancel timeout");

    // the job waits for firmware
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    wait_cycles(2000);
    if (!tag_live[tag]) tb_error("the job of the hung read completed before the flush");

    // firmware resets the sequencer and flushes the channel
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_FLUSH_DONE_LSB);
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 0;
    tb.sequencer_reset(CHAN);
    tb.u_apb.chan_flush(4'(1 << CHAN));
    tb.u_apb.chan_status(CHAN, status);
    if (status[UGR_CHAN_STATUS_SYNCED_LSB])
      tb_error($sformatf("CHAN_STATUS of channel 3 reads %b before the flush marker", status));
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 0, "flush marker owed");
    wait_cycles(500);
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 100;
    start = cycle;
    tb.u_apb.poll(
        UGR_REG_CHAN_STATUS, 32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB),
        32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB), "flush marker");
    $display("FIGURE flush_to_synced cycles %0d", cycle - start);
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 1, "flush marker returned");
    chan_status_check(CHAN, UGR_CHAN_STATUS_CANCEL_ERROR_LSB, 0, "flush marker returned");
    others_flowing(CHAN, done_before, "between the cancel timeout and the flush");

    // flushes written while the marker is owed
    wait_chan_idle(CHAN);
    if (cycle >= job_first_read[tag] + 15_000)
      tb_error($sformatf("channel 3 went idle too late, at cycle %0d", cycle));
    tb.u_apb.write(UGR_REG_IRQ_ENABLE, 32'(1) << UGR_IRQ_FLUSH_DONE_LSB);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_FLUSH_DONE_LSB);
    irq_rise_cycle = -1;
    flushes_before = tb.g_seq[CHAN].u_bfm.flushes_accepted;
    markers_before = tb.g_seq[CHAN].u_bfm.flushes_done;
    reads_before = tb.g_seq[CHAN].u_bfm.reads_accepted;
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 0;
    for (int write = 0; write < REPEATS; write++) begin
      tb.u_apb.chan_flush(4'(1 << CHAN));
      tb.u_apb.chan_status(CHAN, status);
      if (status[UGR_CHAN_STATUS_SYNCED_LSB])
        tb_error($sformatf("CHAN_STATUS of channel 3 reads %b at flush write %0d", status, write));
      wait_cycles(200);
    end
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 0, "repeated flush marker owed");
    if (irq_rise_cycle >= 0) tb_error("irq rose before the repeated flush marker returned");
    ready_cycle = cycle;
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 100;
    tb.u_apb.poll(UGR_REG_CHAN_STATUS,
                  32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB),
                  32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB),
                  "repeated flush marker");
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 1, "repeated flush marker returned");
    if (irq_rise_cycle < ready_cycle) tb_error("no FLUSH_DONE interrupt for the repeated flush");
    rise = irq_rise_cycle;

    // no second FLUSH_DONE follows
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_FLUSH_DONE_LSB);
    wait_cycles(1000);
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 0, "after the repeated flush");
    if (irq_rise_cycle != rise)
      tb_error($sformatf("FLUSH_DONE rose again at cycle %0d", irq_rise_cycle));
    flushes = tb.g_seq[CHAN].u_bfm.flushes_accepted - flushes_before;
    markers = tb.g_seq[CHAN].u_bfm.flushes_done - markers_before;
    $display("FIGURE repeated_flush writes %0d requests %0d markers %0d", REPEATS, flushes,
             markers);
    if (flushes != 1)
      tb_error($sformatf("%0d flush writes sent %0d FLUSH requests, expected 1", REPEATS, flushes));
    if (markers != 1) tb_error($sformatf("%0d flush markers returned, expected 1", markers));

    // later jobs of the channel read and complete as the model expects
    chan_done = tb.u_sb.chan_completions[CHAN];
    finish_traffic();
    if (tb.g_seq[CHAN].u_bfm.reads_accepted == reads_before)
      tb_error("channel 3 issued no read after the repeated flush");
    if (tb.u_sb.chan_completions[CHAN] == chan_done)
      tb_error("channel 3 completed no job after the repeated flush");
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 1);
  endtask

  // one commit of the next epoch's retry tables; refused is 1 when the block refused it
  task automatic commit_next(int epoch, output bit refused);
    bit error;
    logic [APB_DATA_W-1:0] unused;
    tb.u_apb.replay($sformatf("%s/epoch%0d.txt", case_dir, epoch), 0);
    tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, unused, error);
    refused = error;
  endtask

  task automatic wait_commit_done(string what);
    tb.u_apb.poll(UGR_REG_COMMIT_STATUS, 0, 32'(1) << UGR_COMMIT_STATUS_BUSY_LSB, what);
  endtask

  function automatic longint swap_hi(int epoch);
    swap_t swap;
    if (!find_swap(epoch, swap)) return -1;
    return swap.hi;
  endfunction

  // Commits under traffic with retry tables that differ in every epoch. The second commit
  // is requested while epoch 1 still has live jobs, so it must wait for them.
  task automatic run_commit();
    localparam logic [APB_ADDR_W-1:0] SHADOW_ROW = UGR_WIN_RETRY;
    localparam logic [APB_ADDR_W-1:0] CODE_REGS[4] = '{
        UGR_REG_CODE_DIM,
        UGR_REG_CODE_BF,
        UGR_REG_CODE_BF_THRESH,
        UGR_REG_CODE_MS
    };
    logic [APB_DATA_W-1:0] status_before;
    logic [APB_DATA_W-1:0] status_after;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] drain;
    logic [APB_DATA_W-1:0] shadow;
    bit                    error;
    bit                    refused;
    bit                    retired;
    bit                    waiting_seen = 0;
    int                    live_max = 0;
    int                    straddled = 0;
    logic [APB_DATA_W-1:0] code_before      [4];
    bit                    code_error       [4];

    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(3000);
    $display("FIGURE commit_2 jobs_in_flight %0d", in_flight);

    // epoch 2, and shadow writes refused during its copy
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, status_before);
    tb.u_apb.read(SHADOW_ROW, shadow);
    tb.u_apb.access(1, SHADOW_ROW, ~shadow, data, error);
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, status_after);
    if (status_before[UGR_COMMIT_STATUS_COPYING_LSB] && status_after[UGR_COMMIT_STATUS_COPYING_LSB]) begin
      if (!error) tb_error("a shadow write during the commit copy was accepted");
      tb.u_apb.read_check(SHADOW_ROW, shadow, '1, "shadow after a refused write");
    end else begin
      tb_error($sformatf(
               "COMMIT_STATUS reads %h and %h around a write just after the commit",
               status_before,
               status_after
               ));
    end
    tb.u_apb.write_check(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, 1);
    wait_commit_done("commit of epoch 2");
    $display("FIGURE commit_2 swap_by %0d", swap_hi(2));

    // epoch 3 waits for epoch 1 to retire, and CODE writes are refused during its copy
    foreach (CODE_REGS[i]) tb.u_apb.read(CODE_REGS[i], code_before[i]);
    commit_next(3, refused);
    if (refused) tb_error("the commit of epoch 3 was refused");
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, status_before);
    foreach (CODE_REGS[i])
      tb.u_apb.access(1, CODE_REGS[i], code_before[i] ^ 32'd1, data, code_error[i]);
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, status_after);
    if (status_before[UGR_COMMIT_STATUS_COPYING_LSB] && status_after[UGR_COMMIT_STATUS_COPYING_LSB]) begin
      foreach (CODE_REGS[i]) begin
        if (!code_error[i])
          tb_error($sformatf(
                   "a write to CODE register %h during the commit copy was accepted", CODE_REGS[i]
                   ));
        tb.u_apb.read_check(CODE_REGS[i], code_before[i], '1,
                            "CODE register after a refused write");
      end
    end else begin
      tb_error($sformatf(
               "COMMIT_STATUS reads %h and %h around CODE writes just after the commit",
               status_before,
               status_after
               ));
    end
    tb.u_apb.write_check(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, 1);
    forever begin
      tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
      if (!data[UGR_COMMIT_STATUS_BUSY_LSB]) break;
      // DRAIN and RETIRED count only when the commit still waits after they were read
      if (data[UGR_COMMIT_STATUS_WAITING_LSB]) begin
        tb.u_apb.read(UGR_REG_DRAIN, drain);
        tb.u_apb.epoch_retired(1, retired);
        tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
        if (data[UGR_COMMIT_STATUS_WAITING_LSB]) begin
          waiting_seen = 1;
          if (drain[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] != 16'd1 || !drain[UGR_DRAIN_VALID_LSB])
            tb_error($sformatf("DRAIN reads %h while epoch 3 waits", drain));
          if (int'(drain[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W]) > live_max)
            live_max = int'(drain[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W]);
          if (retired) tb_error("RETIRED reads epoch 1 retired while epoch 3 waits for it");
        end
      end
      if (cycle > 400_000) begin
        tb_error("the commit of epoch 3 never finished");
        break;
      end
    end
    $display("FIGURE commit_3 swap_by %0d drain_live_max %0d", swap_hi(3), live_max);
    if (!waiting_seen || live_max == 0)
      tb_error("the commit of epoch 3 never waited for live jobs of epoch 1");
    tb.u_apb.epoch_retired(1, retired);
    if (!retired) tb_error("RETIRED reads epoch 1 live after epoch 3 swapped in");
    tb.u_apb.read_check(UGR_REG_EPOCH, (32'(1) << UGR_EPOCH_VALID_LSB) | 32'd3,
                        (32'(1) << UGR_EPOCH_VALID_LSB) | 32'hffff, "epoch after two commits");
    finish_traffic();

    // jobs of epoch 1 that finished after epoch 2 came in, with retries among them
    for (int e = 1; e <= 3; e++) begin
      if (!tb.u_sb.epoch_completions.exists(e)) tb_error($sformatf("no job ran in epoch %0d", e));
      else $display("FIGURE commit epoch %0d completions %0d", e, tb.u_sb.epoch_completions[e]);
    end
    straddled = tb.u_sb.completions_after(1, CPL_RETRY, swap_hi(2));
    $display("FIGURE commit epoch_1_retry_jobs_completed_after_epoch_2 %0d", straddled);
    if (straddled == 0) tb_error("no retry job of epoch 1 was live across the commit of epoch 2");
  endtask

  // Full hard traffic twice, the second time with a commit every COMMIT_PERIOD cycles.
  task automatic run_commit_rate();
    localparam longint COMMIT_PERIOD = 9000;
    localparam real THROUGHPUT_MIN = 0.98;
    longint start;
    longint plain_cycles;
    longint commit_cycles;
    longint next_commit;
    longint latency_max = 0;
    longint request_cycle;
    int     codewords;
    int     commits = 0;
    int     epoch = 1;
    bit     refused;
    real    ratio;

    tb.set_sequencers(2000, 3000, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    tb.u_dram.aw_ready_pct  = 75;
    tb.u_dram.w_ready_pct   = 75;
    tb.u_dram.b_latency_min = 10;
    tb.u_dram.b_latency_max = 30;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    start = cycle;
    tb.wait_traffic_done();
    codewords = tb.u_sb.completions;
    plain_cycles = tb.u_sb.last_completion() - start;

    tb.u_req.rewind();
    start = cycle;
    next_commit = start + COMMIT_PERIOD;
    while (!tb.traffic_done()) begin
      @(posedge tb.clk);
      if (cycle < next_commit) continue;
      epoch++;
      request_cycle = cycle;
      commit_next(epoch, refused);
      if (refused) tb_error($sformatf("the commit of epoch %0d was refused", epoch));
      wait_commit_done($sformatf("commit of epoch %0d", epoch));
      tb_note($sformatf(
              "epoch %0d requested at %0d, swapped in by %0d with %0d jobs in flight",
              epoch,
              request_cycle,
              swap_hi(
                  epoch
              ),
              in_flight
              ));
      if (swap_hi(epoch) - request_cycle > latency_max)
        latency_max = swap_hi(epoch) - request_cycle;
      commits++;
      next_commit += COMMIT_PERIOD;
    end
    commit_cycles = tb.u_sb.last_completion() - start;
    ratio = real'(plain_cycles) / real'(commit_cycles);
    $display("FIGURE commit_rate codewords %0d cycles_without %0d cycles_with %0d commits %0d",
             codewords, plain_cycles, commit_cycles, commits);
    $display("FIGURE commit_rate throughput_ratio %0.4f limit %0.2f commit_to_swap_max %0d", ratio,
             THROUGHPUT_MIN, latency_max);
    if (commits < 2) tb_error("fewer than two commits fell inside the traffic");
    if (ratio < THROUGHPUT_MIN) tb_error("throughput with commits is more than 2 % lower");
    finish_traffic();
  endtask

  // code dimensions across commits
  localparam int CODE_EPOCHS = 4;
  localparam int CODE_PHASE_FIRST[CODE_EPOCHS] = '{0, 7, 14, 21};
  localparam int CODE_TAIL_LINES = 2;

  bit code_watch = 0;
  int code_read_cols [NUM_CHANS][int][$];

  always @(posedge tb.clk) begin
    tag_t t;
    if (code_watch) begin
      for (int c = 0; c < NUM_CHANS; c++) begin
        t = tb.rd_data[c].id.tag;
        if (tb.rd_valid[c] && tb.rd_ready[c] && tb.rd_data[c].cmd == RD_READ && tag_live[t])
          code_read_cols[job_chan[t]][job_index[t]].push_back(int'(tb.rd_data[c].cols));
      end
    end
  end

  // Firmware polls RETIRED until the epoch has retired. DRAIN is read first, and because a
  // draining epoch only loses jobs, it must still show the epoch live when RETIRED reads 0.
  task automatic wait_retired(int epoch, output longint retired_at, output longint live_at,
                              output int polls);
    logic [APB_DATA_W-1:0] drain;
    bit                    retired = 0;
    polls   = 0;
    live_at = -1;
    while (!retired) begin
      tb.u_apb.read(UGR_REG_DRAIN, drain);
      tb.u_apb.epoch_retired(epoch, retired);
      if (retired) break;
      polls++;
      live_at = cycle;
      if (drain[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] != 16'(epoch) ||
          !drain[UGR_DRAIN_VALID_LSB] || drain[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W] == '0)
        tb_error($sformatf("DRAIN reads %h before RETIRED reads epoch %0d live", drain, epoch));
      if (cycle > tb.max_cycles) begin
        tb_error($sformatf("epoch %0d never retired", epoch));
        break;
      end
    end
    retired_at = cycle;
    tb.u_apb.read_check(UGR_REG_DRAIN, 0, 32'(1) << UGR_DRAIN_VALID_LSB, $sformatf(
                        "DRAIN after epoch %0d retired", epoch));
  endtask

  function automatic void code_hold(int index);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = index;
  endfunction

  function automatic bit code_lines_taken(int index);
    for (int c = 0; c < NUM_CHANS; c++) if (line_state[c][index] == LINE_WAITING) return 0;
    return 1;
  endfunction

  // The code goes from 16 to 20 block rows and back in three commits under traffic. Each
  // phase of a channel holds pages of the code of one epoch, headed by a soft job. The last
  // lines of a phase are let go while the next commit compiles, so they may be admitted on
  // either side of the swap. Epoch 4 is compiled into the slot that epoch 1 used.
  task automatic run_commit_code();
    localparam longint STRADDLE_DELAY = 2500;
    // a queued completion may wait behind others of its channel before it is presented
    localparam longint QUEUE_SLACK = 64;
    logic   [APB_DATA_W-1:0] data;
    bit                      error;
    int                      rows_of       [CODE_EPOCHS+1];
    int                      slot_of       [CODE_EPOCHS+1];
    longint                  retired_at    [CODE_EPOCHS+1];
    longint                  live_at       [CODE_EPOCHS+1];
    int                      polls;
    int                      soft_of       [CODE_EPOCHS+1] = '{default: 0};
    longint                  last_of       [CODE_EPOCHS+1] = '{default: -1};
    int                      expected_cols;
    longint                  request_cycle;
    bit                      released;

    tb.set_sequencers(2000, 3000, 1, 1, 20, 80, 80);
    tb.u_dram.aw_ready_pct  = 70;
    tb.u_dram.w_ready_pct   = 70;
    tb.u_dram.b_latency_min = 1;
    tb.u_dram.b_latency_max = 40;
    code_hold(CODE_PHASE_FIRST[1] - CODE_TAIL_LINES);
    code_watch = 1;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.u_apb.read(UGR_REG_EPOCH, data);
    rows_of[1] = tb.u_apb.shadow_rows;
    slot_of[1] = int'(data[UGR_EPOCH_SLOT_LSB+:UGR_EPOCH_SLOT_W]);

    for (int epoch = 2; epoch <= CODE_EPOCHS; epoch++) begin
      // the epoch before last retires before its slot is reused
      if (epoch > 2) begin
        wait_retired(epoch - 2, retired_at[epoch-2], live_at[epoch-2], polls);
        $display("FIGURE commit_code epoch %0d retired at %0d after %0d live polls", epoch - 2,
                 retired_at[epoch-2], polls);
      end

      // shadow writes under traffic, then the commit once the phase head is in
      tb.u_apb.replay($sformatf("%s/epoch%0d.txt", case_dir, epoch), 0);
      rows_of[epoch] = tb.u_apb.shadow_rows;
      while (!code_lines_taken(
          CODE_PHASE_FIRST[epoch-1] - CODE_TAIL_LINES - 1
      )) begin
        @(posedge tb.clk);
        if (cycle > tb.max_cycles) break;
      end
      request_cycle = cycle;
      $display("FIGURE commit_code epoch %0d R %0d requested at %0d with %0d jobs in flight",
               epoch, rows_of[epoch], request_cycle, in_flight);
      tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, data, error);
      if (error) tb_error($sformatf("the commit of epoch %0d was refused", epoch));
      released = 0;
      forever begin
        tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
        if (data[UGR_COMMIT_STATUS_WAITING_LSB])
          tb_error($sformatf(
                   "the commit of epoch %0d waits although the epoch before retired", epoch));
        if (!released && (cycle >= request_cycle + STRADDLE_DELAY || !data[UGR_COMMIT_STATUS_BUSY_LSB])) begin
          code_hold(CODE_PHASE_FIRST[epoch-1]);
          released = 1;
        end
        if (!data[UGR_COMMIT_STATUS_BUSY_LSB]) break;
        if (cycle > tb.max_cycles) begin
          tb_error($sformatf("the commit of epoch %0d never finished", epoch));
          break;
        end
      end
      if (data[UGR_COMMIT_STATUS_ERROR_LSB])
        tb_error($sformatf("the commit of epoch %0d ended with an error", epoch));
      tb.u_apb.read(UGR_REG_EPOCH, data);
      slot_of[epoch] = int'(data[UGR_EPOCH_SLOT_LSB+:UGR_EPOCH_SLOT_W]);
      if (data[UGR_EPOCH_NUMBER_LSB+:UGR_EPOCH_NUMBER_W] != 16'(epoch) || !data[UGR_EPOCH_VALID_LSB])
        tb_error($sformatf("EPOCH reads %h after the commit of epoch %0d", data, epoch));
      $display("FIGURE commit_code epoch %0d swapped in by %0d into slot %0d", epoch, swap_hi(epoch
               ), slot_of[epoch]);
      code_hold(epoch == CODE_EPOCHS ? -1 : CODE_PHASE_FIRST[epoch] - CODE_TAIL_LINES);
    end
    wait_retired(CODE_EPOCHS - 1, retired_at[CODE_EPOCHS-1], live_at[CODE_EPOCHS-1], polls);
    finish_traffic();
    code_watch = 0;

    // R changes at every commit, and epoch 4 reuses the slot of epoch 1
    for (int epoch = 2; epoch <= CODE_EPOCHS; epoch++) begin
      if (rows_of[epoch] == rows_of[epoch-1])
        tb_error($sformatf("epochs %0d and %0d have the same R", epoch - 1, epoch));
    end
    if (slot_of[4] != slot_of[1] || slot_of[1] == slot_of[2] || slot_of[2] == slot_of[3] ||
        slot_of[3] == slot_of[1])
      tb_error($sformatf(
               "slots %0d %0d %0d %0d, expected epoch 4 in the slot of epoch 1",
               slot_of[1],
               slot_of[2],
               slot_of[3],
               slot_of[4]
               ));

    // every read of a job carries the C of its own epoch
    foreach (tb.u_sb.cpl_log[i]) begin
      int c = tb.u_sb.cpl_log[i].chan;
      int index = tb.u_sb.cpl_log[i].index;
      int epoch = tb.u_sb.cpl_log[i].epoch;
      if (epoch < 1 || epoch > CODE_EPOCHS) continue;
      expected_cols = rows_of[epoch] + int'(INFO_COLS);
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) soft_of[epoch]++;
      if (tb.u_sb.cpl_log[i].cycle > last_of[epoch]) last_of[epoch] = tb.u_sb.cpl_log[i].cycle;
      if (!code_read_cols[c].exists(index)) continue;
      foreach (code_read_cols[c][index][k])
      if (code_read_cols[c][index][k] != expected_cols)
        tb_error($sformatf(
                 "channel %0d line %0d of epoch %0d: read %0d carries %0d columns, expected %0d",
                 c,
                 index + 1,
                 epoch,
                 k,
                 code_read_cols[c][index][k],
                 expected_cols
                 ));
    end

    // jobs of every epoch ran soft, outlived the next swap, and none completed after RETIRED
    for (int epoch = 1; epoch <= CODE_EPOCHS; epoch++) begin
      int count = 0;
      if (tb.u_sb.epoch_completions.exists(epoch)) count = tb.u_sb.epoch_completions[epoch];
      $display("FIGURE commit_code epoch %0d R %0d completions %0d soft %0d last %0d", epoch,
               rows_of[epoch], count, soft_of[epoch], last_of[epoch]);
      if (soft_of[epoch] == 0) tb_error($sformatf("no SOFT completion in epoch %0d", epoch));
      if (epoch < CODE_EPOCHS && last_of[epoch] <= swap_hi(epoch + 1))
        tb_error($sformatf(
                 "no job of epoch %0d was live across the swap to epoch %0d", epoch, epoch + 1));
      if (epoch < CODE_EPOCHS) begin
        if (last_of[epoch] > retired_at[epoch] + QUEUE_SLACK)
          tb_error($sformatf(
                   "a job of epoch %0d completed at %0d, after RETIRED read 1 at %0d",
                   epoch,
                   last_of[epoch],
                   retired_at[epoch]
                   ));
        if (live_at[epoch] > last_of[epoch] + QUEUE_SLACK)
          tb_error($sformatf(
                   "RETIRED read epoch %0d live at %0d, after its last job at %0d",
                   epoch,
                   live_at[epoch],
                   last_of[epoch]
                   ));
      end
    end
    for (int c = 0; c < NUM_CHANS; c++) begin
      for (int phase = 0; phase < CODE_EPOCHS - 1; phase++) begin
        for (int k = 1; k <= CODE_TAIL_LINES; k++) begin
          int index = CODE_PHASE_FIRST[phase+1] - k;
          foreach (tb.u_sb.cpl_log[i])
          if (tb.u_sb.cpl_log[i].chan == c && tb.u_sb.cpl_log[i].index == index)
            $display(
                "FIGURE commit_code channel %0d line %0d of epoch %0d pages: epoch %0d %s",
                c,
                index + 1,
                phase + 1,
                tb.u_sb.cpl_log[i].epoch,
                status_name(
                    tb.u_sb.cpl_log[i].status
                )
            );
        end
      end
    end

    // some pages of the old code were admitted after each swap
    for (int phase = 0; phase < CODE_EPOCHS - 1; phase++) begin
      int crossed = 0;
      foreach (tb.u_sb.cpl_log[i])
      if (tb.u_sb.cpl_log[i].index >= CODE_PHASE_FIRST[phase+1] - CODE_TAIL_LINES &&
          tb.u_sb.cpl_log[i].index < CODE_PHASE_FIRST[phase+1] &&
          tb.u_sb.cpl_log[i].epoch == phase + 2)
        crossed++;
      $display("FIGURE commit_code epoch %0d pages admitted in epoch %0d: %0d", phase + 1,
               phase + 2, crossed);
      if (crossed == 0)
        tb_error($sformatf("no page of epoch %0d was admitted in epoch %0d", phase + 1, phase + 2));
    end
  endtask

  // soft-path targets of the specification
  localparam int SOFT_CYCLES_LIMIT = 4915;
  localparam real USER_BITS = 4096.0 * 8.0;
  localparam real CLOCK_HZ = 450.0e6;

  function automatic int planes_in_buffer();
    return int'(NUM_SEGS) / ((page_cols + int'(SEG_LINES) - 1) / int'(SEG_LINES));
  endfunction

  function automatic int jobs_admitted();
    int count = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (tag_live[t] && job_reads[t].size() > 0) count++;
    return count;
  endfunction

  // Every segment is back when the buffer takes exactly as many planes as it has. Reads are
  // held, so nothing completes while the lines from first_line on are accepted and admitted.
  task automatic fill_buffer_check(string after);
    int     admitted = -1;
    longint still = cycle;
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 1);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    while (cycle - still < 3000) begin
      @(posedge tb.clk);
      if (jobs_admitted() != admitted) begin
        admitted = jobs_admitted();
        still = cycle;
      end
      if (cycle > tb.max_cycles) break;
    end
    $display("FIGURE fill %s admitted %0d planes %0d in_flight %0d", after, admitted,
             planes_in_buffer(), in_flight);
    if (admitted != planes_in_buffer())
      tb_error($sformatf(
               "%s: %0d jobs were admitted into a buffer of %0d planes",
               after,
               admitted,
               planes_in_buffer()
               ));
    if (in_flight <= admitted) tb_error($sformatf("%s: the buffer was not the limit", after));
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
  endtask

  // strobe pairs of a page type, as the configuration wrote them
  task automatic soft_pairs(int ptype, output int pairs);
    logic [APB_DATA_W-1:0] data;
    tb.u_apb.read(UGR_WIN_LLR_CFG + APB_ADDR_W'(ptype * UGR_WIN_LLR_CFG_PTYPE_STRIDE), data);
    pairs = int'(data[UGR_LLR_CFG_PAIRS_LSB+:UGR_LLR_CFG_PAIRS_W]);
  endtask

  // SOFT completions for every strobe pair count, with backpressure everywhere
  task automatic run_soft();
    int per_pairs[4] = '{default: 0};
    int pairs;
    random_backpressure();
    run_plain();
    foreach (tb.u_sb.cpl_log[i]) begin
      if (tb.u_sb.cpl_log[i].status != CPL_SOFT) continue;
      soft_pairs(int'(req_lines[tb.u_sb.cpl_log[i].chan][tb.u_sb.cpl_log[i].index].req.ptype),
                 pairs);
      per_pairs[pairs]++;
    end
    for (int p = 1; p <= 3; p++) begin
      $display("FIGURE soft completions with P = %0d: %0d", p, per_pairs[p]);
      if (per_pairs[p] == 0) tb_error($sformatf("no SOFT completion read %0d strobe pairs", p));
    end
  endtask

  // A commit swaps in epoch 2 while the first job of channel 0 has its stage-T read out, so
  // its soft read, LLRs and decode must still come from epoch 1.
  task automatic run_soft_commit();
    localparam int T_READ = 2;
    tag_t  tag = line_tag(0, 0);
    swap_t swap;
    bit    refused;
    int    epoch = -1;
    cpl_status_e status;

    tb.set_sequencers(3000, 3000, 1, 1, 0, 100, 100);
    boot();
    start_script();
    while (job_reads[tag].size() <= T_READ || !tag_live[tag]) begin
      @(posedge tb.clk);
      if (cycle > 400_000) begin
        tb_error("the soft job never issued its stage-T read");
        break;
      end
    end
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    wait_commit_done("commit of epoch 2");
    finish_traffic();

    foreach (tb.u_sb.cpl_log[i]) begin
      if (tb.u_sb.cpl_log[i].chan == 0 && tb.u_sb.cpl_log[i].index == 0) begin
        epoch  = tb.u_sb.cpl_log[i].epoch;
        status = tb.u_sb.cpl_log[i].status;
      end
    end
    if (!find_swap(2, swap)) tb_error("no swap to epoch 2 was seen");
    else if (job_read_cycles[tag].size() <= T_READ + 1) tb_error("the job issued no soft read");
    else begin
      $display("FIGURE soft_commit stage_t_read %0d swap %0d to %0d soft_read %0d",
               job_read_cycles[tag][T_READ], swap.lo, swap.hi, job_read_cycles[tag][T_READ+1]);
      if (swap.lo < job_read_cycles[tag][T_READ-1] || swap.hi > job_read_cycles[tag][T_READ+1])
        tb_error("the swap did not fall between the last retry read and the soft read");
    end
    if (epoch != 1 || status != CPL_SOFT)
      tb_error(
          $sformatf(
          "the job completed %s in epoch %0d, expected SOFT in epoch 1", status_name(status), epoch
          ));
    if (!tb.u_sb.epoch_completions.exists(2)) tb_error("no job ran in epoch 2");
  endtask

  // Channel 2 aborted with both soft jobs decoding at a fixed 60 iterations and a hard page
  // half landed; then the buffer must take all its planes again and the soft jobs after run.
  task automatic run_soft_abort();
    localparam int CHAN = 2;
    localparam int SOFT_READS = 4;
    // 60 fixed iterations of 725 circulants at two per cycle cannot end sooner
    localparam longint DECODE_MIN = 60 * 362;
    int     first_line                   [NUM_CHANS] = '{4, 4, 3, 4};
    int     done_before                  [NUM_CHANS];
    tag_t   soft_tags                    [        2];
    tag_t   half_tag = line_tag(CHAN, 2);
    longint abort_cycle;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.set_order_random(0);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = first_line[c];
    tb.u_req.hold_from[CHAN] = 2;
    soft_tags[0] = line_tag(CHAN, 0);
    soft_tags[1] = line_tag(CHAN, 1);
    boot();
    start_script();
    while (reads_done[soft_tags[0]] < SOFT_READS || reads_done[soft_tags[1]] < SOFT_READS) begin
      @(posedge tb.clk);
      if (cycle > 400_000) begin
        tb_error("the soft jobs of channel 2 never finished their strobe reads");
        break;
      end
    end

    // the hard page of the third job streams slowly and is caught halfway
    tb.g_seq[CHAN].u_bfm.rate_den = 4;
    tb.u_req.hold_from[CHAN] = first_line[CHAN];
    while (!(tb.g_seq[CHAN].u_bfm.current != null && tb.g_seq[CHAN].u_bfm.current.id.tag == half_tag &&
             tb.g_seq[CHAN].u_bfm.beat_data.size() < page_cols * int'(BEATS_PER_COL) / 2)) begin
      @(posedge tb.clk);
      if (cycle > 600_000) begin
        tb_error("the third job's page never started");
        break;
      end
    end
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    abort_channel(CHAN, abort_cycle);
    foreach (soft_tags[i]) begin
      $display("FIGURE soft_abort tag %0d cycles_after_soft_read %0d decode_cannot_end_before %0d",
               soft_tags[i], abort_cycle - job_last_event[soft_tags[i]], DECODE_MIN);
      if (!tag_live[soft_tags[i]]) tb_error("a soft job completed before the abort");
      else if (abort_cycle - job_last_event[soft_tags[i]] < DECODE_MIN)
        abort_class[soft_tags[i]] = ABORT_MUST;
      else tb_error("the abort came after a soft decode could have ended");
    end
    tb.g_seq[CHAN].u_bfm.rate_den = 1;
    wait_chan_idle(CHAN);
    $display("FIGURE soft_abort abort_to_idle cycles %0d", cycle - abort_cycle);
    tb.u_apb.chan_enable(4'(1 << CHAN));
    wait_cycles(4000);
    others_flowing(CHAN, done_before, "after the abort");
    for (int c = 0; c < NUM_CHANS; c++) wait_chan_idle(c);
    fill_buffer_check("after the abort");
    finish_traffic();
    if (tb.u_sb.status_count[CPL_ABORTED] < 3) tb_error("fewer than three jobs ended ABORTED");
  endtask

  // A malformed strobe read, a stage-S timeout, an erased page and a failed stage-T read,
  // then the buffer must take all its planes again.
  task automatic run_soft_fail();
    int first_line[NUM_CHANS] = '{3, 3, 3, 3};
    boot();
    // long enough that no read waiting behind the pages of others times out
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 8);
    plan_fails('{INJ_SHORT, INJ_HANG, INJ_LONG}, '{5, 0, 2});
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = first_line[c];
    start_script();
    for (int c = 0; c < NUM_CHANS; c++)
      for (int i = 0; i < first_line[c]; i++) wait_until_done(c, i, "before the fill");
    fails_done();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 0);
    fill_buffer_check("after the failed reads");
    finish_traffic();
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 1);
    read_counter(UGR_REG_ERR_MALFORMED, "ERR_MALFORMED", 2);
  endtask

  function automatic void hold_soft_all(bit value);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold_soft(c, value);
  endfunction

  // strobes of four channels merged at the rated input, all at once
  task automatic run_soft_merge();
    bit stalled = 0;
    tb.set_sequencers(500, 500, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    hold_soft_all(1);
    boot();
    start_script();
    for (int c = 0; c < NUM_CHANS; c++) begin
      while (!tb.sequencer_has_ready_soft(
          c
      )) begin
        @(posedge tb.clk);
        if (cycle > 400_000) break;
      end
      if (!tb.sequencer_has_ready_soft(c))
        tb_error($sformatf("channel %0d has no soft read to send", c));
    end
    tb.clear_stall_counts();
    hold_soft_all(0);
    finish_traffic();
    for (int c = 0; c < NUM_CHANS; c++) begin
      $display("FIGURE soft_merge sense_port %0d stall_cycles %0d", c, tb.stall_cycles(c));
      if (tb.stall_cycles(c) != 0) stalled = 1;
    end
    if (stalled) tb_error("sense ports stalled while four channels merged strobes");
  endtask

  // soft decode rate at a fixed 10 iterations, from the spacing of SOFT completions, with
  // calibration enabled at K = 0 when calibrate is set
  task automatic run_soft_throughput(bit calibrate = 0);
    longint times[$];
    longint per_codeword;
    real    rate;
    tb.set_sequencers(2000, 3000, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    tb.u_dram.aw_ready_pct = 75;
    tb.u_dram.w_ready_pct  = 75;
    $display("FIGURE soft_throughput_setup tR 2000 to 3000 cycles, fixed 10 iterations");
    boot();
    if (calibrate) begin
      tb.u_sb.cal_enabled = 1;
      tb.u_sb.cal_flags_unknown = 1;
      tb.u_apb.write(UGR_REG_CAL_CTRL, UGR_CAL_CTRL_RESET | (32'(1) << UGR_CAL_CTRL_ENABLE_LSB));
    end
    start_script();
    finish_traffic();
    if (calibrate) cal_share_check();
    foreach (tb.u_sb.cpl_log[i])
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) times.push_back(tb.u_sb.cpl_log[i].cycle);
    if (times.size() < 8) begin
      tb_error($sformatf("only %0d SOFT completions to measure", times.size()));
      return;
    end
    times.sort();
    per_codeword = (times[$] - times[0]) / (longint'(times.size()) - 1);
    rate = USER_BITS * CLOCK_HZ / real'(per_codeword) / 1.0e9;
    $display("FIGURE soft_throughput codewords %0d cycles_per_codeword %0d limit %0d gbps %0.2f",
             times.size(), per_codeword, SOFT_CYCLES_LIMIT, rate);
    if (per_codeword > longint'(SOFT_CYCLES_LIMIT))
      tb_error($sformatf("soft decoding took %0d cycles per codeword", per_codeword));
  endtask

  // soft load and drain windows, seen at the ports
  typedef struct {
    longint first;
    longint last;
  } span_t;

  localparam longint LIMIT_DECODE_SPACING = 750;

  logic [STROBE_W-1:0] port_strobes[NUM_TAGS];
  int port_reads_ended[NUM_TAGS] = '{default: 0};
  longint port_read_end[NUM_TAGS] = '{default: 0};
  longint port_soft_end[NUM_TAGS] = '{default: -1};
  longint port_hard_ends[NUM_TAGS][$];
  span_t hard_spans[$];
  span_t soft_spans[$];
  longint limit_decode_ends[$];
  longint bf_decodes = 0;
  longint bf_iterations = 0;
  int uncounted = 0;

  always @(posedge tb.clk) begin
    tag_t t;
    if (tb.rst_n) begin
      for (int c = 0; c < NUM_CHANS; c++) begin
        if (tb.req_valid[c] && tb.req_ready[c]) begin
          t = tb.req_data[c].tag;
          port_reads_ended[t] = 0;
          port_soft_end[t] = -1;
          port_hard_ends[t].delete();
        end

        if (tb.rd_valid[c] && tb.rd_ready[c] && tb.rd_data[c].cmd == RD_READ)
          port_strobes[tb.rd_data[c].id.tag] = tb.rd_data[c].strobes;

        if (tb.sense_tvalid[c] && tb.sense_tready[c] && tb.sense_tlast[c] &&
            tb.sense_tuser[c].kind == SENSE_PAGE) begin
          t = tb.sense_tid[c].tag;
          if (tb.sense_tuser[c].strobe == port_strobes[t] - 1'b1) begin
            port_reads_ended[t]++;
            port_read_end[t] = cycle;
            if (port_strobes[t] > 1) port_soft_end[t] = cycle;
            else port_hard_ends[t].push_back(cycle);
          end
        end

        if (tb.cpl_valid[c] && tb.cpl_ready[c]) count_decodes(tb.cpl_data[c]);
      end
    end
  end

  // Every ugr_bf decode of a job counts, the failed ones at the iteration limit. A CLEAN page
  // has a zero load syndrome and runs no decode.
  function automatic void count_decodes(cpl_t cpl);
    tag_t   t = cpl.tag;
    longint limit = longint'(BF_ITER_LIMIT_DEFAULT);
    case (cpl.status)
      CPL_CLEAN: ;
      CPL_HARD: begin
        bf_decodes++;
        bf_iterations += longint'(cpl.iterations);
      end
      CPL_RETRY: begin
        bf_decodes += longint'(cpl.steps) + 1;
        bf_iterations += limit * longint'(cpl.steps) + longint'(cpl.iterations);
      end
      CPL_SOFT: begin
        bf_decodes += longint'(cpl.steps);
        bf_iterations += limit * longint'(cpl.steps);
        if (port_soft_end[t] >= 0) soft_spans.push_back('{first: port_soft_end[t], last: cycle});
        foreach (port_hard_ends[t][i]) limit_decode_ends.push_back(port_hard_ends[t][i]);
      end
      default:   uncounted++;
    endcase
    if ((cpl.status == CPL_CLEAN || cpl.status == CPL_HARD) && port_reads_ended[t] == 1)
      hard_spans.push_back('{first: port_read_end[t], last: cycle});
  endfunction

  // Rated hard traffic with soft jobs decoding and draining. Every hard codeword must complete
  // within the hard latency limit, and no port may stall. The rated case must also meet the
  // conditions of the limit and put hard codewords inside the soft windows.
  task automatic run_latency_soft(bit rated);
    bit     stalled = 0;
    int     overlapped = 0;
    int     after_soft = 0;
    longint last_soft = 0;
    longint spacing = -1;
    real    average_iterations;

    tb.set_sequencers(2000, 3000, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    tb.u_dram.aw_ready_pct  = 75;
    tb.u_dram.w_ready_pct   = 75;
    tb.u_dram.b_latency_min = 10;
    tb.u_dram.b_latency_max = 30;
    boot();
    start_script();
    finish_traffic();

    for (int c = 0; c < NUM_CHANS; c++) begin
      $display("FIGURE sense_port %0d stall_cycles %0d", c, tb.stall_cycles(c));
      if (tb.stall_cycles(c) != 0) stalled = 1;
    end
    $display(
        "FIGURE hard_latency_with_soft average %0d maximum %0d limit %0d codewords %0d soft %0d",
        tb.u_sb.average_latency(), tb.u_sb.hard_latency_max, HARD_LATENCY_LIMIT,
        tb.u_sb.hard_latency_count, tb.u_sb.status_count[CPL_SOFT]);

    foreach (soft_spans[i]) if (soft_spans[i].last > last_soft) last_soft = soft_spans[i].last;
    foreach (hard_spans[i]) begin
      bit inside_window = 0;
      foreach (soft_spans[j])
      if (hard_spans[i].first < soft_spans[j].last && soft_spans[j].first < hard_spans[i].last)
        inside_window = 1;
      if (inside_window) overlapped++;
      if (hard_spans[i].first > last_soft) after_soft++;
    end
    $display("FIGURE hard_in_soft_window codewords %0d of %0d windows %0d after_last_soft %0d",
             overlapped, hard_spans.size(), soft_spans.size(), after_soft);

    average_iterations = (bf_decodes > 0) ? real'(bf_iterations) / real'(bf_decodes) : 0.0;
    limit_decode_ends.sort();
    for (int i = 1; i < limit_decode_ends.size(); i++) begin
      if (spacing < 0 || limit_decode_ends[i] - limit_decode_ends[i-1] < spacing)
        spacing = limit_decode_ends[i] - limit_decode_ends[i-1];
    end
    $display("FIGURE bf_decodes %0d average_iterations %0.2f at_limit %0d minimum_spacing %0d",
             bf_decodes, average_iterations, limit_decode_ends.size(), spacing);

    if (stalled) tb_error("sense ports stalled");
    if (tb.u_sb.status_count[CPL_SOFT] == 0) tb_error("no soft job completed");
    if (soft_spans.size() != tb.u_sb.status_count[CPL_SOFT])
      tb_error($sformatf(
               "%0d SOFT completions but %0d soft reads seen ending",
               tb.u_sb.status_count[CPL_SOFT],
               soft_spans.size()
               ));
    if (tb.u_sb.hard_latency_count == 0) tb_error("no hard codeword was measured");
    if (tb.u_sb.hard_latency_max > longint'(HARD_LATENCY_LIMIT))
      tb_error($sformatf("a hard codeword took %0d cycles", tb.u_sb.hard_latency_max));
    if (!rated) return;

    if (uncounted > 0)
      tb_error($sformatf("%0d completions whose decodes cannot be counted", uncounted));
    if (average_iterations > 3.0)
      tb_error($sformatf("ugr_bf averaged %0.2f iterations, above the rated 3", average_iterations
               ));
    if (spacing >= 0 && spacing < LIMIT_DECODE_SPACING)
      tb_error($sformatf(
               "two reads feeding decodes at the iteration limit ended %0d cycles apart", spacing));
    if (overlapped == 0) tb_error("no hard codeword overlapped a soft load or drain");
    if (after_soft == 0) tb_error("hard traffic ended before the last SOFT completion");
  endtask

  function automatic bit line_done(int c, int index);
    return line_state[c].size() > index && line_state[c][index] == LINE_DONE;
  endfunction

  task automatic wait_until_done(int c, int index, string what);
    longint start = cycle;
    while (!line_done(
        c, index
    )) begin
      @(posedge tb.clk);
      if (cycle - start > 300_000) begin
        tb_error($sformatf("channel %0d line %0d (%s) never completed", c, index + 1, what));
        return;
      end
    end
  endtask

  // The job of channel 0 line 1 hits the entry of line 0 and is held in escalation while
  // channel 1 writes four other keys of the set, the last while the buffer is full. Its own
  // update then takes the least recently used way, so line 2 hits it and channel 1 line 4,
  // whose key was evicted, misses.
  task automatic run_history_evict();
    tag_t x_tag = line_tag(0, 1);
    tag_t d_tag = line_tag(1, 3);
    int first_line[NUM_CHANS] = '{0, 0, 0, 0};
    boot();
    tb.u_req.pause[1] = 1;
    tb.u_req.hold_from[1] = 4;
    tb.u_req.hold_from[2] = 0;
    tb.u_req.hold_from[3] = 0;
    start_script();
    wait_until_done(0, 0, "first write of the key");
    while (!(tag_live[x_tag] && job_index[x_tag] == 1 && job_reads[x_tag].size() > 0)) begin
      @(posedge tb.clk);
      if (cycle > 400_000) break;
    end
    tb.set_hold(0, 1);
    tb.u_req.pause[1] = 0;
    wait_until_done(1, 2, "third key of the set");
    while (!(tag_live[d_tag] && job_index[d_tag] == 3 && job_reads[d_tag].size() > 0)) begin
      @(posedge tb.clk);
      if (cycle > 600_000) break;
    end
    tb.set_hold(1, 1);

    // fill the buffer behind held reads
    for (int c = 2; c < NUM_CHANS; c++) begin
      tb.set_hold(c, 1);
      tb.u_req.hold_from[c] = -1;
    end
    wait_cycles(4000);
    $display("FIGURE evict admitted %0d planes %0d in_flight %0d", jobs_admitted(),
             planes_in_buffer(), in_flight);
    if (jobs_admitted() != planes_in_buffer() || in_flight <= jobs_admitted())
      tb_error("the sense buffer is not full");
    tb.set_hold(1, 0);
    wait_until_done(1, 3, "fourth key of the set");
    if (jobs_admitted() != planes_in_buffer()) tb_error("the buffer emptied before the eviction");
    tb.set_hold(0, 0);
    wait_until_done(0, 1, "the job whose entry was evicted");
    for (int c = 2; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    tb.u_req.hold_from[1] = -1;
    finish_traffic();
  endtask

  // per-die counters against the model's totals, then a clear of one die
  task automatic run_stats();
    logic [APB_DATA_W-1:0] data;
    run_plain();
    if (!tb.u_sb.stats_known) begin
      tb_error("the case gives no statistics");
      return;
    end
    stats_check();
    for (int d = 0; d < NUM_DIES; d++) begin
      $display("FIGURE stats die %0d codewords %0d corrected %0d iterations %0d", d,
               tb.u_sb.stats_expected[d][0], tb.u_sb.stats_expected[d][1],
               tb.u_sb.stats_expected[d][3]);
    end
    tb.u_apb.write(stat_address(0, 3), 32'h1234);
    for (int k = 0; k < STAT_COUNTERS; k++) begin
      tb.u_apb.read_check(stat_address(0, k), 0, '1, "die 0 after its clear");
      tb.u_apb.read_check(stat_address(1, k), tb.u_sb.stats_expected[1][k], '1,
                          "die 1 after the clear of die 0");
    end
  endtask

  // every counter of every die against the model
  task automatic stats_check();
    logic [APB_DATA_W-1:0] data;
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int k = 0; k < STAT_COUNTERS; k++) begin
        tb.u_apb.read(stat_address(d, k), data);
        if (data != tb.u_sb.stats_expected[d][k])
          tb_error($sformatf(
                   "die %0d counter %0d reads %0d, the model gives %0d",
                   d,
                   k,
                   data,
                   tb.u_sb.stats_expected[d][k]
                   ));
      end
    end
  endtask

  // strobe count and step of every soft read, by channel and request line
  typedef struct {
    int strobes;
    int step;
  } soft_read_t;
  soft_read_t soft_reads[NUM_CHANS][int][$];
  int soft_reads_taken = 0;
  longint read_taken_cycle = 0;

  always @(posedge tb.clk) begin
    tag_t t;
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (tb.rd_valid[c] && tb.rd_ready[c] && tb.rd_data[c].cmd == RD_READ) begin
        read_taken_cycle = cycle;
        if (tb.rd_data[c].strobes > 1) begin
          t = tb.rd_data[c].id.tag;
          soft_reads[c][job_index[t]].push_back('{strobes: int'(tb.rd_data[c].strobes),
                                                step: int'(tb.rd_data[c].step)});
          soft_reads_taken++;
        end
      end
    end
  end

  // Soft jobs of every page type, page type 0 at three strobe pairs. Each soft read must carry
  // its page type's strobe count and step, and each page type must end SOFT and UNCORRECTABLE
  // at stage S as often as the model says.
  task automatic run_soft_page_types();
    logic [APB_DATA_W-1:0] data;
    int pairs[NUM_PTYPES];
    int step[NUM_PTYPES];
    int rows[NUM_PTYPES];
    int expected[NUM_PTYPES][2] = '{default: 0};
    int seen[NUM_PTYPES][2] = '{default: 0};
    int p;
    int outcome;
    bit reached;
    cpl_expect_t exp;
    random_backpressure();
    run_plain();
    for (int k = 0; k < NUM_PTYPES; k++) begin
      tb.u_apb.read(UGR_WIN_LLR_CFG + APB_ADDR_W'(k * UGR_WIN_LLR_CFG_PTYPE_STRIDE), data);
      pairs[k] = int'(data[UGR_LLR_CFG_PAIRS_LSB+:UGR_LLR_CFG_PAIRS_W]);
      step[k]  = int'(data[UGR_LLR_CFG_STEP_LSB+:UGR_LLR_CFG_STEP_W]);
      tb.u_apb.read(UGR_WIN_RETRY_CFG + APB_ADDR_W'(k * UGR_WIN_RETRY_CFG_PTYPE_STRIDE), data);
      rows[k] = int'(data[UGR_RETRY_CFG_ROWS_LSB+:UGR_RETRY_CFG_ROWS_W]);
    end

    // jobs that the model takes to stage S
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) begin
        p = int'(req_lines[c][i].req.ptype);
        exp = tb.u_sb.expects[c][i][0];
        // without a failed read, stage S follows every retry row and one stage-T read
        reached = exp.status == CPL_SOFT ||
            (exp.status == CPL_UNCORRECTABLE && exp.flags == 0 && exp.steps == rows[p] + 2);
        outcome = (exp.status == CPL_SOFT) ? 0 : 1;
        if (reached) expected[p][outcome]++;
        if (!soft_reads[c].exists(i)) begin
          if (reached) tb_error($sformatf("channel %0d line %0d issued no soft read", c, i + 1));
          continue;
        end
        if (!reached || soft_reads[c][i].size() != 1)
          tb_error($sformatf(
                   "channel %0d line %0d issued %0d soft reads, the model %0d",
                   c,
                   i + 1,
                   soft_reads[c][i].size(),
                   reached
                   ));
        foreach (soft_reads[c][i][r]) begin
          if (soft_reads[c][i][r].strobes != 2 * pairs[p] || soft_reads[c][i][r].step != step[p])
            tb_error($sformatf(
                     "channel %0d line %0d, page type %0d: %0d strobes at step %0d, expected %0d at %0d",
                     c,
                     i + 1,
                     p,
                     soft_reads[c][i][r].strobes,
                     soft_reads[c][i][r].step,
                     2 * pairs[p],
                     step[p]
                     ));
        end
      end
    end

    // outcomes of the jobs that read strobes
    foreach (tb.u_sb.cpl_log[i]) begin
      if (!soft_reads[tb.u_sb.cpl_log[i].chan].exists(tb.u_sb.cpl_log[i].index)) continue;
      p = int'(req_lines[tb.u_sb.cpl_log[i].chan][tb.u_sb.cpl_log[i].index].req.ptype);
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) seen[p][0]++;
      else if (tb.u_sb.cpl_log[i].status == CPL_UNCORRECTABLE) seen[p][1]++;
    end
    for (int k = 0; k < NUM_PTYPES; k++) begin
      $display("FIGURE page type %0d, %0d strobes: SOFT %0d, UNCORRECTABLE %0d (model %0d, %0d)",
               k, 2 * pairs[k], seen[k][0], seen[k][1], expected[k][0], expected[k][1]);
      if (seen[k][0] != expected[k][0] || seen[k][1] != expected[k][1])
        tb_error($sformatf("page type %0d soft outcomes differ from the model", k));
    end
    if (pairs[0] < 2 || expected[0][0] == 0 || expected[0][1] == 0)
      tb_error(
          "the case lacks page-type-0 soft jobs that succeed and fail at four or more strobes");
  endtask

  // Lines of each channel in the refill case: per stage, eleven fill lines on every channel,
  // and on the stage's own channel the failing job and five soft jobs ahead of them.
  localparam int REFILL_FILL_LINES = 11;
  localparam int REFILL_SOFT_LINES = 5;
  localparam int REFILL_OWN_LINES = 1 + REFILL_SOFT_LINES;

  function automatic int refill_end(int c, int stage);
    return REFILL_FILL_LINES * (stage + 1) + (c <= stage ? REFILL_OWN_LINES : 0);
  endfunction

  function automatic int line_reads(int c, int index);
    tag_t t = line_tag(c, index);
    if (line_done(c, index)) return -1;
    if (!tag_live[t] || job_chan[t] != c || job_index[t] != index) return 0;
    return job_reads[t].size();
  endfunction

  // Soft reads are held while the soft jobs of one channel reach stage S, so exactly as many
  // of them as there are soft slots may issue one.
  task automatic soft_slot_check(int c, int first, string after);
    int taken = soft_reads_taken;
    bit waiting;
    longint start = cycle;
    hold_soft_all(1);
    tb.u_req.hold_from[c] = first + REFILL_SOFT_LINES;
    do begin
      @(posedge tb.clk);
      waiting = 0;
      for (int i = first; i < first + REFILL_SOFT_LINES; i++) begin
        if (line_reads(c, i) >= 0 && line_reads(c, i) < 3) waiting = 1;
      end
    end while ((waiting || cycle - read_taken_cycle < 8000) && cycle - start < 300_000);
    $display("FIGURE %s: %0d soft reads held", after, soft_reads_taken - taken);
    if (waiting) tb_error($sformatf("%s: a soft job never reached stage S", after));
    if (soft_reads_taken - taken != int'(SOFT_SLOTS))
      tb_error($sformatf(
               "%s: %0d soft reads with %0d soft slots", after, soft_reads_taken - taken, SOFT_SLOTS
               ));
    hold_soft_all(0);
    for (int i = first; i < first + REFILL_SOFT_LINES; i++) wait_until_done(c, i, after);
  endtask

  // every plane back after the jobs of one stage, with the fill lines of that stage
  task automatic refill_buffer_check(int stage, string after);
    int     admitted = -1;
    longint still = cycle;
    for (int c = 0; c < NUM_CHANS; c++) begin
      tb.set_hold(c, 1);
      tb.u_req.hold_from[c] = refill_end(c, stage);
    end
    while (cycle - still < 3000 && cycle < tb.max_cycles) begin
      @(posedge tb.clk);
      if (jobs_admitted() != admitted) begin
        admitted = jobs_admitted();
        still = cycle;
      end
    end
    $display("FIGURE fill %s admitted %0d planes %0d in_flight %0d", after, admitted,
             planes_in_buffer(), in_flight);
    if (admitted != planes_in_buffer())
      tb_error($sformatf(
               "%s: %0d jobs were admitted into a buffer of %0d planes",
               after,
               admitted,
               planes_in_buffer()
               ));
    if (in_flight <= admitted) tb_error($sformatf("%s: the buffer was not the limit", after));
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    for (int c = 0; c < NUM_CHANS; c++) begin
      for (int i = 0; i < refill_end(c, stage); i++) wait_until_done(c, i, after);
    end
  endtask

  // The failures of top_soft_fail one at a time, channel 0 to 3, each followed by a soft-slot
  // check and a buffer fill.
  task automatic run_soft_fail_refill();
    string after;
    int    own;
    boot();
    plan_fails('{INJ_SHORT, INJ_HANG, INJ_LONG}, '{5, 0, 2});
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = 0;
    start_script();
    for (int stage = 0; stage < NUM_CHANS; stage++) begin
      own   = REFILL_FILL_LINES * stage;
      after = $sformatf("after the failure on channel %0d", stage);

      // the hung strobe read of channel 1 needs the sense timeout
      if (stage == 1) tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 8);
      tb.u_req.hold_from[stage] = own + 1;
      wait_until_done(stage, own, "failing job");
      if (stage == 1) tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 0);

      soft_slot_check(stage, own + 1, after);
      refill_buffer_check(stage, after);
    end
    fails_done();
    finish_traffic();
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 1);
    read_counter(UGR_REG_ERR_MALFORMED, "ERR_MALFORMED", 2);
  endtask

  // Five keys of one history set in five phases. Each phase starts once the one before has
  // completed, and inside a phase the channels are let go in a random order with random gaps,
  // which the case makes irrelevant.
  localparam int HISTORY_PHASES = 5;

  task automatic run_history_order();
    int phase_end[HISTORY_PHASES][NUM_CHANS] = '{
        '{1, 1, 1, 1},
        '{4, 4, 4, 4},
        '{5, 5, 5, 5},
        '{7, 7, 7, 7},
        '{7, 7, 7, 8}
    };
    longint first_read[$];
    int channels[$] = '{0, 1, 2, 3};
    string order;
    tag_t t;
    random_backpressure();
    tb.set_order_random(1);
    boot();
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = 0;
    start_script();
    for (int phase = 0; phase < HISTORY_PHASES; phase++) begin
      channels.shuffle();
      foreach (channels[k]) begin
        wait_cycles($urandom_range(0, 1500));
        tb.u_req.hold_from[channels[k]] = phase_end[phase][channels[k]];
      end
      for (int c = 0; c < NUM_CHANS; c++) begin
        for (int i = 0; i < phase_end[phase][c]; i++) begin
          wait_until_done(c, i, $sformatf("phase %0d", phase + 1));
        end
      end

      // lines of the phase in the order of their stage-H reads
      first_read.delete();
      for (int c = 0; c < NUM_CHANS; c++) begin
        for (int i = (phase > 0) ? phase_end[phase-1][c] : 0; i < phase_end[phase][c]; i++) begin
          t = line_tag(c, i);
          first_read.push_back(job_first_read[t] * 64 + longint'(c) * 16 + longint'(i));
        end
      end
      first_read.sort();
      order = "";
      foreach (first_read[k]) begin
        order = {order, $sformatf(" %0d.%0d", first_read[k] % 64 / 16, first_read[k] % 16 + 1)};
      end
      $display("FIGURE history phase %0d order%s", phase + 1, order);
    end
    finish_traffic();
  endtask

  // handshakes of the meeting tests, by cycle
  longint apb_write_at  [int];
  longint cpl_taken_at  [ NUM_TAGS] = '{default: -1};
  longint req_first_at  [NUM_CHANS] = '{default: -1};
  bit     req_watch = 0;
  bit     req_held_at   [NUM_CHANS]                  [longint];

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.apb_psel && tb.apb_penable && tb.apb_pready && tb.apb_pwrite &&
        !tb.apb_pslverr)
      apb_write_at[int'(tb.apb_paddr)] = cycle;
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (tb.rst_n && tb.cpl_valid[c] && tb.cpl_ready[c]) cpl_taken_at[tb.cpl_data[c].tag] = cycle;
      if (tb.rst_n && tb.req_valid[c] && tb.req_ready[c] && req_first_at[c] < 0)
        req_first_at[c] = cycle;
      if (req_watch && tb.req_valid[c] && !tb.req_ready[c] && (tb.req_valid & tb.req_ready) == '0)
        req_held_at[c][cycle] = 1;
    end
  end

  function automatic req_t request_again(int c, int index);
    req_t again = req_lines[c][index].req;
    again.page   = again.page ^ PAGE_W'(4);
    again.bucket = ~again.bucket;
    return again;
  endfunction

  task automatic wait_dups(int count, string what);
    longint start = cycle;
    while (dups_accepted < count) begin
      @(posedge tb.clk);
      if (cycle - start > 4 * longint'(count) + 1000) begin
        tb_error($sformatf("%s: %0d of %0d requests taken", what, dups_accepted, count));
        return;
      end
    end
  endtask

  // Channel 1 presents the tag of channel 0's first job in the cycle that job's completion is
  // taken, and then its own first line, which carries the same tag.
  task automatic run_tag_handshake();
    tag_t   tag = line_tag(0, 0);
    longint handshake;
    longint start;

    tb.u_req.retag(1, 0, tag);
    tb.u_sb.retag(1, 0, tag);
    tb.u_req.hold_from[1] = 0;
    tb.u_sb.cpl_ready_pct = 100;
    boot();
    cpl_hold[tag] = 1'b1;
    start_script();
    while (!(tb.cpl_valid[0] && tb.cpl_data[0].tag == tag)) begin
      @(posedge tb.clk);
      if (cycle > 400_000) begin
        tb_error("the first job of channel 0 never presented its completion");
        break;
      end
    end
    wait_cycles(20);

    // the request goes out on the next edge and meets the completion on the one after
    req_first_at[1] = -1;
    @(negedge tb.clk);
    tb.u_req.dup_queue[1].push_back(request_again(0, 0));
    tb.u_req.hold_from[1] = -1;
    @(posedge tb.clk);
    @(negedge tb.clk);
    cpl_hold[tag] = 1'b0;
    wait_dups(1, "request meeting the completion");
    wait_cycles(2);
    handshake = cpl_taken_at[tag];
    $display("FIGURE tag_handshake completion %0d request %0d", handshake, req_first_at[1]);
    if (handshake < 0 || req_first_at[1] != handshake)
      tb_error($sformatf(
               "the request on channel 1 was taken at cycle %0d and the completion at %0d, with no other request presented",
               req_first_at[1],
               handshake
               ));

    // the reuse from a later cycle is a new job
    start = cycle;
    while (!(tag_live[tag] && job_chan[tag] == 1)) begin
      @(posedge tb.clk);
      if (cycle - start > 1000) begin
        tb_error("channel 1 never reused the tag");
        break;
      end
    end
    $display("FIGURE tag_handshake reuse %0d", job_accept_cycle[tag]);
    if (job_accept_cycle[tag] <= handshake) tb_error("the reuse was taken before the completion");
    finish_traffic();
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG", 1);
    check_irq(UGR_IRQ_DUP_TAG_LSB, "DUP_TAG");
  endtask

  // every tag in flight with the reads held, then one request more
  task automatic run_full_tags();
    fill_tags_held();
    wait_cycles(200);

    tb.u_req.dup_queue[2].push_back(request_again(0, 0));
    wait_dups(1, "request with every tag in flight");
    wait_cycles(20);
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG", 1);
    check_irq(UGR_IRQ_DUP_TAG_LSB, "DUP_TAG");
    if (in_flight != NUM_TAGS || tb.u_sb.completions != 0)
      tb_error($sformatf(
               "%0d jobs in flight and %0d completions after the extra request",
               in_flight,
               tb.u_sb.completions
               ));
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    finish_traffic();
  endtask

  // Lines first to last - 1 of a channel go back to back while a write to one of the channel
  // registers is made, so one of them is taken in the cycle the write ends.
  task automatic stream_meets_write(int c, int last, logic [APB_ADDR_W-1:0] addr,
                                    output longint write_at);
    int taken = 0;
    apb_write_at.delete(int'(addr));
    for (int other = 0; other < NUM_CHANS; other++) tb.u_req.pause[other] = (other != c);
    wait_cycles(50);
    req_watch = 1;
    @(negedge tb.clk);
    tb.u_req.hold_from[c] = last;
    tb.u_apb.write(addr, APB_DATA_W'(1 << c));
    wait_cycles(4);
    write_at  = apb_write_at.exists(int'(addr)) ? apb_write_at[int'(addr)] : -1;
    req_watch = 0;
    for (int other = 0; other < NUM_CHANS; other++) tb.u_req.pause[other] = 0;
    for (int t = 0; t < NUM_TAGS; t++)
      if (tag_live[t] && job_chan[t] == c && job_accept_cycle[t] == write_at) taken++;
    $display("FIGURE chan_meet write %h at %0d, requests taken in that cycle %0d", addr, write_at,
             taken);
    if (req_held_at[c].exists(write_at))
      tb_error($sformatf(
               "channel %0d held a request back in the cycle of the write to %h, with nothing else taken",
               c,
               addr
               ));
    else if (taken == 0)
      tb_error($sformatf("no request of channel %0d met the write to %h", c, addr));
  endtask

  function automatic int lines_taken(int c, int first, int last);
    int count = 0;
    for (int i = first; i < last; i++) if (line_state[c][i] != LINE_WAITING) count++;
    return count;
  endfunction

  // Channel 2 takes a request every cycle while it is quiesced, and again while it is aborted.
  // Requests taken up to the cycle of the write are its jobs in flight, the others wait.
  task automatic run_chan_meet();
    localparam int CHAN = 2;
    localparam int QUIESCE_END = 8;
    localparam int ABORT_END = 16;
    localparam int IDLE_CHAN = 0;
    longint quiesce_at;
    longint abort_at;
    int     taken;
    int     must = 0;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_sb.cpl_ready_pct = 100;
    tb.u_req.hold_from[CHAN] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(2000);

    // quiesce: the jobs taken finish with their real status
    tb.set_hold(CHAN, 1);
    stream_meets_write(CHAN, QUIESCE_END, UGR_REG_CHAN_QUIESCE, quiesce_at);
    wait_cycles(300);
    taken = lines_taken(CHAN, 0, QUIESCE_END);
    $display("FIGURE chan_meet quiesce lines taken %0d of %0d", taken, QUIESCE_END);
    if (taken == QUIESCE_END) tb_error("every line was taken before the quiesce");
    if (req_taken_cycle[CHAN] > quiesce_at)
      tb_error($sformatf(
               "channel 2 took a request at cycle %0d while quiescing", req_taken_cycle[CHAN]));
    tb.set_hold(CHAN, 0);
    wait_chan_idle(CHAN);
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 1, "channel 2 idle after the quiesce");
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);
    tb.u_apb.chan_enable(4'(1 << CHAN));
    for (int i = 0; i < QUIESCE_END; i++) wait_until_done(CHAN, i, "quiesce phase");

    // abort: the jobs taken up to the write end ABORTED, none is past its verdict
    tb.set_hold(CHAN, 1);
    stream_meets_write(CHAN, ABORT_END, UGR_REG_CHAN_ABORT, abort_at);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (!tag_live[t] || job_chan[t] != CHAN) continue;
      if (job_accept_cycle[t] <= abort_at) begin
        abort_class[t] = ABORT_MUST;
        must++;
      end else
        tb_error($sformatf("tag %0d was taken at cycle %0d, after the abort", t, job_accept_cycle[t]
                 ));
    end
    $display("FIGURE chan_meet abort jobs in flight %0d", must);
    wait_cycles(300);
    if (req_taken_cycle[CHAN] > abort_at)
      tb_error($sformatf(
               "channel 2 took a request at cycle %0d while aborting", req_taken_cycle[CHAN]));
    tb.set_hold(CHAN, 0);
    wait_chan_idle(CHAN);
    if (tb.u_sb.status_count[CPL_ABORTED] != must)
      tb_error($sformatf(
               "%0d jobs ended ABORTED, %0d were in flight at the abort",
               tb.u_sb.status_count[CPL_ABORTED],
               must
               ));
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 1, "channel 2 idle after the abort");
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);
    tb.u_apb.chan_enable(4'(1 << CHAN));
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();

    // a quiesce that finds its channel idle raises CHAN_IDLE as well
    tb.u_apb.chan_quiesce(4'(1 << IDLE_CHAN));
    wait_cycles(20);
    chan_status_check(IDLE_CHAN, UGR_CHAN_STATUS_IDLE_LSB, 1, "quiesce of an idle channel");
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 1, "quiesce of an idle channel");
  endtask

  // Channel 0's second job looks up the key of its first right after a history clear, which
  // must miss. The third job of the key then hits the entry of the second.
  task automatic run_history_clear();
    localparam logic [APB_DATA_W-1:0] BUSY = 32'(1) << UGR_HIST_CFG_CLEAR_BUSY_LSB;
    logic   [APB_DATA_W-1:0] data;
    tag_t                    tag = line_tag(0, 1);
    longint                  clear_at;
    longint                  clear_end = -1;
    bit                      busy_seen = 0;

    tb.u_req.hold_from[0] = 1;
    boot();
    start_script();
    wait_until_done(0, 0, "the job that writes the key");
    wait_cycles(200);

    tb.u_apb.read(UGR_REG_HIST_CFG, data);
    data = (APB_DATA_W'(data[UGR_HIST_CFG_GROUP_SHIFT_LSB+:UGR_HIST_CFG_GROUP_SHIFT_W]) <<
            UGR_HIST_CFG_GROUP_SHIFT_LSB) | (32'(1) << UGR_HIST_CFG_CLEAR_LSB);
    tb.u_apb.write(UGR_REG_HIST_CFG, data);
    clear_at = cycle;
    tb.u_req.hold_from[0] = 2;
    while (clear_end < 0) begin
      tb.u_apb.read(UGR_REG_HIST_CFG, data);
      if ((data & BUSY) != '0) busy_seen = 1;
      else clear_end = cycle;
      if (cycle - clear_at > 100_000) begin
        tb_error("the history clear never ended");
        break;
      end
    end
    wait_until_done(0, 1, "the job that looks up after the clear");
    $display("FIGURE history_clear write %0d busy_seen %0d end %0d first_read %0d done %0d",
             clear_at, busy_seen, clear_end, job_first_read[tag], tag_done_cycle[tag]);
    if (data[UGR_HIST_CFG_CLEAR_LSB]) tb_error("HIST_CFG.clear reads 1");
    // the update of the second job must come after the clear for the third job to hit it
    if (job_read_cycles[tag].size() < 2 || job_read_cycles[tag][$] < clear_end)
      tb_error("the second job issued its last read before the clear ended");
    tb.u_req.hold_from[0] = -1;
    finish_traffic();
  endtask

  // A shadow row of epoch 4, as the case writes it, to read back while epoch 3 waits.
  task automatic first_retry_write(string path, output logic [APB_ADDR_W-1:0] addr,
                                   output logic [APB_DATA_W-1:0] value);
    int           fd;
    string        opcode;
    logic  [31:0] field1;
    logic  [31:0] field2;
    logic  [31:0] field3;
    addr  = '0;
    value = '0;
    fd    = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s %h %h %h\n", opcode, field1, field2, field3
    ) == 4) begin
      if (opcode == "W" && field1 >= UGR_WIN_RETRY && field1 < UGR_WIN_RETRY_CFG) begin
        addr  = field1[APB_ADDR_W-1:0];
        value = field2;
        break;
      end
    end
    $fclose(fd);
    if (addr == '0) tb_error($sformatf("%s writes no retry row", path));
  endtask

  // The shadow tables of epoch 4 are written while the commit of epoch 3 waits for epoch 1,
  // whose jobs on channel 3 have their pages held. Jobs of epoch 3 must read with its own
  // tables, and epoch 4 with the ones written during the wait.
  task automatic run_commit_shadow();
    localparam int HELD = 3;
    logic   [APB_DATA_W-1:0] data;
    logic   [APB_ADDR_W-1:0] row_addr;
    logic   [APB_DATA_W-1:0] row_value;
    bit                      refused;
    longint                  start;
    int                      retry_jobs;

    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(2000);
    tb.set_hold(HELD, 1);
    while (chan_in_flight(
        HELD
    ) == 0) begin
      @(posedge tb.clk);
      if (cycle > 400_000) break;
    end
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    wait_commit_done("commit of epoch 2");
    commit_next(3, refused);
    if (refused) tb_error("the commit of epoch 3 was refused");
    start = cycle;
    do begin
      tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
      if (!data[UGR_COMMIT_STATUS_BUSY_LSB]) begin
        tb_error("the commit of epoch 3 did not wait for epoch 1");
        break;
      end
      if (cycle - start > 100_000) begin
        tb_error("the commit of epoch 3 never reached its wait");
        break;
      end
    end while (!data[UGR_COMMIT_STATUS_WAITING_LSB]);

    // epoch 4 into the shadow during the wait
    tb.u_apb.replay($sformatf("%s/epoch4.txt", case_dir), 0);
    first_retry_write($sformatf("%s/epoch4.txt", case_dir), row_addr, row_value);
    tb.u_apb.read_check(row_addr, row_value, '1, "shadow row written during the wait");
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
    $display("FIGURE commit_shadow writes_from %0d to %0d status %h", start, cycle, data);
    if (!data[UGR_COMMIT_STATUS_WAITING_LSB])
      tb_error("the commit of epoch 3 stopped waiting during the shadow writes");
    tb.set_hold(HELD, 0);
    wait_commit_done("commit of epoch 3");
    tb.u_apb.read_check(UGR_REG_EPOCH, (32'(1) << UGR_EPOCH_VALID_LSB) | 32'd3,
                        (32'(1) << UGR_EPOCH_VALID_LSB) | 32'hffff, "epoch after the wait");
    tb.u_apb.read_check(row_addr, row_value, '1, "shadow row after the swap");

    // epoch 4 takes the shadow as it stands
    wait_cycles(8000);
    tb.u_apb.write_check(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, 0);
    wait_commit_done("commit of epoch 4");
    finish_traffic();
    for (int e = 1; e <= 4; e++) begin
      retry_jobs = 0;
      foreach (tb.u_sb.cpl_log[i])
      if (tb.u_sb.cpl_log[i].epoch == e && tb.u_sb.cpl_log[i].status == CPL_RETRY) retry_jobs++;
      $display("FIGURE commit_shadow epoch %0d retry_completions %0d", e, retry_jobs);
      if (e >= 3 && retry_jobs == 0) tb_error($sformatf("no RETRY job ran in epoch %0d", e));
    end
  endtask

  // ERR_DUP_TAG up to its limit and past it, read twice, cleared by a write
  task automatic run_err_saturate();
    localparam int COUNT_MAX = (1 << UGR_ERR_COUNT_W) - 1;
    tag_t tag = line_tag(0, 0);
    req_t again;

    tb.u_req.hold_from[0] = 1;
    tb.u_req.hold_from[1] = 0;
    tb.set_hold(0, 1);
    boot();
    start_script();
    while (!tag_live[tag]) begin
      @(posedge tb.clk);
      if (cycle > 200_000) break;
    end
    again = request_again(0, 0);
    repeat (COUNT_MAX - 1) tb.u_req.dup_queue[1].push_back(again);
    wait_dups(COUNT_MAX - 1, "duplicates below the limit");
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG", COUNT_MAX - 1);
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG read again", COUNT_MAX - 1);
    repeat (3) tb.u_req.dup_queue[1].push_back(again);
    wait_dups(COUNT_MAX + 2, "duplicates past the limit");
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG saturated", COUNT_MAX);
    tb.u_apb.write(UGR_REG_ERR_DUP_TAG, 32'h5a5a_0000);
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG cleared", 0);
    tb.u_req.dup_queue[1].push_back(again);
    wait_dups(COUNT_MAX + 3, "duplicate after the clear");
    read_counter(UGR_REG_ERR_DUP_TAG, "ERR_DUP_TAG after the clear", 1);
    check_irq(UGR_IRQ_DUP_TAG_LSB, "DUP_TAG");
    tb.set_hold(0, 0);
    tb.u_req.hold_from[0] = -1;
    tb.u_req.hold_from[1] = -1;
    finish_traffic();
  endtask

  // The stage-H read of channel 0's first job times out, and its cancel waits at the port until
  // the late page has landed. The read must fail without a cancel marker or a cancel timeout.
  task automatic run_cancel_cross();
    localparam int CHAN = 0;
    localparam int SENSE_UNITS = 4;
    localparam int CANCEL_UNITS = 8;
    tag_t   tag = line_tag(CHAN, 0);
    longint page_end;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = 1;
    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, SENSE_UNITS);
    tb.u_apb.write(UGR_REG_CANCEL_TIMEOUT, CANCEL_UNITS);
    tb.g_seq[CHAN].u_bfm.cancel_ready_pct = 0;
    cancel_cycle[CHAN][tag] = -1;
    plan_fails('{INJ_LATE}, '{(SENSE_UNITS + 2) * TIMEOUT_UNIT_CYCLES});
    start_script();
    while (reads_done[tag] == 0) begin
      @(posedge tb.clk);
      if (cycle > 200_000) begin
        tb_error("the late page never landed");
        break;
      end
    end
    page_end = cycle;
    if (!(tb.rd_cancel_valid[CHAN] && tb.rd_cancel_id[CHAN].tag == tag))
      tb_error("no cancel of the late read was waiting when its page landed");
    wait_cycles(50);
    @(negedge tb.clk);
    tb.g_seq[CHAN].u_bfm.cancel_ready_pct = 100;
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
    fails_done();
    $display("FIGURE cancel_cross read %0d page_end %0d cancel_taken %0d", job_first_read[tag],
             page_end, cancel_cycle[CHAN][tag]);
    if (cancel_cycle[CHAN][tag] < page_end) tb_error("the cancel was taken before the page landed");
    wait_cycles((CANCEL_UNITS + 2) * TIMEOUT_UNIT_CYCLES);
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 1);
    read_counter(UGR_REG_ERR_CANCEL_TIMEOUT, "ERR_CANCEL_TIMEOUT", 0);
    read_counter(UGR_REG_ERR_STALE, "ERR_STALE", 0);
    check_irq(UGR_IRQ_SENSE_ERROR_LSB, "SENSE_ERROR");
  endtask

  // cancels of the cancel_wrap and cancel_late tests
  localparam longint CANCEL_WAIT_LIMIT = 20_000;
  localparam longint CANCEL_UNITS_LATE = 1;
  // A READ that would carry the id of a waiting cancel is watched for HOLD_WAIT cycles. Once the
  // cancel is taken, the READ must follow within HELD_READ_LIMIT cycles, or it was not yet due
  // and the test did not make the two meet.
  localparam longint HOLD_WAIT = 4000;
  localparam longint HELD_READ_LIMIT = 100;

  task automatic wait_cancel(int c, tag_t t, string what, output read_id_t id);
    longint start = cycle;
    while (!(tb.rd_cancel_valid[c] && tb.rd_cancel_id[c].tag == t)) begin
      @(posedge tb.clk);
      if (cycle - start > CANCEL_WAIT_LIMIT) begin
        tb_error($sformatf("channel %0d presented no cancel of tag %0d %s", c, t, what));
        break;
      end
    end
    id = tb.rd_cancel_id[c];
  endtask

  function automatic bit cancel_waiting(int c, read_id_t id);
    return tb.rd_cancel_valid[c] && tb.rd_cancel_id[c] == id;
  endfunction

  task automatic wait_cancel_taken(int c, read_id_t id, longint since);
    while (cancel_cycle[c][id.tag] < since) begin
      @(posedge tb.clk);
      if (cycle - since > 1000) begin
        tb_error($sformatf("cancel %0d.%0d was not taken after the release", id.gen, id.tag));
        break;
      end
    end
  endtask

  // rd_cancel_ready follows the setting at the next edge, so it changes away from the edge
  task automatic cancel_ready_set(int c, int percent);
    @(negedge tb.clk);
    case (c)
      0: tb.g_seq[0].u_bfm.cancel_ready_pct = percent;
      1: tb.g_seq[1].u_bfm.cancel_ready_pct = percent;
      2: tb.g_seq[2].u_bfm.cancel_ready_pct = percent;
      default: tb.g_seq[3].u_bfm.cancel_ready_pct = percent;
    endcase
  endtask

  function automatic int cancels_taken(int c);
    case (c)
      0: return tb.g_seq[0].u_bfm.cancels_accepted;
      1: return tb.g_seq[1].u_bfm.cancels_accepted;
      2: return tb.g_seq[2].u_bfm.cancels_accepted;
      default: return tb.g_seq[3].u_bfm.cancels_accepted;
    endcase
  endfunction

  function automatic longint last_cancel_taken(int c);
    longint last = -1;
    for (int t = 0; t < NUM_TAGS; t++) if (cancel_cycle[c][t] > last) last = cancel_cycle[c][t];
    return last;
  endfunction

  // The stage-H read of channel c's first job, faulted by kind, times out while rd_cancel_ready
  // is low, so its cancel waits. The sense timeout is then turned off, so no later read times out.
  task automatic time_out_first_read(int c, inj_kind_e kind, int arg, output read_id_t id);
    tag_t tag = line_tag(c, 0);

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 0);
    tb.u_req.hold_from[c] = 1;
    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 1);
    tb.u_apb.write(UGR_REG_CANCEL_TIMEOUT, APB_DATA_W'(CANCEL_UNITS_LATE));
    plan_fails('{kind}, '{arg});
    cancel_cycle[c][tag] = -1;
    start_script();

    wait_cancel(c, tag, "after the sense timeout", id);
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 0);
    if (!read_busy[tag] || read_busy_id[tag] != id || job_reads[tag].size() != 1)
      tb_error("the cancel does not name the owed stage-H read");
  endtask

  // Channel c is aborted once the first lines of it have their reads owed, with rd_cancel_ready
  // low, so the cancel of one of those reads waits at the port.
  task automatic abort_reads_owed(int c, int lines, int settle, output longint abort_cycle,
                                  output read_id_t id);
    tag_t   tags      [$];
    longint start;
    bit     owed;
    bit     named = 0;

    for (int i = 0; i < lines; i++) begin
      wait_line_live(c, i, "before the abort");
      tags.push_back(line_tag(c, i));
    end
    start = cycle;
    do begin
      owed = 1;
      foreach (tags[i]) if (!read_busy[tags[i]]) owed = 0;
      if (!owed) @(posedge tb.clk);
    end while (!owed && cycle - start < CANCEL_WAIT_LIMIT);
    wait_cycles(settle);
    cancel_ready_set(c, 0);
    abort_channel(c, abort_cycle);
    foreach (tags[i])
      if (abort_class[tags[i]] != ABORT_MUST)
        tb_error($sformatf("line %0d had no read owed at the abort", i + 1));

    start = cycle;
    while (!tb.rd_cancel_valid[c] && cycle - start < CANCEL_WAIT_LIMIT) @(posedge tb.clk);
    id = tb.rd_cancel_id[c];
    foreach (tags[i])
      if (id.tag == tags[i] && read_busy[tags[i]] && read_busy_id[tags[i]] == id) named = 1;
    if (!tb.rd_cancel_valid[c] || !named)
      tb_error("no cancel of an owed read of the aborted jobs is presented");
  endtask

  // The held pages end the aborted reads, and every job of the channel completes while the
  // cancel waits. No read of these jobs timed out or failed before the abort, so each completes
  // ABORTED without sense_error.
  task automatic complete_under_cancel(int c, int lines, read_id_t id);
    int          found;
    cpl_status_e status;

    tb.set_hold(c, 0);
    wait_chan_idle(c);
    if (!cancel_waiting(c, id))
      tb_error("the cancel no longer waits after the aborted jobs completed");
    for (int i = 0; i < lines; i++) begin
      found = 0;
      foreach (tb.u_sb.cpl_log[n]) begin
        if (tb.u_sb.cpl_log[n].chan != c || tb.u_sb.cpl_log[n].index != i) continue;
        found++;
        status = tb.u_sb.cpl_log[n].status;
        if (status != CPL_ABORTED || tb.u_sb.cpl_log[n].flags.sense_error)
          tb_error($sformatf(
                   "line %0d completed %s with sense_error %0d, expected ABORTED without it",
                   i + 1,
                   status_name(
                       status
                   ),
                   tb.u_sb.cpl_log[n].flags.sense_error
                   ));
      end
      if (found != 1) tb_error($sformatf("line %0d has %0d completions", i + 1, found));
    end
  endtask

  // rd_cancel_ready rises, the waiting cancel must be taken, and no cancel may wait after it
  task automatic release_cancel(int c, read_id_t id, output longint released);
    longint start;
    cancel_ready_set(c, 100);
    released = cycle;
    wait_cancel_taken(c, id, released);
    start = cycle;
    while (tb.rd_cancel_valid[c] && cycle - start < 100) @(posedge tb.clk);
    if (tb.rd_cancel_valid[c]) tb_error("a cancel still waits 100 cycles after the release");
  endtask

  // The next READ of tag t would carry the id of the cancel waiting on channel c. It must not be
  // taken while the cancel waits, and it must be the tag's next generation, or the test has not
  // made the two meet. Once the cancel is taken, the READ must follow.
  task automatic read_behind_cancel(int c, tag_t t, int reads_before, read_id_t id, string what);
    longint start = cycle;
    longint released;
    longint taken;
    longint read_at = -1;

    while (job_reads[t].size() <= reads_before && cycle - start < HOLD_WAIT) @(posedge tb.clk);
    if (job_reads[t].size() > reads_before)
      tb_error($sformatf("%s was taken while cancel %0d.%0d waited", what, id.gen, id.tag));
    else if (gen_last[t] + 1'b1 != id.gen)
      tb_error(
          $sformatf(
          "%s would carry generation %0d, the cancel names %0d", what, gen_last[t] + 1'b1, id.gen));
    if (!cancel_waiting(c, id))
      tb_error($sformatf("cancel %0d.%0d no longer waits when %s is due", id.gen, id.tag, what));

    release_cancel(c, id, released);
    taken = cancel_cycle[c][t];
    while (job_reads[t].size() <= reads_before && cycle <= taken + HELD_READ_LIMIT)
      @(posedge tb.clk);
    if (job_reads[t].size() > reads_before) read_at = job_read_cycles[t][reads_before];
    $display("FIGURE %s held_read cancel %0d.%0d released %0d taken %0d read %0d", test_name,
             id.gen, id.tag, released, taken, read_at);
    if (read_at < 0)
      tb_error($sformatf("%s was not taken within %0d cycles of the cancel", what, HELD_READ_LIMIT
               ));
    else if (read_at <= taken)
      tb_error($sformatf("%s was taken in cycle %0d, the cancel in cycle %0d", what, read_at, taken
               ));
  endtask

  // The rest of the case runs as the model says. No cancel timer may run for a cancel taken after
  // its read ended, so the counters are read once such a timeout would have fired.
  task automatic finish_late_cancel(int c, int aborted, int cancels_max, int sense_timeouts);
    longint timers_done;

    tb.u_req.hold_from[c] = -1;
    finish_traffic();
    fails_done();
    if (tb.u_sb.status_count[CPL_ABORTED] != aborted)
      tb_error($sformatf(
               "%0d jobs ended ABORTED, expected %0d", tb.u_sb.status_count[CPL_ABORTED], aborted));
    if (cancels_taken(c) < 1 || cancels_taken(c) > cancels_max)
      tb_error($sformatf(
               "channel %0d took %0d cancels, expected 1 to %0d", c, cancels_taken(c), cancels_max
               ));
    timers_done = last_cancel_taken(c) + (CANCEL_UNITS_LATE + 1) * TIMEOUT_UNIT_CYCLES + 16;
    while (cycle < timers_done) @(posedge tb.clk);
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", sense_timeouts);
    read_counter(UGR_REG_ERR_CANCEL_TIMEOUT, "ERR_CANCEL_TIMEOUT", 0);
    read_counter(UGR_REG_ERR_STALE, "ERR_STALE", 0);
  endtask

  // The stage-H read of channel 0's soft job times out, and its cancel waits at the stalled port
  // while the page ends the read and the job reads its two retry rows and stage T. The strobe
  // read of stage S would then carry the cancel's read id, so it must wait until the cancel has
  // been taken, and the job completes SOFT with its data.
  task automatic run_cancel_wrap();
    localparam int CHAN = 0;
    localparam int READS_BEFORE_SOFT = 4;
    localparam longint ESCALATION_LIMIT = 50_000;
    tag_t     tag = line_tag(CHAN, 0);
    read_id_t cancel_id;
    longint   start;

    time_out_first_read(CHAN, INJ_LATE, 2 * TIMEOUT_UNIT_CYCLES, cancel_id);

    // stage-H page, retry rows and stage T
    start = cycle;
    while (reads_done[tag] < READS_BEFORE_SOFT && cycle - start < ESCALATION_LIMIT)
      @(posedge tb.clk);
    if (reads_done[tag] < READS_BEFORE_SOFT)
      tb_error(
          $sformatf(
          "the job ended %0d reads, expected %0d before stage S", reads_done[tag], READS_BEFORE_SOFT
          ));
    read_behind_cancel(CHAN, tag, READS_BEFORE_SOFT, cancel_id, "the strobe read");
    finish_late_cancel(CHAN, 0, 1, 1);
  endtask

  // Channel 0 has a single tag. Its first job is aborted with its read owed and its cancel waiting
  // at the stalled port, and the page then ends the read. After the enable, the three clean jobs
  // after it take one read each, so the read of the fifth job would carry the cancel's read id and
  // must wait until the cancel has been taken. Had the cancel ended that read, the job would
  // complete RETRY and write a history entry, which the sixth job, of the same key, would find.
  task automatic run_cancel_wrap_abort();
    localparam int CHAN = 0;
    localparam int REUSE_LINE = 4;
    tag_t     tag = line_tag(CHAN, 0);
    read_id_t cancel_id;
    longint   abort_cycle;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.set_hold(CHAN, 1);
    boot();
    tb.u_apb.write(UGR_REG_CANCEL_TIMEOUT, APB_DATA_W'(CANCEL_UNITS_LATE));
    start_script();
    abort_reads_owed(CHAN, 1, 50, abort_cycle, cancel_id);
    complete_under_cancel(CHAN, 1, cancel_id);

    // later jobs of the tag while the cancel waits
    tb.u_apb.chan_enable(4'(1 << CHAN));
    wait_line_live(CHAN, REUSE_LINE, "after the enable");
    read_behind_cancel(CHAN, tag, 0, cancel_id, "the read of line 5");
    finish_late_cancel(CHAN, 1, 1, 0);
  endtask

  // Channel 1 is aborted with the reads of its two jobs owed and its cancel port stalled. Their
  // pages end both reads and both jobs complete ABORTED while a cancel still waits. Released
  // 200 cycles later, the cancel must be transferred, and the later jobs of the channel, two of
  // them on the same tags, run as usual.
  task automatic run_cancel_late_abort();
    localparam int CHAN = 1;
    localparam int ABORTED_LINES = 2;
    read_id_t cancel_id;
    longint   abort_cycle;
    longint   idle_at;
    longint   released;

    tb.set_sequencers(400, 800, 1, 1, 0, 100, 100);
    tb.set_hold(CHAN, 1);
    tb.u_req.hold_from[CHAN] = ABORTED_LINES;
    boot();
    tb.u_apb.write(UGR_REG_CANCEL_TIMEOUT, APB_DATA_W'(CANCEL_UNITS_LATE));
    start_script();
    abort_reads_owed(CHAN, ABORTED_LINES, 200, abort_cycle, cancel_id);
    complete_under_cancel(CHAN, ABORTED_LINES, cancel_id);
    idle_at = cycle;
    wait_cycles(200);

    release_cancel(CHAN, cancel_id, released);
    $display("FIGURE cancel_late_abort abort %0d idle %0d cancel %0d.%0d job_done %0d taken %0d",
             abort_cycle, idle_at, cancel_id.gen, cancel_id.tag, tag_done_cycle[cancel_id.tag],
             cancel_cycle[CHAN][cancel_id.tag]);

    // back in service
    tb.u_apb.chan_enable(4'(1 << CHAN));
    finish_late_cancel(CHAN, ABORTED_LINES, ABORTED_LINES, 0);
  endtask

  // The stage-H read of channel 2's retry job hangs and times out, and its cancel waits at the
  // stalled port. CHAN_FLUSH ends the read, the job completes at its retry row, and the cancel
  // still waits. Released 200 cycles later, it must be transferred, and the later jobs of the
  // channel, one of them on the same tag, run as usual.
  task automatic run_cancel_late_flush();
    localparam int CHAN = 2;
    localparam longint DONE_LIMIT = 20_000;
    tag_t     tag = line_tag(CHAN, 0);
    read_id_t cancel_id;
    longint   flush_at;
    longint   done_at;
    longint   released;
    longint   start;

    time_out_first_read(CHAN, INJ_HANG, 0, cancel_id);

    // the flush ends the hung read, and the job completes at its retry row
    tb.u_apb.chan_flush(4'(1 << CHAN));
    flush_at = cycle;
    start = cycle;
    while (tag_live[tag] && cycle - start < DONE_LIMIT) @(posedge tb.clk);
    done_at = cycle;
    if (tag_live[tag]) tb_error("the job of the flushed read never completed");
    if (!cancel_waiting(CHAN, cancel_id))
      tb_error("the cancel no longer waits after its job completed");
    wait_cycles(200);

    release_cancel(CHAN, cancel_id, released);
    $display("FIGURE cancel_late_flush cancel %0d.%0d flush %0d job_done %0d taken %0d",
             cancel_id.gen, cancel_id.tag, flush_at, done_at, cancel_cycle[CHAN][tag]);
    finish_late_cancel(CHAN, 0, 1, 1);
  endtask

  // Channel 2 is quiesced with eight jobs whose reads are held, then aborted, then quiesced
  // again. The abort must still end every job ABORTED, and the second quiesce must leave the
  // channel aborting.
  task automatic run_quiesce_abort();
    localparam int CHAN = 2;
    localparam int ABORT_LINES = 8;
    int must = 0;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.set_hold(CHAN, 1);
    tb.u_req.hold_from[CHAN] = ABORT_LINES;
    for (int i = 0; i < ABORT_LINES; i++) wait_line_live(CHAN, i, "before the quiesce");
    wait_cycles(500);

    tb.u_apb.chan_quiesce(4'(1 << CHAN));
    chan_status_check(CHAN, UGR_CHAN_STATUS_QUIESCING_LSB, 1, "quiesce");
    wait_cycles(200);
    tb.u_apb.chan_abort(4'(1 << CHAN));
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_live[t] && job_chan[t] == CHAN) begin
        abort_class[t] = ABORT_MUST;
        must++;
      end
    end
    $display("FIGURE quiesce_abort jobs in flight %0d", must);
    if (must == 0) tb_error("no job of channel 2 was in flight at the abort");
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 1, "abort of a quiescing channel");
    tb.u_apb.chan_quiesce(4'(1 << CHAN));
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 1, "quiesce of an aborting channel");

    wait_cycles(200);
    tb.set_hold(CHAN, 0);
    wait_chan_idle(CHAN);
    if (tb.u_sb.status_count[CPL_ABORTED] != must)
      tb_error($sformatf(
               "%0d jobs ended ABORTED, %0d were in flight at the abort",
               tb.u_sb.status_count[CPL_ABORTED],
               must
               ));
    tb.u_apb.chan_enable(4'(1 << CHAN));
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 0, "enable after the abort");
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
  endtask

  // completions of one channel held at its port
  int cpl_hold_chan = -1;

  // cpl_ready follows cpl_hold at once, so the holds change away from the rising edge
  always @(negedge tb.clk) begin
    if (cpl_hold_chan >= 0) begin
      for (int t = 0; t < NUM_TAGS; t++)
      if (tag_live[t] && job_chan[t] == cpl_hold_chan) cpl_hold[t] = 1'b1;
    end
  end

  function automatic bit job_written(int t);
    return words_written[t] == '1 && bursts_open[t] == 0;
  endfunction

  // Channel 1 holds the completions of its first jobs of epoch 1 at the port while epochs 2
  // and 3 are committed. Queued completions are no longer live, so epoch 1 must retire and
  // epoch 3 swap in with them still held, and the other channels keep completing.
  task automatic run_commit_cpl_hold();
    localparam int CHAN = 1;
    localparam int HELD_LINES = 3;
    localparam longint SWAP_LIMIT = 40_000;
    logic   [APB_DATA_W-1:0] data;
    int                      done_before[ NUM_CHANS];
    tag_t                    held_tags  [HELD_LINES];
    int                      written;
    int                      seen;
    bit                      refused;
    bit                      retired;
    bit                      other_live;
    longint                  start;
    longint                  swap_cycle;

    tb.u_req.hold_from[CHAN] = HELD_LINES;
    cpl_hold_chan = CHAN;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);

    // held jobs written and queued
    for (int i = 0; i < HELD_LINES; i++) begin
      wait_line_live(CHAN, i, "held at the completion port");
      held_tags[i] = line_tag(CHAN, i);
    end
    start = cycle;
    do begin
      @(posedge tb.clk);
      written = 0;
      foreach (held_tags[i])
      if (tag_live[held_tags[i]] && job_written(int'(held_tags[i]))) written++;
    end while (written < HELD_LINES && cycle - start < 200_000);
    wait_cycles(200);
    $display("FIGURE commit_cpl_hold held_jobs_written %0d of %0d", written, HELD_LINES);
    if (written < HELD_LINES) tb_error("the held jobs never finished their DRAM writes");
    if (!tb.cpl_valid[CHAN]) tb_error("no completion is presented on the held channel");
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];

    // epoch 2, then the other channels' jobs of epoch 1 finish
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    wait_commit_done("commit of epoch 2");
    swap_cycle = cycle;
    start = cycle;
    do begin
      @(posedge tb.clk);
      other_live = 0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_live[t] && job_chan[t] != CHAN && job_accept_cycle[t] <= swap_cycle) other_live = 1;
      end
    end while (other_live && cycle - start < 200_000);
    if (other_live) tb_error("jobs of other channels accepted before epoch 2 never completed");

    // epoch 1 retired with its held completions still queued
    tb.u_apb.read_check(UGR_REG_DRAIN, 32'd1, '1, "DRAIN with only held completions of epoch 1");
    tb.u_apb.epoch_retired(1, retired);
    if (!retired) tb_error("RETIRED reads epoch 1 live while only its completions are held");

    // epoch 3 swaps in without the held completions
    commit_next(3, refused);
    if (refused) tb_error("the commit of epoch 3 was refused");
    start = cycle;
    do begin
      tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
    end while (data[UGR_COMMIT_STATUS_BUSY_LSB] && cycle - start < SWAP_LIMIT);
    $display("FIGURE commit_cpl_hold commit_3 from %0d status %h at %0d swap_by %0d", start, data,
             cycle, swap_hi(3));
    if (data[UGR_COMMIT_STATUS_BUSY_LSB])
      tb_error($sformatf("the commit of epoch 3 still waits after %0d cycles", SWAP_LIMIT));
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 0, '1, "COMMIT_STATUS after epoch 3");
    tb.u_apb.read_check(UGR_REG_EPOCH, (32'(1) << UGR_EPOCH_VALID_LSB) | 32'd3,
                        (32'(1) << UGR_EPOCH_VALID_LSB) | 32'hffff, "epoch with completions held");
    tb.u_apb.read_check(UGR_REG_DRAIN, 32'd2, 32'hffff, "DRAIN after epoch 3");
    tb.u_apb.epoch_retired(1, retired);
    if (!retired) tb_error("RETIRED reads epoch 1 live after epoch 3 swapped in");
    if (tb.u_sb.chan_completions[CHAN] != done_before[CHAN] || !tb.cpl_valid[CHAN])
      tb_error("a held completion was taken while the port was held");
    others_flowing(CHAN, done_before, "while channel 1 held its completions");

    // release the port
    @(negedge tb.clk);
    cpl_hold_chan = -1;
    foreach (held_tags[i]) cpl_hold[held_tags[i]] = 1'b0;
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
    for (int i = 0; i < HELD_LINES; i++) begin
      seen = 0;
      foreach (tb.u_sb.cpl_log[k]) begin
        if (tb.u_sb.cpl_log[k].chan != CHAN || tb.u_sb.cpl_log[k].index != i) continue;
        seen++;
        if (tb.u_sb.cpl_log[k].epoch != 1)
          tb_error(
              $sformatf(
              "held line %0d completed in epoch %0d, expected 1", i + 1, tb.u_sb.cpl_log[k].epoch));
        if (tb.u_sb.cpl_log[k].cycle < swap_hi(3))
          tb_error($sformatf("held line %0d completed before epoch 3 swapped in", i + 1));
      end
      if (seen != 1) tb_error($sformatf("held line %0d completed %0d times", i + 1, seen));
    end
  endtask

  // Channel 0's first job gets four failed responses of three kinds, channel 1's first job one
  // EXOKAY. Each counts in ERR_XFER and each job still completes once.
  task automatic run_xfer_multi();
    localparam logic [AXI_ADDR_W-1:0] BURST_BYTES = AXI_ADDR_W'(AXI_BURST_BEATS * AXI_DATA_W / 8);
    localparam int RESPONSES_FAILED = 5;
    logic [AXI_ADDR_W-1:0] data_at [2];
    logic [AXI_ADDR_W-1:0] meta_at;
    int                    seen;

    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    for (int c = 0; c < 2; c++)
      data_at[c] = {data_base[AXI_ADDR_W-1:12], 12'h0} + AXI_ADDR_W'(line_tag(c, 0)) * DATA_STRIDE;
    meta_at = {meta_base[AXI_ADDR_W-1:5], 5'h0} + AXI_ADDR_W'(line_tag(0, 0)) * META_STRIDE;
    tb.u_dram.inject_error(data_at[0], data_at[0] + 1, AXI_RESP_SLVERR);
    tb.u_dram.inject_error(data_at[0] + 3 * BURST_BYTES, data_at[0] + 3 * BURST_BYTES + 1,
                           AXI_RESP_SLVERR);
    tb.u_dram.inject_error(data_at[0] + 7 * BURST_BYTES, data_at[0] + 7 * BURST_BYTES + 1,
                           AXI_RESP_EXOKAY);
    tb.u_dram.inject_error(meta_at, meta_at + 1, AXI_RESP_DECERR);
    tb.u_dram.inject_error(data_at[1] + 2 * BURST_BYTES, data_at[1] + 2 * BURST_BYTES + 1,
                           AXI_RESP_EXOKAY);
    finish_traffic();

    if (tb.u_dram.error_count != RESPONSES_FAILED)
      tb_error($sformatf(
               "%0d of %0d failed responses were sent", tb.u_dram.error_count, RESPONSES_FAILED));
    read_counter(UGR_REG_ERR_XFER, "ERR_XFER", RESPONSES_FAILED);
    check_irq(UGR_IRQ_XFER_ERROR_LSB, "XFER_ERROR");
    for (int c = 0; c < 2; c++) begin
      if (!xfer_error_sent[line_tag(c, 0)])
        tb_error($sformatf("channel %0d line 1 got no failed response", c));
      seen = 0;
      foreach (tb.u_sb.cpl_log[k])
      if (tb.u_sb.cpl_log[k].chan == c && tb.u_sb.cpl_log[k].index == 0) seen++;
      if (seen != 1) tb_error($sformatf("channel %0d line 1 completed %0d times", c, seen));
    end
  endtask

  // FLUSH requests as the sequencers take them
  longint flush_taken_cycle[NUM_CHANS] = '{default: -1};

  always @(posedge tb.clk) begin
    for (int c = 0; c < NUM_CHANS; c++)
    if (tb.rd_valid[c] && tb.rd_ready[c] && tb.rd_data[c].cmd == RD_FLUSH)
      flush_taken_cycle[c] = cycle;
  end

  // Channel 1 is flushed with the page of its first job half landed, the reads of the next two
  // held in the sequencer and the read of the fourth presented but not taken. All four reads
  // fail, their pages are discarded before the marker, and nothing is counted.
  task automatic run_flush_live();
    localparam int CHAN = 1;
    localparam int FLUSHED = 4;
    localparam int HALF = 0;
    localparam int PRESENTED = FLUSHED - 1;
    localparam longint WAIT_LIMIT = 20_000;
    tag_t                                half_tag = line_tag(CHAN, HALF);
    tag_t                                presented_tag = line_tag(CHAN, PRESENTED);
    longint                              flush_at;
    longint                              start;
    int                                  flushes_before;
    int                                  markers_before;
    int                                  done_before                               [NUM_CHANS];
    logic   [UGR_CHAN_STATUS_STRIDE-1:0] status;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(1000);

    // the first page streams at a quarter beat per cycle, the next two reads are held
    tb.g_seq[CHAN].u_bfm.rate_den = 4;
    tb.set_hold(CHAN, 1);
    tb.g_seq[CHAN].u_bfm.pass[half_tag] = 1'b1;
    tb.u_req.hold_from[CHAN] = PRESENTED;
    for (int i = 0; i < PRESENTED; i++) wait_line_live(CHAN, i, "before the flush");
    start = cycle;
    while (!(tb.g_seq[CHAN].u_bfm.current != null &&
             tb.g_seq[CHAN].u_bfm.current.id.tag == half_tag &&
             read_busy[line_tag(
        CHAN, 1
    )] && read_busy[line_tag(
        CHAN, 2
    )])) begin
      @(posedge tb.clk);
      if (cycle - start > WAIT_LIMIT) begin
        tb_error("the first page never started with the next two reads owed");
        break;
      end
    end

    // the read of the fourth job waits at the port
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 0;
    tb.u_req.hold_from[CHAN] = FLUSHED;
    start = cycle;
    while (!(tb.rd_valid[CHAN] && tb.rd_data[CHAN].cmd == RD_READ &&
             tb.rd_data[CHAN].id.tag == presented_tag)) begin
      @(posedge tb.clk);
      if (cycle - start > WAIT_LIMIT) begin
        tb_error("the read of the fourth job was never presented");
        break;
      end
    end

    // flush
    tb.u_apb.write(UGR_REG_IRQ_STATUS, '1);
    flushes_before = tb.g_seq[CHAN].u_bfm.flushes_accepted;
    markers_before = tb.g_seq[CHAN].u_bfm.flushes_done;
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    tb.u_apb.chan_flush(4'(1 << CHAN));
    flush_at = cycle;
    if (tb.g_seq[CHAN].u_bfm.current == null || tb.g_seq[CHAN].u_bfm.current.id.tag != half_tag)
      tb_error("the first page is no longer landing at the flush");
    chan_status_check(CHAN, UGR_CHAN_STATUS_SYNCED_LSB, 0, "flush with four reads owed");

    // the presented read goes first, then the FLUSH, then the held pages and the marker
    wait_cycles(100);
    tb.g_seq[CHAN].u_bfm.rd_ready_pct = 100;
    wait_cycles(100);
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 0, "pages still owed before the marker");
    tb.g_seq[CHAN].u_bfm.pass[half_tag] = 1'b0;
    tb.set_hold(CHAN, 0);
    tb.u_apb.poll(
        UGR_REG_CHAN_STATUS, 32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB),
        32'(1) << (CHAN * UGR_CHAN_STATUS_STRIDE + UGR_CHAN_STATUS_SYNCED_LSB), "flush marker");
    $display("FIGURE flush_live flush %0d presented_read_taken %0d flush_taken %0d synced_by %0d",
             flush_at, read_issue_cycle[presented_tag], flush_taken_cycle[CHAN], cycle);
    if (read_issue_cycle[presented_tag] <= flush_at)
      tb_error("the read of the fourth job was taken before the flush");
    if (flush_taken_cycle[CHAN] <= read_issue_cycle[presented_tag])
      tb_error("the FLUSH request was not taken after the presented read");
    if (tb.g_seq[CHAN].u_bfm.flushes_accepted - flushes_before != 1 ||
        tb.g_seq[CHAN].u_bfm.flushes_done - markers_before != 1)
      tb_error($sformatf(
               "the flush sent %0d FLUSH requests and got %0d markers, expected one each",
               tb.g_seq[CHAN].u_bfm.flushes_accepted - flushes_before,
               tb.g_seq[CHAN].u_bfm.flushes_done - markers_before
               ));
    irq_status_check(UGR_IRQ_FLUSH_DONE_LSB, 1, "flush marker returned");

    // discarded pages and failed reads count nowhere
    read_counter(UGR_REG_ERR_STALE, "ERR_STALE", 0);
    read_counter(UGR_REG_ERR_MALFORMED, "ERR_MALFORMED", 0);
    read_counter(UGR_REG_ERR_SENSE_TIMEOUT, "ERR_SENSE_TIMEOUT", 0);
    irq_status_check(UGR_IRQ_STALE_PAGE_LSB, 0, "pages discarded by the flush");
    irq_status_check(UGR_IRQ_SENSE_ERROR_LSB, 0, "reads failed by the flush");
    others_flowing(CHAN, done_before, "during the flush");

    tb.g_seq[CHAN].u_bfm.rate_den = 1;
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
    read_counter(UGR_REG_ERR_STALE, "ERR_STALE at the end", 0);
  endtask

  // A write whose access phase falls in a chosen cycle. The cycle in which it ended is checked
  // too, because a wait state would shift every cycle counted from it.
  task automatic write_at(longint at, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                          string what);
    logic [APB_DATA_W-1:0] unused;
    bit                    error;
    tb.u_apb.access_at(at, 1'b1, addr, data, unused, error);
    if (error) tb_error($sformatf("%s: unexpected PSLVERR", what));
    if (tb.u_apb.access_end != at)
      tb_error($sformatf(
               "%s: access phase ended in cycle %0d, planned for %0d", what, tb.u_apb.access_end, at
               ));
  endtask

  localparam int FLUSH_ABORT_JOBS = 12;
  localparam longint FLUSH_ABORT_WAIT = 20_000;
  // far beyond the last abort, so no read issued after a flush returns a page before its cancel
  localparam int FLUSH_ABORT_TR = 5000;

  function automatic bit stage_h_owed(int c, int index);
    tag_t t;
    if (line_state[c].size() <= index || line_state[c][index] != LINE_LIVE) return 0;
    t = line_tag(c, index);
    return read_busy[t] && read_busy_chan[t] == c && job_reads[t].size() == 1;
  endfunction

  function automatic logic [APB_DATA_W-1:0] synced_bits(logic [NUM_CHANS-1:0] mask);
    logic [APB_DATA_W-1:0] bits = '0;
    for (int c = 0; c < NUM_CHANS; c++)
    if (mask[c]) bits[c*UGR_CHAN_STATUS_STRIDE+UGR_CHAN_STATUS_SYNCED_LSB] = 1'b1;
    return bits;
  endfunction

  // lines first[c] to first[c] + 11 of each channel c in the mask
  function automatic void flush_abort_lines(logic [NUM_CHANS-1:0] mask, int first[NUM_CHANS],
                                            output line_ref_t lines[$]);
    lines.delete();
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (!mask[c]) continue;
      for (int i = first[c]; i < first[c] + FLUSH_ABORT_JOBS; i++)
      lines.push_back('{chan: c, index: i});
    end
  endfunction

  // The swept lines have their stage-H reads taken and never answered. The channels are flushed
  // in access cycle A, which ends all those reads in A + 2, and aborted in access cycle
  // A + 2 + d. missing counts the jobs without sense_error.
  task automatic flush_abort_point(logic [NUM_CHANS-1:0] mask, int first[NUM_CHANS], int d,
                                   output int missing);
    line_ref_t lines        [$];
    longint    flush_at;
    longint    abort_at;
    longint    start;
    bit        owed;
    int        jobs = 0;
    int        aborted = 0;
    int        flagged = 0;
    string     lacking = "";
    string     what;

    // reads that the sequencer takes and never answers
    flush_abort_lines(mask, first, lines);
    foreach (lines[n]) tb.inject(lines[n].chan, line_tag(lines[n].chan, lines[n].index), INJ_HANG);
    for (int c = 0; c < NUM_CHANS; c++) begin
      if (!mask[c]) continue;
      tb.set_tr(c, FLUSH_ABORT_TR, FLUSH_ABORT_TR);
      tb.u_req.hold_from[c] = first[c] + FLUSH_ABORT_JOBS;
    end
    start = cycle;
    do begin
      @(posedge tb.clk);
      owed = 1;
      foreach (lines[n]) if (!stage_h_owed(lines[n].chan, lines[n].index)) owed = 0;
    end while (!owed && cycle - start < FLUSH_ABORT_WAIT);
    if (!owed) tb_error($sformatf("d = %0d: the stage-H reads were never all taken", d));

    // flush, and abort d cycles after the flush has acted
    flush_at = cycle + 3;
    abort_at = flush_at + 2 + longint'(d);
    write_at(flush_at, UGR_REG_CHAN_FLUSH, APB_DATA_W'(mask), "flush");
    write_at(abort_at, UGR_REG_CHAN_ABORT, APB_DATA_W'(mask), "abort");

    // Every stage-H read has failed and a later read is cancelled long before its tR, so no
    // job can reach a verdict.
    foreach (lines[n]) abort_class[line_tag(lines[n].chan, lines[n].index)] = ABORT_MUST;
    what = $sformatf("flushed and aborted at d = %0d", d);
    foreach (lines[n]) wait_until_done(lines[n].chan, lines[n].index, what);

    // ABORTED with sense_error on every completion
    foreach (tb.u_sb.cpl_log[k]) begin
      foreach (lines[n]) begin
        if (tb.u_sb.cpl_log[k].chan != lines[n].chan || tb.u_sb.cpl_log[k].index != lines[n].index)
          continue;
        jobs++;
        if (tb.u_sb.cpl_log[k].status == CPL_ABORTED) aborted++;
        if (tb.u_sb.cpl_log[k].flags.sense_error) flagged++;
        else lacking = {lacking, $sformatf(" %0d.%0d", lines[n].chan, lines[n].index + 1)};
      end
    end
    missing = jobs - flagged;
    $display(
        "FIGURE flush_abort channels %b d %0d flush %0d abort %0d jobs %0d aborted %0d sense_error %0d",
        mask, d, flush_at, abort_at, jobs, aborted, flagged);
    if (jobs != lines.size())
      tb_error($sformatf("d = %0d: %0d completions, expected %0d", d, jobs, lines.size()));
    if (aborted != jobs)
      tb_error($sformatf("d = %0d: %0d of %0d jobs ended ABORTED", d, aborted, jobs));
    if (missing > 0)
      tb_note($sformatf("d = %0d: without sense_error (channel.line):%s", d, lacking));

    // back in service once the flush markers have returned
    tb.u_apb.poll(UGR_REG_CHAN_STATUS, synced_bits(mask), synced_bits(mask), "flush marker");
    tb.u_apb.chan_enable(mask);
  endtask

  // Channel 1 is flushed with twelve stage-H reads owed and aborted d cycles after the flush
  // acts, for d from 1 to 24, while the other channels stream. Channels 1 to 3 are then flushed
  // and aborted together, so that 36 reads end in one cycle, while channel 0 streams. Every
  // swept job must end ABORTED with sense_error, and every other job as the model says.
  task automatic run_flush_abort();
    localparam int CHAN = 1;
    localparam int POINTS = 24;
    localparam int TRAFFIC_LINES = 4;
    localparam logic [NUM_CHANS-1:0] MEET = 4'b1110;
    localparam int MEET_D[8] = '{1, 4, 9, 14, 19, 24, 30, 36};
    int    first       [NUM_CHANS];
    int    expected    [NUM_CHANS];
    int    done_before [NUM_CHANS];
    int    missing;
    string failed = "";

    // the case holds the swept jobs after the traffic lines of channels 2 and 3
    expected = '{
        0,
        (POINTS + $size(MEET_D)) * FLUSH_ABORT_JOBS,
        TRAFFIC_LINES + $size(MEET_D) * FLUSH_ABORT_JOBS,
        TRAFFIC_LINES + $size(MEET_D) * FLUSH_ABORT_JOBS
    };
    for (int c = 1; c < NUM_CHANS; c++) begin
      if (req_lines[c].size() != expected[c])
        tb_error(
            $sformatf(
            "channel %0d has %0d lines, the test needs %0d", c, req_lines[c].size(), expected[c]));
    end

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = 0;
    for (int c = 2; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = TRAFFIC_LINES;
    boot();
    start_script();
    while (!script_done) @(posedge tb.clk);

    // every swept job issues a read after its failed stage-H read in the model
    for (int c = 1; c < NUM_CHANS; c++) begin
      for (int i = (c == CHAN) ? 0 : TRAFFIC_LINES; i < req_lines[c].size(); i++) begin
        longint key = tb.u_sb.read_key(i, 1);
        if (!tb.u_sb.model_reads[c].exists(key) || tb.u_sb.model_reads[c][key].size() < 2)
          tb_error($sformatf("channel %0d line %0d has no read after stage H", c, i + 1));
      end
    end

    // channel 1 alone
    for (int c = 0; c < NUM_CHANS; c++) done_before[c] = tb.u_sb.chan_completions[c];
    first = '{default: 0};
    for (int d = 1; d <= POINTS; d++) begin
      first[CHAN] = (d - 1) * FLUSH_ABORT_JOBS;
      flush_abort_point(4'(1 << CHAN), first, d, missing);
      if (missing > 0) failed = {failed, $sformatf(" %0d (%0d)", d, missing)};
    end
    if (failed != "")
      tb_error($sformatf("channel 1: jobs without sense_error at d (jobs):%s", failed));
    others_flowing(CHAN, done_before, "while channel 1 was swept");

    // channels 1 to 3 together, once the traffic of channels 2 and 3 has completed
    for (int c = 2; c < NUM_CHANS; c++)
      for (int i = 0; i < TRAFFIC_LINES; i++) wait_until_done(c, i, "traffic");
    done_before[0] = tb.u_sb.chan_completions[0];
    failed = "";
    foreach (MEET_D[k]) begin
      first[CHAN] = (POINTS + k) * FLUSH_ABORT_JOBS;
      for (int c = 2; c < NUM_CHANS; c++) first[c] = TRAFFIC_LINES + k * FLUSH_ABORT_JOBS;
      flush_abort_point(MEET, first, MEET_D[k], missing);
      if (missing > 0) failed = {failed, $sformatf(" %0d (%0d)", MEET_D[k], missing)};
    end
    if (failed != "")
      tb_error($sformatf("channels 1 to 3: jobs without sense_error at d (jobs):%s", failed));
    $display("FIGURE flush_abort meeting channel 0 completions %0d",
             tb.u_sb.chan_completions[0] - done_before[0]);
    if (tb.u_sb.chan_completions[0] == done_before[0])
      tb_error("channel 0 completed nothing while channels 1 to 3 were flushed together");

    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    finish_traffic();
  endtask

  // Channel 2 is aborted with eight jobs whose reads are held and enabled again at once. The
  // eight still end ABORTED while the requests after them are taken and run normally, and the
  // abort raises no CHAN_IDLE.
  task automatic run_abort_enable();
    localparam int CHAN = 2;
    localparam int ABORT_LINES = 8;
    logic   [UGR_CHAN_STATUS_STRIDE-1:0] status;
    longint                              enable_at;
    tag_t                                later_tag = line_tag(CHAN, ABORT_LINES);
    int                                  must = 0;
    int                                  aborted_live = 0;

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.set_hold(CHAN, 1);
    tb.u_req.hold_from[CHAN] = ABORT_LINES;
    for (int i = 0; i < ABORT_LINES; i++) wait_line_live(CHAN, i, "before the abort");
    wait_cycles(500);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);

    // abort, then enable in the next access
    tb.u_apb.chan_abort(4'(1 << CHAN));
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_live[t] && job_chan[t] == CHAN) begin
        abort_class[t] = ABORT_MUST;
        must++;
      end
    end
    tb.u_apb.chan_enable(4'(1 << CHAN));
    enable_at = cycle;
    $display("FIGURE abort_enable jobs_in_flight %0d enable %0d", must, enable_at);
    if (must != ABORT_LINES)
      tb_error($sformatf(
               "%0d jobs of channel 2 in flight at the abort, expected %0d", must, ABORT_LINES));
    tb.u_apb.chan_status(CHAN, status);
    if (!status[UGR_CHAN_STATUS_ENABLED_LSB] || status[UGR_CHAN_STATUS_QUIESCING_LSB] ||
        status[UGR_CHAN_STATUS_ABORTING_LSB] || status[UGR_CHAN_STATUS_IDLE_LSB])
      tb_error($sformatf("CHAN_STATUS of channel 2 reads %b after the early enable", status));

    // a later request is taken while the aborted jobs still wait for their held reads
    tb.u_req.hold_from[CHAN] = -1;
    wait_line_live(CHAN, ABORT_LINES, "after the enable");
    for (int t = 0; t < NUM_TAGS; t++)
      if (tag_live[t] && abort_class[t] == ABORT_MUST) aborted_live++;
    $display("FIGURE abort_enable later_request_taken %0d aborted_jobs_in_flight %0d",
             job_accept_cycle[later_tag], aborted_live);
    if (aborted_live == 0)
      tb_error("every aborted job had completed before the first request after the enable");
    wait_cycles(300);
    tb.set_hold(CHAN, 0);
    wait_chan_idle(CHAN);
    if (tb.u_sb.status_count[CPL_ABORTED] != must)
      tb_error($sformatf(
               "%0d jobs ended ABORTED, %0d were in flight at the abort",
               tb.u_sb.status_count[CPL_ABORTED],
               must
               ));
    wait_cycles(100);
    chan_status_check(CHAN, UGR_CHAN_STATUS_IDLE_LSB, 1, "channel 2 drained after the enable");
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 0, "channel 2 enabled before it was idle");
    finish_traffic();
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 0, "end of the traffic");
  endtask

  function automatic logic [APB_ADDR_W-1:0] code_addr(int row, int col);
    return APB_ADDR_W'(int'(UGR_WIN_CODE) + row * int'(UGR_WIN_CODE_ROW_STRIDE) +
                       col * int'(UGR_WIN_CODE_COL_STRIDE));
  endfunction

  // A commit that the code checks must refuse with the given cause. Nothing of the epoch may
  // move, and the access right after the commit write must not show an earlier result.
  task automatic commit_refused(code_err_e cause, logic [APB_DATA_W-1:0] epoch_before,
                                logic [APB_DATA_W-1:0] drain_before, string what);
    localparam logic [APB_DATA_W-1:0] DRAIN_EPOCH = (32'(1) << (UGR_DRAIN_VALID_LSB + 1)) - 1;
    localparam logic [APB_DATA_W-1:0] RESULT = (32'(1) << UGR_COMMIT_STATUS_ERROR_LSB) |
        (APB_DATA_W'((1 << UGR_COMMIT_STATUS_CAUSE_W) - 1) << UGR_COMMIT_STATUS_CAUSE_LSB);
    logic [APB_DATA_W-1:0] failed;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] unused;
    bit                    error;

    failed = (32'(1) << UGR_COMMIT_STATUS_ERROR_LSB) |
        (APB_DATA_W'(cause) << UGR_COMMIT_STATUS_CAUSE_LSB);
    $display("FIGURE commit_error %s jobs_in_flight %0d", what, in_flight);
    tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, unused, error);
    if (error) tb_error($sformatf("%s: the commit write ended with PSLVERR", what));
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, status);
    if (status[UGR_COMMIT_STATUS_BUSY_LSB] ? (status & RESULT) != '0 : status != failed)
      tb_error($sformatf("%s: COMMIT_STATUS reads %h right after the commit write", what, status));
    wait_commit_done(what);
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, failed, '1, what);
    tb.u_apb.read_check(UGR_REG_EPOCH, epoch_before, '1, what);
    tb.u_apb.read_check(UGR_REG_DRAIN, drain_before & DRAIN_EPOCH, DRAIN_EPOCH, what);
    tb.u_apb.read_check(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_COMMIT_ERROR_LSB,
                        (32'(1) << UGR_IRQ_COMMIT_ERROR_LSB) | (32'(1) << UGR_IRQ_COMMIT_DONE_LSB),
                        what);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_COMMIT_ERROR_LSB);
  endtask

  // Five commits under traffic in epoch 1, each refused by one of the code checks, with the
  // shadow put back after each. The commit of epoch 2 that follows takes the staging slot, and
  // jobs of both epochs complete as the model says.
  task automatic run_commit_error();
    // code limits of the specification, typed in
    localparam int ROWS_OVER = 21;
    localparam int LAYER_LIMIT = 48;
    localparam int CIRCULANT_LIMIT = 768;
    localparam int FIRST_LINES = 10;
    localparam int ROW = 0;
    localparam logic [APB_DATA_W-1:0] VALID = 32'(1) << UGR_CODE_ENTRY_VALID_LSB;
    logic [APB_DATA_W-1:0] epoch_before;
    logic [APB_DATA_W-1:0] drain_before;
    logic [APB_DATA_W-1:0] dim;
    logic [APB_DATA_W-1:0] bf;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] moved_value  [$];
    int                    moved_row    [$];
    int                    empty_cols   [$];
    int                    cols;
    int                    weight = 0;
    int                    circulants;
    bit                    refused;

    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = FIRST_LINES;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(1500);
    if (in_flight == 0) tb_error("no job is in flight at the first refused commit");
    tb.u_apb.read(UGR_REG_EPOCH, epoch_before);
    tb.u_apb.read(UGR_REG_DRAIN, drain_before);
    tb.u_apb.read(UGR_REG_CODE_DIM, dim);
    tb.u_apb.read(UGR_REG_CODE_BF, bf);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, '1);
    cols = int'(dim[UGR_CODE_DIM_ROWS_LSB+:UGR_CODE_DIM_ROWS_W]) + INFO_COLS;

    // block rows outside 16 to 20
    tb.u_apb.write(UGR_REG_CODE_DIM, APB_DATA_W'(ROWS_OVER));
    commit_refused(CODE_ERR_ROWS, epoch_before, drain_before, "21 block rows");
    tb.u_apb.write(UGR_REG_CODE_DIM, dim);

    // a weight equal to the lower thresholds
    tb.u_apb.write(UGR_REG_CODE_BF,
                   (bf & ~(APB_DATA_W'((1 << UGR_CODE_BF_WEIGHT_W) - 1) <<
                                              UGR_CODE_BF_WEIGHT_LSB)) |
                                    (APB_DATA_W'(3) << UGR_CODE_BF_WEIGHT_LSB));
    commit_refused(CODE_ERR_THRESH, epoch_before, drain_before, "weight 3");
    tb.u_apb.write(UGR_REG_CODE_BF, bf);

    // the empty entries of block row 0, whose columns all have weight 5
    for (int col = 0; col < cols; col++) begin
      tb.u_apb.read(code_addr(ROW, col), data);
      if ((data & VALID) != '0) weight++;
      else empty_cols.push_back(col);
    end
    circulants = 5 * cols;
    $display("FIGURE commit_error row %0d weight %0d code circulants %0d", ROW, weight, circulants);
    if (weight + CIRCULANT_LIMIT - circulants + 1 <= LAYER_LIMIT ||
        empty_cols.size() <= CIRCULANT_LIMIT - circulants)
      tb_error("block row 0 cannot take the circulants that this test adds");

    // one circulant more makes a column of weight 6
    tb.u_apb.write(code_addr(ROW, empty_cols[0]), VALID);
    commit_refused(CODE_ERR_COL_WEIGHT, epoch_before, drain_before, "a column of weight 6");

    // 769 circulants, which also break the column and layer weights
    for (int i = 1; i <= CIRCULANT_LIMIT - circulants; i++)
      tb.u_apb.write(code_addr(ROW, empty_cols[i]), VALID | APB_DATA_W'(i));
    commit_refused(CODE_ERR_CIRCS, epoch_before, drain_before, "769 circulants");
    for (int i = 0; i <= CIRCULANT_LIMIT - circulants; i++)
      tb.u_apb.write(code_addr(ROW, empty_cols[i]), '0);

    // circulants moved into row 0 from the rows below, so only its layer weight breaks
    for (int i = 0; i < LAYER_LIMIT + 1 - weight; i++) begin
      for (int row = ROW + 1; row < cols - INFO_COLS; row++) begin
        tb.u_apb.read(code_addr(row, empty_cols[i]), data);
        if ((data & VALID) != '0) begin
          moved_row.push_back(row);
          moved_value.push_back(data);
          tb.u_apb.write(code_addr(row, empty_cols[i]), '0);
          tb.u_apb.write(code_addr(ROW, empty_cols[i]), data);
          break;
        end
      end
    end
    if (moved_row.size() != LAYER_LIMIT + 1 - weight)
      tb_error("a column of block row 0 has no circulant in the rows below");
    commit_refused(CODE_ERR_LAYER_WEIGHT, epoch_before, drain_before, "a layer of weight 49");
    foreach (moved_row[i]) begin
      tb.u_apb.write(code_addr(ROW, empty_cols[i]), '0);
      tb.u_apb.write(code_addr(moved_row[i], empty_cols[i]), moved_value[i]);
    end

    // epoch 2 from the shadow as the case writes it
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
    if (data[UGR_COMMIT_STATUS_ERROR_LSB] ||
        data[UGR_COMMIT_STATUS_CAUSE_LSB+:UGR_COMMIT_STATUS_CAUSE_W] != '0)
      tb_error($sformatf("COMMIT_STATUS reads %h right after the commit of epoch 2", data));
    wait_commit_done("commit of epoch 2");
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 0, '1, "after the commit of epoch 2");
    tb.u_apb.read_check(UGR_REG_EPOCH, (32'(1) << UGR_EPOCH_VALID_LSB) | 32'd2,
                        (32'(1) << UGR_EPOCH_VALID_LSB) | 32'hffff, "epoch after the refusals");
    tb.u_apb.read_check(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_COMMIT_DONE_LSB,
                        (32'(1) << UGR_IRQ_COMMIT_ERROR_LSB) | (32'(1) << UGR_IRQ_COMMIT_DONE_LSB),
                        "after the commit of epoch 2");
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    finish_traffic();
    for (int e = 1; e <= 2; e++) begin
      if (!tb.u_sb.epoch_completions.exists(e)) tb_error($sformatf("no job ran in epoch %0d", e));
      else
        $display("FIGURE commit_error epoch %0d completions %0d", e, tb.u_sb.epoch_completions[e]);
    end
  endtask

  // first AXI write of each tag's user data
  longint first_data_write[NUM_TAGS] = '{default: -1};

  always @(posedge tb.clk) begin
    logic [AXI_ADDR_W-1:0] offset;
    tag_t                  t;
    if (tb.rst_n) begin
      for (int c = 0; c < NUM_CHANS; c++)
      if (tb.req_valid[c] && tb.req_ready[c]) first_data_write[tb.req_data[c].tag] = -1;
      if (tb.axi_awvalid && tb.axi_awready) begin
        offset = tb.axi_awaddr - {data_base[AXI_ADDR_W-1:12], 12'h0};
        t = tag_t'(offset / AXI_ADDR_W'(DATA_STRIDE));
        if (offset < AXI_ADDR_W'(NUM_TAGS * DATA_STRIDE) && first_data_write[t] < 0)
          first_data_write[t] = cycle;
      end
    end
  end

  // ugr_bf decodes of one expected completion, counted as count_decodes counts them
  function automatic bit expected_decodes(cpl_expect_t exp, output longint decodes,
                                          output longint iterations);
    longint limit = longint'(BF_ITER_LIMIT_DEFAULT);
    decodes = 0;
    iterations = 0;
    case (exp.status)
      CPL_CLEAN, CPL_PARITY: ;
      CPL_HARD: begin
        decodes = 1;
        iterations = longint'(exp.iterations);
      end
      CPL_RETRY: begin
        decodes = longint'(exp.steps) + 1;
        iterations = limit * longint'(exp.steps) + longint'(exp.iterations);
      end
      CPL_SOFT: begin
        decodes = longint'(exp.steps);
        iterations = limit * longint'(exp.steps);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // The hard-path targets hold for decodes that average at most three iterations, so the case
  // must stay inside that condition. The average is taken over the model's completions.
  localparam real RATED_ITERATIONS = 3.0;

  function automatic void rated_iterations_check();
    longint decodes = 0;
    longint iterations = 0;
    longint job_decodes;
    longint job_iterations;
    int     jobs = 0;
    int     uncountable = 0;
    int     index;
    real    average;

    for (int c = 0; c < NUM_CHANS; c++) begin
      for (
          int found = tb.u_sb.expects[c].first(index);
          found != 0;
          found = tb.u_sb.expects[c].next(index)
      ) begin
        jobs++;
        if (tb.u_sb.expects[c][index].size() == 1 && expected_decodes(
                tb.u_sb.expects[c][index][0], job_decodes, job_iterations
            )) begin
          decodes += job_decodes;
          iterations += job_iterations;
        end else uncountable++;
      end
    end
    average = (decodes > 0) ? real'(iterations) / real'(decodes) : 0.0;
    $display(
        "FIGURE rated_iterations jobs %0d decodes %0d iterations %0d average %0.3f limit %0.1f",
        jobs, decodes, iterations, average, RATED_ITERATIONS);
    if (uncountable > 0)
      tb_error($sformatf("%0d expected completions whose decodes cannot be counted", uncountable));
    if (decodes == 0) tb_error("the case has no ugr_bf decode");
    if (average > RATED_ITERATIONS)
      tb_error($sformatf(
               "the model's decodes average %0.3f iterations, above the rated %0.1f",
               average,
               RATED_ITERATIONS
               ));
  endfunction

  // Four hard pages landing together behind a decode at the iteration limit while ugr_ms drains
  // a soft decode. The soft job's reads pass the held ports, and the page at the limit is let
  // through a fixed lead after the last soft page, which puts the soft drain among the four.
  localparam int FOUR_LEAD = 2900;

  task automatic run_latency_soft_four();
    localparam int HARD_LINE_CHAN0 = 2;
    tag_t        soft_tag = line_tag(0, 0);
    tag_t        failing = line_tag(0, 1);
    tag_t        hard_tags                 [NUM_CHANS];
    int          hard_lines                [NUM_CHANS];
    int          lead = FOUR_LEAD;
    longint      soft_end;
    longint      landed = 0;
    longint      last_write = 0;
    longint      worst = 0;
    longint      iterations = 0;
    cpl_expect_t exp;

    void'($value$plusargs("soft_lead=%d", lead));
    tb.set_sequencers(500, 500, 1, 1, 0, 100, 100);
    tb.set_order_random(0);
    for (int c = 0; c < NUM_CHANS; c++) begin
      hard_lines[c] = (c == 0) ? HARD_LINE_CHAN0 : 0;
      hard_tags[c]  = line_tag(c, hard_lines[c]);
      tb.set_hold(c, 1);
    end
    tb.g_seq[0].u_bfm.pass[soft_tag] = 1;
    boot();
    start_script();

    // soft job through stages H, R and T to its strobe read
    while (port_soft_end[soft_tag] < 0) begin
      @(posedge tb.clk);
      if (cycle > 300_000) begin
        tb_error("the soft read of channel 0 line 1 never landed");
        return;
      end
    end
    soft_end = port_soft_end[soft_tag];
    tb.g_seq[0].u_bfm.pass[soft_tag] = 0;

    // the page at the limit, then the four pages at once
    while (cycle < soft_end + longint'(lead)) @(posedge tb.clk);
    land_behind_limit(failing);

    for (int c = 0; c < NUM_CHANS; c++) begin
      $display("FIGURE latency_soft_four channel %0d tag %0d cycles %0d landed %0d first_write %0d",
               c, hard_tags[c], tb.u_sb.latency_of_tag[hard_tags[c]], first_read_end[hard_tags[c]],
               first_data_write[hard_tags[c]]);
      if (tb.u_sb.latency_of_tag[hard_tags[c]] == 0)
        tb_error($sformatf("tag %0d was not measured as a hard codeword", hard_tags[c]));
      if (tb.u_sb.latency_of_tag[hard_tags[c]] > worst)
        worst = tb.u_sb.latency_of_tag[hard_tags[c]];
      if (first_read_end[hard_tags[c]] > landed) landed = first_read_end[hard_tags[c]];
      if (first_data_write[hard_tags[c]] > last_write) last_write = first_data_write[hard_tags[c]];
      exp = tb.u_sb.expects[c][hard_lines[c]][0];
      if (exp.status != CPL_HARD)
        tb_error($sformatf("channel %0d line %0d is not HARD in the model", c, hard_lines[c] + 1));
      iterations += longint'(exp.iterations);
    end
    $display(
        "FIGURE latency_soft_four soft_page %0d limit_page %0d hard_pages %0d soft_first_write %0d",
        soft_end, first_read_end[failing], landed, first_data_write[soft_tag]);
    $display("FIGURE latency_soft_four maximum %0d limit %0d model_iterations %0.2f", worst,
             HARD_LATENCY_LIMIT, real'(iterations) / real'(NUM_CHANS));

    if (worst > longint'(HARD_LATENCY_LIMIT))
      tb_error($sformatf(
               "a hard codeword behind the failing one and the soft drain took %0d cycles", worst));
    if (real'(iterations) / real'(NUM_CHANS) > RATED_ITERATIONS)
      tb_error($sformatf(
               "the four hard codewords average %0.2f iterations in the model",
               real'(iterations) / real'(NUM_CHANS)
               ));

    // the soft job's data must leave after the four pages landed and before the last of them
    if (!(first_data_write[soft_tag] > landed && first_data_write[soft_tag] < last_write))
      tb_error($sformatf(
               "the soft job wrote first at cycle %0d, outside the hard pages' %0d to %0d",
               first_data_write[soft_tag],
               landed,
               last_write
               ));
  endtask

  // Soft decode rate at a tR near 10,300 cycles with six strobes per job, where a soft slot held
  // through the min-sum decode would leave ugr_ms waiting. The first SOFT_SLOTS soft reads start
  // together and hide the slot turnaround, so the rate after them is checked as well.
  localparam int LONG_TR = 10300;

  task automatic run_soft_long_tr();
    longint times  [$];
    longint whole;
    longint steady;

    tb.set_sequencers(LONG_TR, LONG_TR, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    tb.u_dram.aw_ready_pct = 75;
    tb.u_dram.w_ready_pct  = 75;
    $display("FIGURE soft_long_tr_setup tR %0d cycles, fixed 10 iterations", LONG_TR);
    boot();
    start_script();
    finish_traffic();

    foreach (tb.u_sb.cpl_log[i])
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) times.push_back(tb.u_sb.cpl_log[i].cycle);
    if (times.size() < 4 * SOFT_SLOTS) begin
      tb_error($sformatf("only %0d SOFT completions to measure", times.size()));
      return;
    end
    times.sort();
    whole  = (times[$] - times[0]) / (longint'(times.size()) - 1);
    steady = (times[$] - times[SOFT_SLOTS-1]) / (longint'(times.size()) - longint'(SOFT_SLOTS));
    $display("FIGURE soft_long_tr codewords %0d cycles_per_codeword %0d gbps %0.2f", times.size(),
             whole, USER_BITS * CLOCK_HZ / real'(whole) / 1.0e9);
    $display("FIGURE soft_long_tr after_first_slots cycles_per_codeword %0d gbps %0.2f limit %0d",
             steady, USER_BITS * CLOCK_HZ / real'(steady) / 1.0e9, SOFT_CYCLES_LIMIT);
    if (whole > longint'(SOFT_CYCLES_LIMIT))
      tb_error($sformatf("soft decoding took %0d cycles per codeword", whole));
    if (steady > longint'(SOFT_CYCLES_LIMIT))
      tb_error($sformatf("soft decoding took %0d cycles per codeword after the first slots", steady
               ));
  endtask

  // epoch numbers modulo 65,536 and the window of RETIRED
  localparam int EPOCH_SPAN = 1 << EPOCH_W;
  localparam int RETIRED_WINDOW = EPOCH_SPAN / 2 - 1;
  localparam int WRAP_NEAR = 8;
  localparam logic [APB_DATA_W-1:0] EPOCH_VALID = 32'(1) << UGR_EPOCH_VALID_LSB;
  localparam logic [APB_DATA_W-1:0] EPOCH_FIELDS = EPOCH_VALID | APB_DATA_W'(EPOCH_SPAN - 1);

  // RETIRED as the specification gives it, for the active epoch and the draining epoch while
  // it has live jobs (-1 when it has none)
  function automatic bit retired_rule(int epoch, int active, int draining_live);
    int behind = (active - epoch) & (EPOCH_SPAN - 1);
    return epoch != active && epoch != draining_live && behind >= 1 && behind <= RETIRED_WINDOW;
  endfunction

  task automatic retired_check(int epoch, bit expected, string what);
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] want;
    want = (APB_DATA_W'(expected) << UGR_RETIRED_FLAG_LSB) | APB_DATA_W'(epoch);
    tb.u_apb.write(UGR_REG_RETIRED, APB_DATA_W'(epoch));
    tb.u_apb.read(UGR_REG_RETIRED, data);
    if (data != want)
      tb_error($sformatf("%s: RETIRED of %0d reads %h, expected %h", what, epoch, data, want));
  endtask

  // the epoch itself, the epochs just ahead, both ends of the window and the epochs just behind
  task automatic retired_around(int active, int draining_live, string what);
    localparam int AHEAD[10] = '{
        0,
        1,
        2,
        RETIRED_WINDOW,
        RETIRED_WINDOW + 1,
        RETIRED_WINDOW + 2,
        RETIRED_WINDOW + 3,
        EPOCH_SPAN - 3,
        EPOCH_SPAN - 2,
        EPOCH_SPAN - 1
    };
    int epoch;
    foreach (AHEAD[i]) begin
      epoch = (active + AHEAD[i]) % EPOCH_SPAN;
      retired_check(epoch, retired_rule(epoch, active, draining_live), what);
    end
  endtask

  // EPOCH as the rules give it after count swaps since reset, slot 0 then 2, 1, 0 and so on
  function automatic logic [APB_DATA_W-1:0] epoch_word(int count);
    int slot = (3 - count % 3) % 3;
    return EPOCH_VALID | (APB_DATA_W'(slot) << UGR_EPOCH_SLOT_LSB) | APB_DATA_W'(count % EPOCH_SPAN);
  endfunction

  localparam logic [APB_DATA_W-1:0] STATUS_VALID = (32'(1) << UGR_STATUS_INIT_DONE_LSB) |
      (32'(1) << UGR_STATUS_EPOCH_VALID_LSB);

  // first cycle in which each tag's completion was presented since the tag was last accepted
  longint cpl_shown[NUM_TAGS] = '{default: -1};

  always @(posedge tb.clk) begin
    if (tb.rst_n) begin
      for (int c = 0; c < NUM_CHANS; c++) begin
        if (tb.cpl_valid[c] && cpl_shown[tb.cpl_data[c].tag] < job_accept_cycle[tb.cpl_data[c].tag])
          cpl_shown[tb.cpl_data[c].tag] = cycle;
      end
    end
  end

  // a line that the model gives data to write in the epoch
  function automatic bit line_writes(int c, int index, int epoch);
    int seen = 0;
    foreach (tb.u_sb.expects[c][index][i]) begin
      if (tb.u_sb.expects[c][index][i].epoch != epoch) continue;
      seen++;
      if (tb.u_sb.expects[c][index][i].status inside {CPL_UNCORRECTABLE, CPL_ERASED, CPL_ABORTED})
        return 0;
    end
    return seen > 0;
  endfunction

  // A read returns the state of its access cycle. With the completion queued in cycle q,
  // DRAIN and RETIRED count the job gone from q + 2, where a waiting commit also swaps, so the
  // swap shows from q + 3 and reads up to q + 1 see the job live.
  function automatic void queueing_check(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                                         longint after, int epoch, int live, int count, bit swap,
                                         string what);
    localparam logic [APB_DATA_W-1:0] DRAIN_LIVE_MASK =
        APB_DATA_W'((1 << UGR_DRAIN_LIVE_W) - 1) << UGR_DRAIN_LIVE_LSB;
    int                    left = after >= 2 ? live - 1 : live;
    bit                    swapped = swap && left == 0 && after >= 3;
    logic [APB_DATA_W-1:0] want;
    logic [APB_DATA_W-1:0] mask = '1;
    case (addr)
      UGR_REG_DRAIN: begin
        if (swapped) begin
          want = APB_DATA_W'(count % EPOCH_SPAN) |
              (APB_DATA_W'((data & DRAIN_LIVE_MASK) != 0) << UGR_DRAIN_VALID_LSB);
          mask = ~DRAIN_LIVE_MASK;
        end else begin
          want = APB_DATA_W'(epoch) | (APB_DATA_W'(left != 0) << UGR_DRAIN_VALID_LSB) |
              (APB_DATA_W'(left) << UGR_DRAIN_LIVE_LSB);
        end
      end
      UGR_REG_RETIRED: want = APB_DATA_W'(epoch) | (APB_DATA_W'(left == 0) << UGR_RETIRED_FLAG_LSB);
      UGR_REG_EPOCH: want = epoch_word(swapped ? count + 1 : count);
      UGR_REG_STATUS: want = STATUS_VALID;
      UGR_REG_COMMIT_STATUS:
      want = swap && !swapped ? (32'(1) << UGR_COMMIT_STATUS_BUSY_LSB) |
          (32'(1) << UGR_COMMIT_STATUS_WAITING_LSB) : '0;
      UGR_REG_IRQ_STATUS: begin
        want = APB_DATA_W'(swapped) << UGR_IRQ_COMMIT_DONE_LSB;
        mask = 32'(1) << UGR_IRQ_COMMIT_DONE_LSB;
      end
      default: begin
        tb_error($sformatf("%s: no rule for register %h", what, addr));
        return;
      end
    endcase
    if ((data & mask) != want)
      tb_error($sformatf(
               "%s: register %h reads %h %0d cycles after the queueing, expected %h under mask %h",
               what,
               addr,
               data,
               after,
               want,
               mask
               ));
  endfunction

  // Held jobs of the draining epoch on one channel let go one at a time, jobs without data
  // first. Each metadata response is placed on a planned cycle q, and back-to-back reads around
  // it check DRAIN, RETIRED and, for the last job, the swap of a waiting commit. The reads fall
  // on alternate cycles, so the jobs alternate between reads in q + 1 and q + 2 (even), and the
  // last job reads bound in that cycle. count is the number of swaps since reset.
  task automatic queueing_probe(int c, int indices[$], int epoch, int count, bit swap, bit even,
                                logic [APB_ADDR_W-1:0] bound, string what);
    localparam longint LEAD = 8;
    localparam longint LIMIT = 300_000;
    logic   [APB_ADDR_W-1:0] addrs    [$];
    logic   [APB_DATA_W-1:0] data     [$];
    longint                  ends     [$];
    logic   [APB_DATA_W-1:0] drain;
    logic   [APB_DATA_W-1:0] unused;
    int                      order    [$];
    int                      index;
    int                      live;
    bit                      last;
    bit                      error;
    bit                      job_even;
    tag_t                    t;
    longint                  start;
    longint                  planned;
    longint                  queued;

    foreach (indices[i]) if (!line_writes(c, indices[i], epoch)) order.push_back(indices[i]);
    foreach (indices[i]) if (line_writes(c, indices[i], epoch)) order.push_back(indices[i]);
    if (!line_writes(c, order[$], epoch))
      tb_error($sformatf("%s: no held job of epoch %0d writes data", what, epoch));

    foreach (order[j]) begin
      index = order[j];
      t = line_tag(c, index);
      live = order.size() - j;
      last = j == order.size() - 1;

      // the held jobs are the live jobs of the epoch
      start = cycle;
      do begin
        tb.u_apb.lock();
        @(posedge tb.clk);
        tb.u_apb.transfer(0, UGR_REG_DRAIN, '0, drain, error);
        tb.u_apb.unlock();
        if (error) tb_error($sformatf("%s: a read of DRAIN was refused", what));
        @(posedge tb.clk);
      end while (int'(drain[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W]) > live && cycle - start < LIMIT);
      if (drain != (APB_DATA_W'(epoch) | (32'(1) << UGR_DRAIN_VALID_LSB) |
                    (APB_DATA_W'(live) << UGR_DRAIN_LIVE_LSB)))
        tb_error($sformatf(
                 "%s: DRAIN reads %h with %0d held jobs of epoch %0d live", what, drain, live, epoch
                 ));
      if (!line_writes(c, index, epoch)) begin
        tb.set_pass(c, int'(t), 1);
        wait_until_done(c, index, what);
        continue;
      end

      // metadata response held once due
      tb.u_dram.meta_hold_until[t] = HOLD_FOREVER;
      tb.set_pass(c, int'(t), 1);
      start = cycle;
      do @(posedge tb.clk); while (!tb.u_dram.meta_blocked(int'(t)) && cycle - start < LIMIT);
      if (!tb.u_dram.meta_blocked(int'(t))) begin
        tb_error($sformatf("%s: the metadata response of tag %0d never came due", what, t));
        tb.u_dram.meta_hold_until[t] = -1;
        continue;
      end

      tb.u_apb.lock();
      @(posedge tb.clk);
      tb.u_apb.transfer(1, UGR_REG_RETIRED, APB_DATA_W'(epoch), unused, error);
      if (error) tb_error($sformatf("%s: the write of RETIRED was refused", what));
      if (last) begin
        @(posedge tb.clk);
        tb.u_apb.transfer(1, UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_COMMIT_DONE_LSB, unused, error);
        if (error) tb_error($sformatf("%s: the write of IRQ_STATUS was refused", what));
      end
      planned = cycle + LEAD;
      tb.u_dram.meta_hold_until[t] = planned - 1;
      job_even = even ^ ((order.size() - 1 - j) % 2 == 1);
      if (last)
        addrs = '{
            job_even ? UGR_REG_DRAIN : UGR_REG_RETIRED,
            job_even ? UGR_REG_RETIRED : UGR_REG_DRAIN,
            bound,
            UGR_REG_EPOCH,
            UGR_REG_DRAIN,
            UGR_REG_COMMIT_STATUS,
            UGR_REG_IRQ_STATUS,
            UGR_REG_RETIRED,
            UGR_REG_STATUS
        };
      else
        addrs = '{
            UGR_REG_DRAIN,
            UGR_REG_RETIRED,
            UGR_REG_DRAIN,
            UGR_REG_EPOCH,
            UGR_REG_DRAIN,
            UGR_REG_COMMIT_STATUS,
            UGR_REG_STATUS
        };
      tb.u_apb.read_train(planned - (job_even ? 2 : 3), addrs, data, ends);
      tb.u_apb.unlock();

      queued = tb.u_dram.meta_response_cycle[t];
      $display("FIGURE %s tag %0d live %0d metadata_response %0d planned %0d reads %0d to %0d",
               what, t, live, queued, planned, ends[0], ends[$]);
      if (queued != planned)
        tb_error($sformatf(
                 "%s: the metadata response of tag %0d was taken in cycle %0d, not the planned %0d",
                 what,
                 t,
                 queued,
                 planned
                 ));
      if (queued >= start)
        foreach (addrs[i])
        queueing_check(addrs[i], data[i], ends[i] - queued, epoch, live, count, swap, what);

      // the completion comes no earlier than the third cycle after its queueing
      wait_until_done(c, index, what);
      if (queued >= start && cpl_shown[t] < queued + 3)
        tb_error(
            $sformatf(
            "%s: tag %0d was presented in cycle %0d, queued in %0d", what, t, cpl_shown[t], queued
            ));
    end
  endtask

  // the model's lines of one epoch copied to another epoch that committed the same tables
  function automatic void expect_tables_of(int model_epoch, int epoch);
    cpl_expect_t line;
    longint      from;
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (tb.u_sb.expects[c][index]) begin
        foreach (tb.u_sb.expects[c][index][i]) begin
          if (tb.u_sb.expects[c][index][i].epoch != model_epoch) continue;
          line = tb.u_sb.expects[c][index][i];
          line.epoch = epoch;
          tb.u_sb.expects[c][index].push_back(line);
          break;
        end
        from = tb.u_sb.read_key(index, model_epoch);
        if (tb.u_sb.model_reads[c].exists(from))
          tb.u_sb.model_reads[c][tb.u_sb.read_key(index, epoch)] = tb.u_sb.model_reads[c][from];
      end
    end
  endfunction

  // Commit count of the swaps since reset, and the shadow script written before it (none
  // keeps the shadow of the last commit). EPOCH must follow the count modulo 65,536.
  task automatic commit_count(int count, string tables);
    logic [APB_DATA_W-1:0] unused;
    bit                    refused;
    if (tables != "") tb.u_apb.replay($sformatf("%s/%s", case_dir, tables), 0);
    tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, unused, refused);
    if (refused) tb_error($sformatf("commit %0d was refused", count));
    wait_commit_done($sformatf("commit %0d", count));
    tb.u_apb.read_check(UGR_REG_EPOCH, epoch_word(count), '1, $sformatf(
                        "epoch after commit %0d", count));
    if (count >= EPOCH_SPAN - WRAP_NEAR)
      tb.u_apb.read_check(UGR_REG_STATUS, STATUS_VALID, '1, $sformatf(
                          "STATUS after commit %0d", count));
  endtask

  // a commit that must wait for the draining epoch, polled until the wait shows
  task automatic commit_to_wait(int count, string tables);
    logic   [APB_DATA_W-1:0] data;
    bit                      refused;
    longint                  start;
    tb.u_apb.replay($sformatf("%s/%s", case_dir, tables), 0);
    tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, data, refused);
    if (refused) tb_error($sformatf("commit %0d was refused", count));
    start = cycle;
    do begin
      tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
      if (!data[UGR_COMMIT_STATUS_BUSY_LSB]) begin
        tb_error($sformatf("commit %0d did not wait for the draining epoch", count));
        break;
      end
      if (cycle - start > 100_000) begin
        tb_error($sformatf("commit %0d never reached its wait", count));
        break;
      end
    end while (!data[UGR_COMMIT_STATUS_WAITING_LSB]);
  endtask

  // lines of each channel let go in phases, each admitted in an epoch of its own
  function automatic void let_phase_go(int phase, int lines);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = (phase + 1) * lines;
  endfunction

  // a line whose job has been admitted, which its first read shows
  function automatic bit line_admitted(int c, int index);
    if (line_state[c][index] == LINE_WAITING) return 0;
    return line_state[c][index] != LINE_LIVE || job_first_read[line_tag(c, index)] >= 0;
  endfunction

  task automatic wait_phase_admitted(int phase, int lines, string what);
    longint start = cycle;
    bit     admitted;
    do begin
      @(posedge tb.clk);
      admitted = 1;
      for (int c = 0; c < NUM_CHANS; c++) begin
        for (int i = phase * lines; i < (phase + 1) * lines; i++)
        if (!line_admitted(c, i)) admitted = 0;
      end
    end while (!admitted && cycle - start < 100_000);
    if (!admitted) tb_error($sformatf("the jobs of %s were not all admitted", what));
  endtask

  // every job of a phase must report the epoch active when the phase was let go
  function automatic void phase_epochs(int lines, int epochs[$], string what);
    int seen[$];
    seen = '{};
    foreach (epochs[p]) seen.push_back(0);
    foreach (tb.u_sb.cpl_log[k]) begin
      int phase = tb.u_sb.cpl_log[k].index / lines;
      if (phase >= epochs.size()) continue;
      seen[phase]++;
      if (tb.u_sb.cpl_log[k].epoch != epochs[phase])
        tb_error($sformatf(
                 "%s: channel %0d line %0d of phase %0d completed in epoch %0d, expected %0d",
                 what,
                 tb.u_sb.cpl_log[k].chan,
                 tb.u_sb.cpl_log[k].index + 1,
                 phase,
                 tb.u_sb.cpl_log[k].epoch,
                 epochs[phase]
                 ));
    end
    foreach (epochs[p]) begin
      $display("FIGURE %s phase %0d epoch %0d completions %0d", what, p, epochs[p], seen[p]);
      if (seen[p] != NUM_CHANS * lines)
        tb_error($sformatf("%s: phase %0d has %0d completions", what, p, seen[p]));
    end
  endfunction

  // Near the wrap the retry tables rotate through the three sets of the case's epochs 1 to 3,
  // set (count - 65,537) mod 3 at commit count, so the second epoch 1 has the set of the first.
  // The case writes the set of epoch 1 again as epoch 4.
  function automatic int wrap_set(int count);
    return (count - EPOCH_SPAN - 1 + 3 * EPOCH_SPAN) % 3;
  endfunction

  function automatic string wrap_file(int count);
    return $sformatf("epoch%0d.txt", wrap_set(count) == 0 ? 4 : wrap_set(count) + 1);
  endfunction

  // Commits with no traffic until the epoch nears 65,535, then five phases of jobs admitted in
  // epochs 65,534, 65,535, 0, 1 and 2, with the retry tables rotating through three sets. The
  // jobs of epoch 65,535 on channel 1 hold their reads until the commit of epoch 1 waits for
  // them, so they are live across the wrap.
  task automatic run_epoch_wrap();
    localparam int LINES = 3;
    localparam int HELD = 1;
    localparam int TABLES_FROM = EPOCH_SPAN - 3;
    localparam int CHECK_EVERY = 1024;
    localparam longint MAX_CYCLES = 400_000_000;
    logic   [APB_DATA_W-1:0] data;
    longint                  run_up;
    int                      count;
    int                      phase_epochs_list[$];
    int                      held_done;
    longint                  wrap_swap;
    int                      held_lines       [$];

    if (!$test$plusargs("max_cycles=")) tb.max_cycles = MAX_CYCLES;
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.u_apb.read_check(UGR_REG_EPOCH, EPOCH_VALID | 32'd1, EPOCH_FIELDS, "epoch after the script");
    retired_around(1, -1, "epoch 1");

    // the model's epochs 1 to 3 hold the three sets, which come round again as epochs 1 to 3
    for (int later = TABLES_FROM; later <= EPOCH_SPAN; later++)
      expect_tables_of(wrap_set(later) + 1, later % EPOCH_SPAN);

    // run-up with the tables of epoch 1
    run_up = cycle;
    for (count = 2; count < TABLES_FROM; count++) begin
      commit_count(count, "");
      if (count % CHECK_EVERY == 0) begin
        tb.u_apb.read_check(UGR_REG_STATUS, STATUS_VALID, '1, $sformatf(
                            "STATUS in the run-up at epoch %0d", count));
        retired_around(count, -1, $sformatf("run-up at epoch %0d", count));
        tb_note($sformatf("epoch %0d", count));
        $fflush();
      end
    end
    $display("FIGURE epoch_wrap run_up commits %0d cycles %0d per_commit %0d", count - 2,
             cycle - run_up, (cycle - run_up) / (longint'(count) - 2));

    // epochs 65,533 and 65,534, phase 0 let go in 65,534
    for (; count <= EPOCH_SPAN - 2; count++) commit_count(count, wrap_file(count));
    let_phase_go(0, LINES);
    wait_phase_admitted(0, LINES, "epoch 65534");

    // epoch 65,535 with channel 1 held once its jobs of 65,534 are done, phase 1 let go
    commit_count(EPOCH_SPAN - 1, wrap_file(EPOCH_SPAN - 1));
    for (int i = 0; i < LINES; i++) wait_until_done(HELD, i, "a job of epoch 65534");
    tb.set_hold(HELD, 1);
    let_phase_go(1, LINES);
    wait_phase_admitted(1, LINES, "epoch 65535");

    // the wrap to epoch 0 once 65,534 has retired
    commit_count(EPOCH_SPAN, wrap_file(EPOCH_SPAN));
    tb.u_apb.read_check(UGR_REG_STATUS, 32'(1) << UGR_STATUS_EPOCH_VALID_LSB,
                        32'(1) << UGR_STATUS_EPOCH_VALID_LSB, "STATUS in epoch 0");
    tb.u_apb.read(UGR_REG_DRAIN, data);
    $display("FIGURE epoch_wrap epoch_0 drain %h", data);
    if (data[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] != 16'(EPOCH_SPAN - 1) ||
        !data[UGR_DRAIN_VALID_LSB] || data[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W] == '0)
      tb_error($sformatf("DRAIN reads %h in epoch 0 with jobs of 65535 held", data));
    retired_around(0, EPOCH_SPAN - 1, "epoch 0");
    let_phase_go(2, LINES);
    wait_phase_admitted(2, LINES, "epoch 0");

    // epoch 1 waits for the held jobs of 65,535
    commit_to_wait(EPOCH_SPAN + 1, wrap_file(EPOCH_SPAN + 1));
    wait_cycles(2000);
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 32'(1) << UGR_COMMIT_STATUS_WAITING_LSB,
                        32'(1) << UGR_COMMIT_STATUS_WAITING_LSB,
                        "commit of epoch 1 with 65535 held");
    tb.u_apb.read_check(UGR_REG_EPOCH, epoch_word(EPOCH_SPAN), '1, "epoch while 1 waits");
    tb.u_apb.read_check(UGR_REG_STATUS, STATUS_VALID, '1, "STATUS while epoch 1 waits");
    retired_around(0, EPOCH_SPAN - 1, "epoch 0 while epoch 1 waits");

    // the held jobs of 65,535 let go one at a time, the swap to epoch 1 read cycle by cycle
    for (int i = LINES; i < 2 * LINES; i++) held_lines.push_back(i);
    queueing_probe(HELD, held_lines, EPOCH_SPAN - 1, EPOCH_SPAN, 1, 1, UGR_REG_EPOCH,
                   "epoch_wrap epoch 65535");
    tb.set_hold(HELD, 0);
    wait_commit_done("commit of epoch 1");
    tb.u_apb.read_check(UGR_REG_EPOCH, epoch_word(EPOCH_SPAN + 1), '1, "epoch after the wrap");
    tb.u_apb.read_check(UGR_REG_STATUS, STATUS_VALID, '1, "STATUS after the wrap");
    retired_check(EPOCH_SPAN - 1, 1, "epoch 1");
    retired_check(EPOCH_SPAN - 2, 1, "epoch 1");
    retired_check(2, 0, "epoch 1");
    retired_check(RETIRED_WINDOW + 2, 0, "epoch 1");
    retired_check(RETIRED_WINDOW + 3, 1, "epoch 1");
    let_phase_go(3, LINES);
    wait_phase_admitted(3, LINES, "epoch 1");

    // epochs 2 and 3, each once the draining epoch has retired
    commit_count(EPOCH_SPAN + 2, wrap_file(EPOCH_SPAN + 2));
    let_phase_go(4, LINES);
    wait_phase_admitted(4, LINES, "epoch 2");
    commit_count(EPOCH_SPAN + 3, wrap_file(EPOCH_SPAN + 3));
    finish_traffic();

    // channel 1's jobs of 65,535 completed after the swap to epoch 0
    held_done = 0;
    wrap_swap = swap_hi(EPOCH_SPAN);
    if (wrap_swap < 0) tb_error("the swap to epoch 0 was never seen");
    foreach (tb.u_sb.cpl_log[k]) begin
      if (tb.u_sb.cpl_log[k].chan == HELD && tb.u_sb.cpl_log[k].index / LINES == 1 &&
          tb.u_sb.cpl_log[k].cycle > wrap_swap)
        held_done++;
    end
    $display("FIGURE epoch_wrap epoch_65535_jobs_completed_in_epoch_0 %0d", held_done);
    if (held_done != LINES) tb_error("the held jobs of epoch 65535 did not outlive the wrap");
    phase_epochs_list = '{EPOCH_SPAN - 2, EPOCH_SPAN - 1, 0, 1, 2};
    phase_epochs(LINES, phase_epochs_list, "epoch_wrap");
  endtask

  // RETIRED of epoch numbers all round the active epoch 3 while epoch 2 drains with its jobs on
  // channel 2 held, then of the epoch that a waiting commit will make active. Each phase of
  // three jobs per channel is admitted in epochs 1 to 4 in turn. Channel 2 keeps its jobs of
  // epoch 3 held after the swap to epoch 4, so epoch 3 drains while RETIRED is polled.
  task automatic run_retired_ahead();
    localparam int LINES = 3;
    localparam int HELD = 2;
    localparam int ACTIVE = 3;
    localparam int BAND = 64;
    localparam int STRIDE = 251;
    localparam int DRAIN_HOLD = 3000;
    int                      epoch;
    int                      checked;
    logic   [APB_DATA_W-1:0] data;
    longint                  start;
    longint                  retired_at;
    longint                  live_at;
    int                      polls;
    int                      phase_epochs_list[$];
    int                      held_lines       [$];

    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    tb.u_apb.read_check(UGR_REG_EPOCH, EPOCH_VALID | 32'd1, EPOCH_FIELDS, "epoch after the script");
    retired_around(1, -1, "epoch 1 before any job");

    // phase 0 in epoch 1, done before epoch 2
    let_phase_go(0, LINES);
    wait_phase_admitted(0, LINES, "epoch 1");
    for (int c = 0; c < NUM_CHANS; c++)
      for (int i = 0; i < LINES; i++) wait_until_done(c, i, "a job of epoch 1");
    commit_count(2, "epoch2.txt");

    // phase 1 in epoch 2 with channel 2 held, then epoch 3
    tb.set_hold(HELD, 1);
    let_phase_go(1, LINES);
    wait_phase_admitted(1, LINES, "epoch 2");
    commit_count(3, "epoch3.txt");
    tb.u_apb.read(UGR_REG_DRAIN, data);
    $display("FIGURE retired_ahead epoch_3 drain %h", data);
    if (data[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] != 16'd2 || !data[UGR_DRAIN_VALID_LSB] ||
        data[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W] == '0)
      tb_error($sformatf("DRAIN reads %h in epoch 3 with jobs of epoch 2 held", data));

    // bands around the active epoch and both ends of the window, and a stride over the rest
    start   = cycle;
    checked = 0;
    for (int offset = 0; offset < EPOCH_SPAN; offset++) begin
      if (offset > BAND && offset < EPOCH_SPAN - BAND &&
          (offset < RETIRED_WINDOW + 1 - BAND || offset > RETIRED_WINDOW + 1 + BAND) &&
          offset % STRIDE != 0)
        continue;
      epoch = (ACTIVE + offset) % EPOCH_SPAN;
      retired_check(epoch, retired_rule(epoch, ACTIVE, ACTIVE - 1),
                    "epoch 3 with epoch 2 draining");
      checked++;
    end
    $display("FIGURE retired_ahead sweep epochs %0d cycles %0d", checked, cycle - start);
    tb.u_apb.read_check(UGR_REG_DRAIN, 32'd2 | (32'(1) << UGR_DRAIN_VALID_LSB),
                        32'hffff | (32'(1) << UGR_DRAIN_VALID_LSB), "DRAIN after the sweep");

    // phase 2 in epoch 3, and epoch 4 waiting for epoch 2
    let_phase_go(2, LINES);
    wait_phase_admitted(2, LINES, "epoch 3");
    commit_to_wait(4, "epoch4.txt");
    retired_around(3, 2, "epoch 4 waiting");
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 32'(1) << UGR_COMMIT_STATUS_WAITING_LSB,
                        32'(1) << UGR_COMMIT_STATUS_WAITING_LSB,
                        "commit of epoch 4 after the checks");
    // only the jobs of epoch 2 pass the hold, so epoch 3 keeps live jobs after the swap
    for (int i = LINES; i < 2 * LINES; i++) held_lines.push_back(i);
    queueing_probe(HELD, held_lines, 2, 3, 1, 0, UGR_REG_RETIRED, "retired_ahead epoch 2");
    wait_commit_done("commit of epoch 4");
    tb.u_apb.read_check(UGR_REG_EPOCH, EPOCH_VALID | 32'd4, EPOCH_FIELDS, "epoch after the wait");
    retired_check(2, 1, "epoch 4");
    tb.u_apb.read(UGR_REG_DRAIN, data);
    $display("FIGURE retired_ahead epoch_4 drain %h", data);
    if (data[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W] != 16'd3 || !data[UGR_DRAIN_VALID_LSB] ||
        data[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W] == '0)
      tb_error($sformatf("DRAIN reads %h in epoch 4 with jobs of epoch 3 held", data));
    held_lines = '{};
    for (int i = 2 * LINES; i < 3 * LINES; i++) held_lines.push_back(i);
    fork
      begin
        wait_cycles(DRAIN_HOLD);
        queueing_probe(HELD, held_lines, 3, 4, 0, 1, UGR_REG_RETIRED, "retired_ahead epoch 3");
        tb.set_hold(HELD, 0);
      end
      wait_retired(3, retired_at, live_at, polls);
    join
    for (int i = LINES; i < 2 * LINES; i++) tb.g_seq[HELD].u_bfm.pass[line_tag(HELD, i)] = 0;
    $display("FIGURE retired_ahead epoch_3 retired_at %0d polls %0d last_live_poll %0d",
             retired_at, polls, live_at);
    if (polls == 0) tb_error("epoch 3 retired before its first RETIRED poll");
    retired_around(4, -1, "epoch 4 with epoch 3 retired");

    // phase 3 in epoch 4
    let_phase_go(3, LINES);
    wait_phase_admitted(3, LINES, "epoch 4");
    finish_traffic();
    phase_epochs_list = '{1, 2, 3, 4};
    phase_epochs(LINES, phase_epochs_list, "retired_ahead");
  endtask

  // iterations reported at the completion handshake, per tag
  int cpl_iterations_seen[NUM_TAGS] = '{default: -1};

  always @(posedge tb.clk) begin
    if (tb.rst_n) begin
      for (int c = 0; c < NUM_CHANS; c++)
      if (tb.cpl_valid[c] && tb.cpl_ready[c])
        cpl_iterations_seen[tb.cpl_data[c].tag] = int'(tb.cpl_data[c].iterations);
    end
  end

  // Commits refused for a min-sum limit of 0 while epoch 1 runs, alone and beside rules that
  // come first in the order of the causes. Epoch 2 then decodes one soft job per channel at a
  // fixed 63 iterations.
  task automatic run_commit_ms_limit();
    localparam int NOISE_LINES = 32;
    localparam int ROWS_OVER = 21;
    localparam int FIXED_LIMIT = 63;
    localparam logic [APB_DATA_W-1:0] MS_LIMIT_FIELD = APB_DATA_W'((1 << UGR_CODE_MS_ITER_W) - 1)
        << UGR_CODE_MS_ITER_LSB;
    localparam logic [APB_DATA_W-1:0] BF_WEIGHT_FIELD = APB_DATA_W'((1 << UGR_CODE_BF_WEIGHT_W) - 1)
        << UGR_CODE_BF_WEIGHT_LSB;
    logic        [APB_DATA_W-1:0] epoch_before;
    logic        [APB_DATA_W-1:0] drain_before;
    logic        [APB_DATA_W-1:0] dim;
    logic        [APB_DATA_W-1:0] bf;
    logic        [APB_DATA_W-1:0] ms;
    logic        [APB_DATA_W-1:0] ms_zero;
    bit                           refused;
    bit                           found;
    cpl_expect_t                  exp;
    tag_t                         t;

    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = NOISE_LINES;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(1500);
    if (in_flight == 0) tb_error("no job is in flight at the first refused commit");
    tb.u_apb.read(UGR_REG_EPOCH, epoch_before);
    tb.u_apb.read(UGR_REG_DRAIN, drain_before);
    tb.u_apb.read(UGR_REG_CODE_DIM, dim);
    tb.u_apb.read(UGR_REG_CODE_BF, bf);
    tb.u_apb.read(UGR_REG_CODE_MS, ms);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, '1);

    // limit 0 alone
    ms_zero = ms & ~MS_LIMIT_FIELD;
    tb.u_apb.write(UGR_REG_CODE_MS, ms_zero);
    tb.u_apb.read_check(UGR_REG_CODE_MS, ms_zero, '1, "CODE_MS written with a limit of 0");
    commit_refused(CODE_ERR_MS_LIMIT, epoch_before, drain_before, "min-sum limit 0");

    // causes that come before it
    tb.u_apb.write(UGR_REG_CODE_BF,
                   (bf & ~BF_WEIGHT_FIELD) | (APB_DATA_W'(3) << UGR_CODE_BF_WEIGHT_LSB));
    commit_refused(CODE_ERR_THRESH, epoch_before, drain_before, "weight 3 and min-sum limit 0");
    tb.u_apb.write(UGR_REG_CODE_BF, bf);
    tb.u_apb.write(UGR_REG_CODE_DIM, APB_DATA_W'(ROWS_OVER));
    commit_refused(CODE_ERR_ROWS, epoch_before, drain_before, "21 block rows and min-sum limit 0");
    tb.u_apb.write(UGR_REG_CODE_DIM, dim);
    commit_refused(CODE_ERR_MS_LIMIT, epoch_before, drain_before, "min-sum limit 0 again");
    $display("FIGURE commit_ms_limit refused_commits 4 jobs_in_flight %0d", in_flight);
    if (in_flight == 0) tb_error("no job is in flight after the refused commits");
    for (int c = 0; c < NUM_CHANS; c++)
      if (req_lines[c].size() != NOISE_LINES + 1)
        tb_error($sformatf(
                 "channel %0d has %0d request lines, expected %0d",
                 c,
                 req_lines[c].size(),
                 NOISE_LINES + 1
                 ));

    // epoch 2 at a fixed 63 iterations, in the staging slot of the refused commits
    commit_next(2, refused);
    if (refused) tb_error("the commit of epoch 2 was refused");
    wait_commit_done("commit of epoch 2");
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 0, '1, "after the commit of epoch 2");
    tb.u_apb.read_check(UGR_REG_EPOCH, EPOCH_VALID | (32'd1 << UGR_EPOCH_SLOT_LSB) | 32'd2, '1,
                        "epoch and slot after the refusals");
    tb.u_apb.read_check(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_COMMIT_DONE_LSB,
                        (32'(1) << UGR_IRQ_COMMIT_ERROR_LSB) | (32'(1) << UGR_IRQ_COMMIT_DONE_LSB),
                        "after the commit of epoch 2");
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    finish_traffic();

    // the soft job of each channel, against the model's line of epoch 2
    for (int c = 0; c < NUM_CHANS; c++) begin
      t = line_tag(c, NOISE_LINES);
      found = 0;
      foreach (tb.u_sb.expects[c][NOISE_LINES][i]) begin
        if (tb.u_sb.expects[c][NOISE_LINES][i].epoch != 2) continue;
        exp   = tb.u_sb.expects[c][NOISE_LINES][i];
        found = 1;
      end
      if (!found || exp.status != CPL_SOFT || exp.iterations != FIXED_LIMIT ||
          !exp.care[CARE_ITERATIONS])
        tb_error($sformatf(
                 "channel %0d line %0d has no SOFT line at %0d iterations in epoch 2 of the model",
                 c,
                 NOISE_LINES + 1,
                 FIXED_LIMIT
                 ));
      found = 0;
      foreach (tb.u_sb.cpl_log[k]) begin
        if (tb.u_sb.cpl_log[k].chan != c || tb.u_sb.cpl_log[k].index != NOISE_LINES) continue;
        found = 1;
        if (tb.u_sb.cpl_log[k].epoch != 2 || tb.u_sb.cpl_log[k].status != CPL_SOFT)
          tb_error($sformatf(
                   "channel %0d soft job completed %s in epoch %0d",
                   c,
                   status_name(
                       tb.u_sb.cpl_log[k].status
                   ),
                   tb.u_sb.cpl_log[k].epoch
                   ));
      end
      $display("FIGURE commit_ms_limit channel %0d soft_iterations %0d", c, cpl_iterations_seen[t]);
      if (!found) tb_error($sformatf("channel %0d soft job did not complete", c));
      if (cpl_iterations_seen[t] != FIXED_LIMIT)
        tb_error($sformatf(
                 "channel %0d soft job reported %0d iterations, expected %0d",
                 c,
                 cpl_iterations_seen[t],
                 FIXED_LIMIT
                 ));
    end
  endtask

  // CHAN_IDLE read, then cleared when it was set
  task automatic chan_idle_raised(bit expected, string what);
    irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, expected, what);
    if (expected) begin
      tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);
      irq_status_check(UGR_IRQ_CHAN_IDLE_LSB, 0, {what, ", then cleared"});
    end
  endtask

  task automatic wait_idle_status(int c, string what);
    logic   [UGR_CHAN_STATUS_STRIDE-1:0] status;
    longint                              start = cycle;
    do begin
      tb.u_apb.chan_status(c, status);
      if (cycle - start > 200_000) begin
        tb_error($sformatf("%s: channel %0d never read idle", what, c));
        return;
      end
    end while (!status[UGR_CHAN_STATUS_IDLE_LSB]);
  endtask

  // completions of a channel held at its port, so that its jobs stay in flight
  task automatic release_cpl_hold(int c);
    cpl_hold_chan = -1;
    @(negedge tb.clk);
    for (int t = 0; t < NUM_TAGS; t++) if (job_chan[t] == c) cpl_hold[t] = 1'b0;
  endtask

  // CHAN_IDLE from every quiesce or abort that finds channel 1 idle, whether it was enabled,
  // quiescing or aborting, and from channel 1 becoming idle after a quiesce and after an abort.
  // Channel 3 is never enabled. The channel's completions are held at the port, so its jobs are
  // in flight for certain when the quiesce and the abort come.
  task automatic run_chan_idle();
    localparam int CHAN = 1;
    localparam int DISABLED = 3;
    localparam int FIRST_LINES = 6;
    localparam int SECOND_LINES = 12;
    logic [NUM_CHANS-1:0] mask = 4'(1 << CHAN);
    logic [NUM_CHANS-1:0] disabled_mask = 4'(1 << DISABLED);

    tb.set_sequencers(200, 400, 1, 1, 0, 100, 100);
    tb.u_req.hold_from[CHAN] = FIRST_LINES;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);

    // a quiescing channel becoming idle
    cpl_hold_chan = CHAN;
    for (int i = 0; i < FIRST_LINES; i++) wait_line_live(CHAN, i, "before the quiesce");
    wait_cycles(200);
    tb.u_apb.write(UGR_REG_IRQ_STATUS, 32'(1) << UGR_IRQ_CHAN_IDLE_LSB);
    tb.u_apb.chan_quiesce(mask);
    chan_idle_raised(0, "quiesce with jobs in flight");
    if (chan_in_flight(CHAN) == 0) tb_error("channel 1 had no job in flight after the quiesce");
    release_cpl_hold(CHAN);
    wait_chan_idle(CHAN);
    wait_idle_status(CHAN, "after the quiesce");
    chan_idle_raised(1, "quiescing channel became idle");

    // quiesce and abort of the idle channel in every state
    tb.u_apb.chan_quiesce(mask);
    chan_idle_raised(1, "second quiesce of the idle channel");
    tb.u_apb.chan_abort(mask);
    chan_idle_raised(1, "abort of the quiescing idle channel");
    tb.u_apb.chan_abort(mask);
    chan_idle_raised(1, "second abort of the idle channel");
    tb.u_apb.chan_quiesce(mask);
    chan_idle_raised(1, "quiesce of the aborting idle channel");
    chan_status_check(CHAN, UGR_CHAN_STATUS_ABORTING_LSB, 1, "quiesce of the aborting channel");

    // enabled again with traffic, then aborted with jobs in flight
    tb.u_apb.chan_enable(mask);
    chan_idle_raised(0, "enable of the idle channel");
    cpl_hold_chan = CHAN;
    tb.u_req.hold_from[CHAN] = SECOND_LINES;
    for (int i = FIRST_LINES; i < SECOND_LINES; i++) wait_line_live(CHAN, i, "before the abort");
    wait_cycles(200);
    chan_idle_raised(0, "enabled channel with jobs in flight");
    tb.u_apb.chan_abort(mask);
    abort_snapshot(CHAN, cycle);
    chan_idle_raised(0, "abort with jobs in flight");
    if (chan_in_flight(CHAN) == 0) tb_error("channel 1 had no job in flight after the abort");
    release_cpl_hold(CHAN);
    wait_chan_idle(CHAN);
    wait_idle_status(CHAN, "after the abort");
    chan_idle_raised(1, "aborted channel became idle");
    tb.u_apb.chan_abort(mask);
    chan_idle_raised(1, "abort of the aborted idle channel");

    // a channel that was never enabled
    tb.u_apb.chan_quiesce(disabled_mask);
    chan_idle_raised(1, "quiesce of a disabled channel");
    tb.u_apb.chan_quiesce(disabled_mask);
    chan_idle_raised(1, "second quiesce of a disabled channel");
    tb.u_apb.chan_abort(disabled_mask);
    chan_idle_raised(1, "abort of a quiesced disabled channel");
    tb.u_apb.chan_abort(disabled_mask);
    chan_idle_raised(1, "second abort of a disabled channel");

    // the rest of the traffic
    tb.u_apb.chan_enable(mask);
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
    chan_idle_raised(0, "end of the traffic");
  endtask

  // READs presented on rd, for the window of an abort. A READ is first presented in a cycle
  // with rd_valid high that follows a cycle without it or with a handshake.
  longint window_abort_at[NUM_CHANS] = '{default: -1};
  longint window_job[NUM_TAGS] = '{default: -1};
  longint read_presented[NUM_TAGS] = '{default: -1};
  longint read_taken[NUM_TAGS] = '{default: -1};
  read_id_t read_taken_id[NUM_TAGS];
  logic [NUM_CHANS-1:0] rd_waiting = '0;
  int late_reads = 0;

  always @(posedge tb.clk) begin
    tag_t t;
    if (!tb.rst_n) rd_waiting = '0;
    else begin
      for (int c = 0; c < NUM_CHANS; c++) begin
        t = tb.rd_data[c].id.tag;
        if (tb.rd_valid[c] && !rd_waiting[c] && tb.rd_data[c].cmd == RD_READ) begin
          read_presented[t] = cycle;
          if (window_job[t] >= 0 && window_job[t] == job_accept_cycle[t] &&
              cycle > window_abort_at[c] + 1) begin
            late_reads++;
            tb_error($sformatf(
                     "channel %0d tag %0d: READ first presented at cycle %0d, abort access cycle %0d",
                     c,
                     t,
                     cycle,
                     window_abort_at[c]
                     ));
          end
        end
        if (tb.rd_valid[c] && tb.rd_ready[c] && tb.rd_data[c].cmd == RD_READ) begin
          read_taken[t] = cycle;
          read_taken_id[t] = tb.rd_data[c].id;
        end
        rd_waiting[c] = tb.rd_valid[c] && !tb.rd_ready[c];
      end
    end
  end

  // the completion records of one request line
  function automatic int line_completions(int c, int index, output cpl_status_e status);
    int count = 0;
    foreach (tb.u_sb.cpl_log[k]) begin
      if (tb.u_sb.cpl_log[k].chan == c && tb.u_sb.cpl_log[k].index == index) begin
        count++;
        status = tb.u_sb.cpl_log[k].status;
      end
    end
    return count;
  endfunction

  // A fresh job on idle channel 1 is aborted about k cycles after its acceptance, for k over a
  // range that spans its first READ, so that the abort comes both before and after the READ's
  // window. No READ of the job may be first presented after the cycle that follows the access
  // cycle, and one presented by then must be taken, cancelled and end ABORTED.
  task automatic run_abort_window();
    localparam int CHAN = 1;
    localparam int TRIALS = 48;
    localparam int EARLY_LEAD = -2;
    localparam int TR = 2000;
    int          rd_ready_pct;
    int          lead;
    int          with_read = 0;
    int          without_read = 0;
    int          void_trials = 0;
    int          first_with_read = -1;
    int          last_without_read = -1;
    int          count;
    longint      abort_at;
    longint      accepted;
    longint      presented;
    tag_t        t;
    cpl_status_e status;

    rd_ready_pct = 40 + $urandom_range(60);
    tb.set_sequencers(TR, TR, 1, 1, 0, rd_ready_pct, 100);
    $display("FIGURE abort_window rd_ready_pct %0d", rd_ready_pct);
    tb.u_req.hold_from[CHAN] = 0;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_cycles(200);

    for (int i = 0; i < TRIALS; i++) begin
      t = line_tag(CHAN, i);
      lead = EARLY_LEAD + i + int'($urandom_range(1));

      // the line let go and the abort written lead cycles apart
      fork
        begin
          if (lead < 0) wait_cycles(-lead);
          tb.u_req.hold_from[CHAN] = i + 1;
        end
        begin
          if (lead > 0) wait_cycles(lead);
          tb.u_apb.chan_abort(4'(1 << CHAN));
          abort_at = cycle;
          window_abort_at[CHAN] = abort_at;

          // the request model takes a request at the same edge, so its state is read later
          @(negedge tb.clk);
          if (line_state[CHAN][i] != LINE_WAITING && job_accept_cycle[t] <= abort_at)
            window_job[t] = job_accept_cycle[t];
          abort_snapshot(CHAN, abort_at);
        end
      join

      // a line taken after the access cycle waits for the enable and runs normally
      if (window_job[t] < 0) begin
        void_trials++;
        tb.u_apb.chan_enable(4'(1 << CHAN));
        wait_until_done(CHAN, i, "a line taken after the abort");
        continue;
      end
      accepted = job_accept_cycle[t];
      wait_until_done(CHAN, i, "an aborted line");
      presented = (read_presented[t] >= accepted) ? read_presented[t] : -1;
      count = line_completions(CHAN, i, status);
      if (count != 1 || status != CPL_ABORTED)
        tb_error($sformatf(
                 "line %0d: %0d completions, the last %s, expected one ABORTED",
                 i + 1,
                 count,
                 status_name(
                     status
                 )
                 ));
      if (presented >= 0 && presented <= abort_at + 1) begin
        with_read++;
        if (first_with_read < 0) first_with_read = int'(abort_at - accepted);
        if (read_taken[t] < presented)
          tb_error($sformatf("line %0d: the READ presented at %0d was never taken", i + 1, presented
                   ));
        else if (cancel_cycle[CHAN][t] <= read_taken[t])
          tb_error($sformatf(
                   "line %0d: the READ taken at %0d was never cancelled", i + 1, read_taken[t]));
      end else if (presented < 0) begin
        without_read++;
        last_without_read = int'(abort_at - accepted);
      end
      $display("FIGURE abort_window line %0d accepted %0d abort %0d k %0d read %0d", i + 1,
               accepted, abort_at, abort_at - accepted, presented);
      window_job[t] = -1;
      tb.u_apb.chan_enable(4'(1 << CHAN));
      wait_cycles(4);
    end

    $display("FIGURE abort_window read_presented %0d no_read %0d void %0d late %0d", with_read,
             without_read, void_trials, late_reads);
    $display("FIGURE abort_window last_k_without_read %0d first_k_with_read %0d",
             last_without_read, first_with_read);
    if (with_read == 0) tb_error("no abort came after the READ of its job was presented");
    if (without_read == 0) tb_error("no abort came before the READ of its job was presented");
    tb.u_req.hold_from[CHAN] = -1;
    finish_traffic();
  endtask

  // stripe tests
  localparam int REBUILD_LATENCY_LIMIT = 1500;
  localparam longint COMMIT_SWAP_LIMIT = 9000;
  localparam longint COMMIT_COPY_LIMIT = 8000;
  localparam longint STRIPE_WAIT_LIMIT = 400_000;

  function automatic stripe_t line_stripe(int c, int index);
    return req_lines[c][index].req.stripe;
  endfunction

  // lines of a role, in channel and list order; a slot or generation of -1 matches any
  function automatic void stripe_lines(stripe_role_e role, int slot, int generation,
                                       output line_ref_t lines[$]);
    stripe_t stripe;
    lines.delete();
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) begin
        stripe = req_lines[c][i].req.stripe;
        if (stripe.role != role) continue;
        if (slot >= 0 && int'(stripe.slot) != slot) continue;
        if (generation >= 0 && int'(stripe.generation) != generation) continue;
        lines.push_back('{chan: c, index: i});
      end
    end
  endfunction

  function automatic bit same_opening(int c, int index, stripe_t stripe);
    stripe_t other = req_lines[c][index].req.stripe;
    return other.role inside {ROLE_MEMBER, ROLE_PARITY} && other.slot == stripe.slot &&
        other.generation == stripe.generation;
  endfunction

  // members of the target's opening, the parity page included
  function automatic void members_of(line_ref_t target, output line_ref_t members[$]);
    stripe_t stripe = line_stripe(target.chan, target.index);
    members.delete();
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i])
      if (same_opening(c, i, stripe)) members.push_back('{chan: c, index: i});
    end
  endfunction

  // the expected line of a job when the model gives one status for every epoch
  function automatic bit expected_status(int c, int index, output cpl_status_e status,
                                         output cpl_flags_t flags);
    if (!tb.u_sb.expects[c].exists(index) || tb.u_sb.expects[c][index].size() == 0) return 0;
    status = tb.u_sb.expects[c][index][0].status;
    flags  = tb.u_sb.expects[c][index][0].flags;
    foreach (tb.u_sb.expects[c][index][i]) begin
      if (tb.u_sb.expects[c][index][i].status == CPL_ABORTED) continue;
      status = tb.u_sb.expects[c][index][i].status;
      flags  = tb.u_sb.expects[c][index][i].flags;
    end
    return 1;
  endfunction

  // a register of one stripe slot
  function automatic logic [APB_ADDR_W-1:0] stripe_addr(logic [APB_ADDR_W-1:0] base, int slot);
    return base + APB_ADDR_W'(slot * UGR_REG_STRIPE_STRIDE);
  endfunction

  task automatic stripe_status(int slot, output logic [APB_DATA_W-1:0] data);
    tb.u_apb.read(stripe_addr(UGR_REG_STRIPE_STATUS, slot), data);
  endtask

  function automatic int status_field(logic [APB_DATA_W-1:0] data, int lsb, int width);
    return int'((data >> lsb) & ((32'(1) << width) - 1));
  endfunction

  task automatic stripe_state_check(int slot, int state, string what);
    logic [APB_DATA_W-1:0] data;
    stripe_status(slot, data);
    if (status_field(data, UGR_STRIPE_STATUS_STATE_LSB, UGR_STRIPE_STATUS_STATE_W) != state)
      tb_error($sformatf(
               "%s: STRIPE_STATUS of slot %0d reads %h, state %0d expected", what, slot, data, state
               ));
  endtask

  // STRIPE_OPEN of N members; a write that is not refused must show the next generation
  task automatic stripe_open(int slot, int count, bit refused, int generation, string what);
    logic [APB_DATA_W-1:0] data;
    bit error;
    tb.u_apb.access(1, stripe_addr(UGR_REG_STRIPE_OPEN, slot), APB_DATA_W'(count), data, error);
    if (error != refused)
      tb_error($sformatf(
               "%s: STRIPE_OPEN of slot %0d with %0d members %s",
               what,
               slot,
               count,
               error ? "refused" : "accepted"
               ));
    if (refused) return;
    tb.u_apb.read_check(stripe_addr(UGR_REG_STRIPE_OPEN, slot), APB_DATA_W'(generation),
                        APB_DATA_W'((1 << UGR_STRIPE_OPEN_GENERATION_W) - 1), what);
  endtask

  task automatic stripe_close(int slot);
    tb.u_apb.write(UGR_REG_STRIPE_CLOSE, APB_DATA_W'(1 << slot));
  endtask

  task automatic wait_bound_idle(int slot, string what);
    logic [APB_DATA_W-1:0] data;
    longint start = cycle;
    forever begin
      stripe_status(slot, data);
      if (status_field(data, UGR_STRIPE_STATUS_LIVE_LSB, UGR_STRIPE_STATUS_LIVE_W) == 0) return;
      if (cycle - start > STRIPE_WAIT_LIMIT) begin
        tb_error($sformatf(
                 "%s: slot %0d still has bound live jobs, STRIPE_STATUS %h", what, slot, data));
        return;
      end
      wait_cycles(50);
    end
  endtask

  // Cycles from the first presentation of the last member's completion to that of the target.
  // The verdict is inside the block and the member's completion comes after it, so this is
  // shorter than the time from the verdict by the member's writes and response.
  function automatic longint rebuild_latency(line_ref_t target);
    line_ref_t members[$];
    longint    done;
    longint    last = -1;
    if (!tb.u_sb.presented_at[target.chan].exists(target.index)) return -1;
    done = tb.u_sb.presented_at[target.chan][target.index];
    members_of(target, members);
    foreach (members[i]) begin
      if (!tb.u_sb.presented_at[members[i].chan].exists(members[i].index)) continue;
      if (tb.u_sb.presented_at[members[i].chan][members[i].index] > done) continue;
      if (tb.u_sb.presented_at[members[i].chan][members[i].index] > last)
        last = tb.u_sb.presented_at[members[i].chan][members[i].index];
    end
    return (last < 0) ? -1 : done - last;
  endfunction

  // the result of one line, from the completion log
  function automatic bit line_result(int c, int index, output cpl_status_e status);
    return line_completions(c, index, status) == 1;
  endfunction

  // ERR_STRIPE and STRIPE_ERROR against the flags seen, the counters against the model
  task automatic stripe_end_checks();
    logic [APB_DATA_W-1:0] data;
    read_counter(UGR_REG_ERR_STRIPE, "ERR_STRIPE", tb.u_sb.stripe_errors);
    tb.u_apb.read(UGR_REG_IRQ_STATUS, data);
    if (data[UGR_IRQ_STRIPE_ERROR_LSB] != (tb.u_sb.stripe_errors > 0))
      tb_error(
          $sformatf(
          "IRQ_STATUS reads %h after %0d completions with stripe_error", data, tb.u_sb.stripe_errors
          ));
    $display("FIGURE stripe stripe_error %0d parity_assist %0d parity %0d", tb.u_sb.stripe_errors,
             tb.u_sb.parity_assists, tb.u_sb.status_count[CPL_PARITY]);
    if (tb.u_sb.stats_known) stats_check();
    else tb_error("the case gives no statistics");
  endtask

  // The counters of one more completion, as the Statistics section counts it, for results that
  // the test derives from a rule instead of reading them from the model.
  function automatic void stats_add(int die, cpl_status_e status, int corrected, int iterations);
    int hist;
    tb.u_sb.stats_expected[die][UGR_STAT_CODEWORDS] += 1;
    if (status inside {CPL_CLEAN, CPL_HARD, CPL_RETRY, CPL_SOFT, CPL_UNCORRECTABLE}) begin
      tb.u_sb.stats_expected[die][UGR_STAT_CORR_SUM] += STAT_W'(corrected);
      if (STAT_W'(corrected) > tb.u_sb.stats_expected[die][UGR_STAT_CORR_MAX])
        tb.u_sb.stats_expected[die][UGR_STAT_CORR_MAX] = STAT_W'(corrected);
      tb.u_sb.stats_expected[die][UGR_STAT_ITER_SUM] += STAT_W'(iterations);
      if (iterations == 0) hist = UGR_STAT_ITER_HIST0;
      else if (iterations < 4) hist = UGR_STAT_ITER_HIST1;
      else if (iterations < 8) hist = UGR_STAT_ITER_HIST2;
      else if (iterations < 16) hist = UGR_STAT_ITER_HIST3;
      else hist = UGR_STAT_ITER_HIST4;
      tb.u_sb.stats_expected[die][hist] += 1;
    end
    tb.u_sb.stats_expected[die][UGR_STAT_CLEAN+int'(status)] += 1;
  endfunction

  // a PARITY completion of the model that the test replaces
  function automatic void stats_drop_parity(int die);
    tb.u_sb.stats_expected[die][UGR_STAT_CODEWORDS] -= 1;
    tb.u_sb.stats_expected[die][UGR_STAT_PARITY] -= 1;
  endfunction

  // A target that the block completes without admission, by a rule of the Stripes section. It
  // reports UNCORRECTABLE with stripe_error, or ABORTED after an abort, and writes nothing.
  function automatic void expect_target_unserved(line_ref_t target, cpl_status_e status);
    cpl_expect_t line = tb.u_sb.expects[target.chan][target.index][0];
    line.status = status;
    line.corrected_bits = 0;
    line.iterations = 0;
    line.steps = 0;
    line.offsets = '0;
    line.flags = '0;
    line.flags.stripe_error = (status == CPL_UNCORRECTABLE);
    line.image = NO_IMAGE;
    line.care = 8'(1 << CARE_STATUS | 1 << CARE_CORRECTED | 1 << CARE_ITERATIONS |
                   1 << CARE_DATA | ((status == CPL_ABORTED) ? 0 : 1 << CARE_FLAGS |
                                     1 << CARE_STEPS | 1 << CARE_OFFSETS));
    tb.u_sb.expects[target.chan][target.index].delete();
    tb.u_sb.expects[target.chan][target.index].push_back(line);
  endfunction

  // A member that drains into a slot that is no longer open keeps its status and carries
  // stripe_error. One that may drain on either side of the change is left free.
  function automatic void expect_member_flag(line_ref_t member, bit known);
    foreach (tb.u_sb.expects[member.chan][member.index][i]) begin
      if (known) begin
        tb.u_sb.expects[member.chan][member.index][i].flags.stripe_error = 1'b1;
        tb.u_sb.expects[member.chan][member.index][i].care[CARE_FLAGS]   = 1'b1;
      end else begin
        tb.u_sb.expects[member.chan][member.index][i].care[CARE_FLAGS] = 1'b0;
      end
    end
  endfunction

  // members of an opening not yet completed: those with pages held get stripe_error, the others
  // are free
  function automatic void expect_members_after(line_ref_t target, int held_chan);
    line_ref_t members[$];
    members_of(target, members);
    foreach (members[i]) begin
      if (line_done(members[i].chan, members[i].index)) continue;
      expect_member_flag(members[i], members[i].chan == held_chan);
    end
  endfunction

  // every member of the target's opening off the held channel completed, so that only the held
  // ones drain after the event
  task automatic wait_members_off(line_ref_t target, int held_chan);
    line_ref_t members[$];
    members_of(target, members);
    foreach (members[i]) begin
      if (members[i].chan != held_chan)
        wait_until_done(members[i].chan, members[i].index, "a member off the held channel");
    end
  endtask

  // a tag that no line of the case uses
  function automatic tag_t unused_tag(int skip);
    bit used[NUM_TAGS] = '{default: 0};
    int found = 0;
    for (int c = 0; c < NUM_CHANS; c++) foreach (req_lines[c][i]) used[req_lines[c][i].tag] = 1;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (used[t]) continue;
      if (found == skip) return tag_t'(t);
      found++;
    end
    tb_error("the case leaves no tag free");
    return '0;
  endfunction

  // A request added to a channel, expected as the given line of the model or, without one, as
  // a target refused without admission.
  function automatic int add_request(int c, req_t req, cpl_expect_t line);
    int index = tb.u_req.add_line(c, req, 0);
    line.chan  = 2'(c);
    line.index = index;
    line.tag   = req.tag;
    tb.u_sb.expects[c][index].delete();
    tb.u_sb.expects[c][index].push_back(line);
    return index;
  endfunction

  // every target of the case must end with the status and flags that the model gives it
  task automatic targets_expect(cpl_status_e want, bit assisted, output line_ref_t targets[$]);
    cpl_status_e status;
    cpl_flags_t  flags;
    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() == 0) tb_error("the case has no target");
    foreach (targets[i]) begin
      if (!expected_status(
              targets[i].chan, targets[i].index, status, flags
          ) || status != want || flags.parity_assist != assisted)
        tb_error($sformatf(
                 "the model gives %s with %s for the target on channel %0d line %0d, not %s%s",
                 status_name(
                     status
                 ),
                 flags_text(
                     flags
                 ),
                 targets[i].chan,
                 targets[i].index + 1,
                 status_name(
                     want
                 ),
                 assisted ? " with parity_assist" : ""
                 ));
    end
  endtask

  // Exact rebuild of a target beyond the soft decoder. The members must be spread over all four
  // channels, and N must be odd or even as the test says.
  task automatic run_stripe_rebuild(bit even);
    line_ref_t                   targets [$];
    line_ref_t                   members [$];
    logic        [NUM_CHANS-1:0] used;
    longint                      latency;
    cpl_status_e                 status;

    targets_expect(CPL_PARITY, 0, targets);
    foreach (targets[i]) begin
      members_of(targets[i], members);
      used = '0;
      foreach (members[k]) used[members[k].chan] = 1'b1;
      if (used != '1)
        tb_error($sformatf("the members of target %0d use channels %b only", i, used));
      if ((members.size() % 2 == 0) != even)
        tb_error($sformatf("target %0d has %0d members", i, members.size()));
    end
    run_plain();
    foreach (targets[i]) begin
      members_of(targets[i], members);
      latency = rebuild_latency(targets[i]);
      $display("FIGURE stripe_rebuild target %0d members %0d cycles_after_last_member %0d", i,
               members.size(), latency);
      if (!line_result(targets[i].chan, targets[i].index, status) || status != CPL_PARITY)
        tb_error($sformatf("target %0d did not complete PARITY", i));
    end
    for (int slot = 0; slot < STRIPES; slot++) stripe_state_check(slot, 0, "after the rebuilds");
    stripe_end_checks();
  endtask

  // Parity-assisted stage S with one or two failed members. That the plain decode of the
  // target fails is a property of the case, which the case tests check in the model.
  task automatic run_stripe_assist(int failed);
    line_ref_t targets[$];
    logic [APB_DATA_W-1:0] data;
    cpl_status_e status;
    int slot;

    targets_expect(CPL_SOFT, 1, targets);
    run_plain();
    foreach (targets[i]) begin
      slot = int'(line_stripe(targets[i].chan, targets[i].index).slot);
      stripe_status(slot, data);
      $display("FIGURE stripe_assist target %0d slot %0d status %h", i, slot, data);
      if (status_field(data, UGR_STRIPE_STATUS_FAILED_LSB, UGR_STRIPE_STATUS_FAILED_W) != failed)
        tb_error($sformatf(
                 "slot %0d counted %0d failed members, %0d expected",
                 slot,
                 status_field(
                     data, UGR_STRIPE_STATUS_FAILED_LSB, UGR_STRIPE_STATUS_FAILED_W
                 ),
                 failed
                 ));
      if (!line_result(targets[i].chan, targets[i].index, status) || status != CPL_SOFT)
        tb_error($sformatf("target %0d did not complete SOFT", i));
    end
    if (tb.u_sb.parity_assists == 0) tb_error("no completion carried parity_assist");
    stripe_end_checks();
  endtask

  // The parity page decodes to a codeword other than the one written, which the CRC check
  // (with the correction for an even N) must refuse.
  task automatic run_stripe_miscorrect(bit even);
    line_ref_t   parity [$];
    line_ref_t   targets[$];
    line_ref_t   members[$];
    cpl_status_e status;
    cpl_flags_t  flags;

    stripe_lines(ROLE_PARITY, -1, -1, parity);
    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (parity.size() == 0 || targets.size() == 0)
      tb_error("the case has no parity page or target");
    foreach (parity[i]) begin
      if (!expected_status(
              parity[i].chan, parity[i].index, status, flags
          ) || status != CPL_UNCORRECTABLE)
        tb_error($sformatf(
                 "the model gives %s for parity page %0d, not UNCORRECTABLE", status_name(status), i
                 ));
    end
    foreach (targets[i]) begin
      members_of(targets[i], members);
      if ((members.size() % 2 == 0) != even)
        tb_error($sformatf("target %0d has %0d members", i, members.size()));
    end
    run_plain();
    foreach (parity[i]) begin
      if (!line_result(parity[i].chan, parity[i].index, status) || status != CPL_UNCORRECTABLE)
        tb_error($sformatf("parity page %0d did not complete UNCORRECTABLE", i));
    end
    foreach (targets[i]) begin
      if (!line_result(targets[i].chan, targets[i].index, status) || status == CPL_PARITY)
        tb_error($sformatf("target %0d was rebuilt from a miscorrected parity page", i));
    end
    stripe_end_checks();
  endtask

  // A second request for the page of the member on channel 2, die 0, under a tag of its own. It
  // is sent once that member has completed, while the members on channel 3 are held, so the slot
  // is open with fewer than N reserved and only the die mask refuses it. It must complete as
  // the model's line of the page, with stripe_error.
  task automatic run_stripe_dup_die();
    localparam int DUP_CHAN = 2;
    localparam int HELD_CHAN = 3;
    line_ref_t   members   [$];
    line_ref_t   first;
    bit          found = 0;
    req_t        request;
    cpl_expect_t line;
    int          index;
    cpl_status_e status;

    stripe_lines(ROLE_MEMBER, -1, -1, members);
    foreach (members[i]) begin
      if (members[i].chan == DUP_CHAN && req_lines[DUP_CHAN][members[i].index].req.die == 0) begin
        first = members[i];
        found = 1;
      end
    end
    if (!found || !tb.u_sb.expects[DUP_CHAN].exists(first.index)) begin
      tb_error("the case has no member on channel 2, die 0");
      return;
    end
    request = req_lines[DUP_CHAN][first.index].req;
    request.tag = unused_tag(0);
    line = tb.u_sb.expects[DUP_CHAN][first.index][0];
    line.flags.stripe_error = 1'b1;
    line.care[CARE_FLAGS] = 1'b1;
    index = add_request(DUP_CHAN, request, line);
    if (tb.u_sb.model_reads[DUP_CHAN].exists(tb.u_sb.read_key(first.index, 1)))
      tb.u_sb.model_reads[DUP_CHAN][tb.u_sb.read_key(
          index, 1
      )] = tb.u_sb.model_reads[DUP_CHAN][tb.u_sb.read_key(
          first.index, 1
      )];
    stats_add(int'(request.die), line.status, line.corrected_bits, line.iterations);

    tb.u_req.hold_from[DUP_CHAN] = index;
    tb.set_hold(HELD_CHAN, 1);
    boot();
    start_script();
    wait_until_done(DUP_CHAN, first.index, "the first member on the die");
    tb.u_req.hold_from[DUP_CHAN] = -1;
    wait_until_done(DUP_CHAN, index, "the second request on the die");
    void'(line_result(DUP_CHAN, index, status));
    $display("FIGURE stripe_dup_die first line %0d second tag %0d %s", first.index + 1,
             request.tag, status_name(status));
    tb.set_hold(HELD_CHAN, 0);
    finish_traffic();
    stripe_end_checks();
  endtask

  // The four phases in which a member's channel is aborted: the first four member lines of
  // ABORT_CHAN, in list order. A member that ends ABORTED is sent again at once and must then
  // complete as the model says, and the target must still be rebuilt.
  localparam int ABORT_CHAN = 1;
  typedef enum int {
    PHASE_WAITS,
    PHASE_READS,
    PHASE_DECODES,
    PHASE_DRAINS
  } member_phase_e;

  task automatic abort_member(member_phase_e phase, int index, output cpl_status_e status);
    tag_t   t;
    longint abort_at;
    int     reads_wanted;
    longint start = cycle;

    tb.u_req.hold_from[ABORT_CHAN] = index + 1;
    case (phase)
      PHASE_WAITS: tb.g_seq[ABORT_CHAN].u_bfm.rd_ready_pct = 0;
      PHASE_READS: tb.set_hold(ABORT_CHAN, 1);
      default: ;
    endcase
    wait_line_live(ABORT_CHAN, index, phase.name());
    t = line_tag(ABORT_CHAN, index);
    reads_wanted = tb.u_sb.model_reads[ABORT_CHAN].exists(tb.u_sb.read_key(index, 1)) ?
        tb.u_sb.model_reads[ABORT_CHAN][tb.u_sb.read_key(index, 1)].size() : 1;
    forever begin
      @(posedge tb.clk);
      if (cycle - start > STRIPE_WAIT_LIMIT) begin
        tb_error($sformatf("member line %0d never reached phase %s", index + 1, phase.name()));
        break;
      end
      case (phase)
        PHASE_WAITS: if (cycle - job_accept_cycle[t] > 200 && tb.rd_valid[ABORT_CHAN]) break;
        PHASE_READS: if (read_busy[t]) break;
        PHASE_DECODES: if (reads_done[t] >= reads_wanted && !read_busy[t]) break;
        default: if (words_written[t] != '0) break;
      endcase
    end
    // the page lands and loads in about 80 cycles, and the decode follows
    if (phase == PHASE_DECODES) wait_cycles(100);
    abort_channel(ABORT_CHAN, abort_at);
    tb.g_seq[ABORT_CHAN].u_bfm.rd_ready_pct = 100;
    tb.set_hold(ABORT_CHAN, 0);
    wait_until_done(ABORT_CHAN, index, phase.name());
    void'(line_result(ABORT_CHAN, index, status));
    $display("FIGURE stripe_abort phase %s line %0d status %s", phase.name(), index + 1,
             status_name(status));
    tb.u_apb.chan_enable(4'(1 << ABORT_CHAN));
  endtask

  task automatic run_stripe_abort_phases();
    line_ref_t   members       [$];
    line_ref_t   targets       [$];
    int          lines         [$];
    cpl_status_e status;
    cpl_status_e target_status;
    cpl_expect_t aborted_line;
    int          aborted = 0;

    stripe_lines(ROLE_MEMBER, -1, -1, members);
    foreach (members[i]) begin
      if (members[i].chan == ABORT_CHAN && lines.size() < 4) lines.push_back(members[i].index);
    end
    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (lines.size() != 4 || targets.size() != 1) begin
      tb_error($sformatf(
               "the case has %0d members on channel %0d and %0d targets",
               lines.size(),
               ABORT_CHAN,
               targets.size()
               ));
      return;
    end

    // an ABORTED line beside the model's, which check_abort keeps to the jobs found in flight
    foreach (lines[i]) begin
      aborted_line = tb.u_sb.expects[ABORT_CHAN][lines[i]][0];
      aborted_line.status = CPL_ABORTED;
      aborted_line.image = NO_IMAGE;
      aborted_line.care = 8'(1 << CARE_STATUS | 1 << CARE_CORRECTED | 1 << CARE_ITERATIONS |
                             1 << CARE_DATA);
      aborted_line.corrected_bits = 0;
      aborted_line.iterations = 0;
      tb.u_sb.expects[ABORT_CHAN][lines[i]].push_back(aborted_line);
    end

    tb.u_req.hold_from[ABORT_CHAN] = lines[0];
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    for (int phase = 0; phase < 4; phase++) begin
      abort_member(member_phase_e'(phase), lines[phase], status);
      if (status != CPL_ABORTED) continue;
      aborted++;
      stats_add(int'(req_lines[ABORT_CHAN][lines[phase]].req.die), CPL_ABORTED, 0, 0);
      tb.u_req.hold_from[ABORT_CHAN] = lines[phase] + 1;
      tb.u_req.resubmit(ABORT_CHAN, lines[phase]);
      wait_until_done(ABORT_CHAN, lines[phase], "a resubmitted member");
      void'(line_result(ABORT_CHAN, lines[phase], status));
      if (status == CPL_ABORTED) tb_error("a resubmitted member ended ABORTED");
    end
    if (aborted < 2) tb_error("fewer than two members ended ABORTED");
    tb.u_req.hold_from[ABORT_CHAN] = -1;
    finish_traffic();
    void'(line_result(targets[0].chan, targets[0].index, target_status));
    $display("FIGURE stripe_abort aborted %0d target %s", aborted, status_name(target_status));
    if (target_status != CPL_PARITY) tb_error("the target was not rebuilt after the resubmissions");
    stripe_end_checks();
  endtask

  // A 31-member stripe stays pending, a member off the target's channel held back, while a
  // commit is made every 9,000 cycles. The commits keep the shadow of epoch 1, so each epoch
  // takes the model's lines of epoch 1. The waiting target must not hold up a swap.
  task automatic run_stripe_commit();
    line_ref_t                  targets             [$];
    line_ref_t                  members             [$];
    line_ref_t                  held;
    longint                     next_commit;
    longint                     request_cycle;
    longint                     swap_max = 0;
    int                         epoch = 1;
    int                         pending_commits = 0;
    bit                         refused;
    logic      [APB_DATA_W-1:0] unused;
    logic      [APB_DATA_W-1:0] status;
    longint                     copy_end;
    longint                     idle_wait_from;
    longint                     draining_done;
    int                         drain_live;
    logic      [APB_DATA_W-1:0] drain;

    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() != 1) begin
      tb_error($sformatf("the case has %0d targets", targets.size()));
      return;
    end
    members_of(targets[0], members);
    if (members.size() != STRIPE_MEMBERS_MAX)
      tb_error($sformatf("the stripe has %0d members", members.size()));
    held = members[0];
    foreach (members[i]) if (members[i].chan != targets[0].chan) held = members[i];
    tb.set_sequencers(2000, 3000, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.u_req.hold_from[held.chan] = held.index;
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    wait_line_live(targets[0].chan, targets[0].index, "the target");
    next_commit = cycle + COMMIT_SWAP_LIMIT;

    while (!tb.traffic_done()) begin
      @(posedge tb.clk);
      if (cycle < next_commit) continue;
      epoch++;
      expect_tables_of(1, epoch);
      request_cycle = cycle;
      tb.u_apb.access(1, UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, unused, refused);
      if (refused) tb_error($sformatf("the commit of epoch %0d was refused", epoch));
      copy_end = -1;
      drain_live = 0;
      idle_wait_from = -1;
      forever begin
        tb.u_apb.read(UGR_REG_COMMIT_STATUS, status);
        if (copy_end < 0 && !status[UGR_COMMIT_STATUS_COPYING_LSB]) copy_end = cycle;
        if (!status[UGR_COMMIT_STATUS_BUSY_LSB]) break;
        // a wait that goes on after DRAIN has shown the draining epoch without live jobs
        if (status[UGR_COMMIT_STATUS_WAITING_LSB]) begin
          tb.u_apb.read(UGR_REG_DRAIN, drain);
          tb.u_apb.read(UGR_REG_COMMIT_STATUS, status);
          drain_live = int'(drain[UGR_DRAIN_LIVE_LSB+:UGR_DRAIN_LIVE_W]);
          if (status[UGR_COMMIT_STATUS_WAITING_LSB] && drain_live == 0 &&
              int'(drain[UGR_DRAIN_NUMBER_LSB+:UGR_DRAIN_NUMBER_W]) == epoch - 2) begin
            if (idle_wait_from < 0) idle_wait_from = cycle;
          end
        end
        if (cycle - request_cycle > 4 * COMMIT_SWAP_LIMIT) begin
          tb_error($sformatf("the commit of epoch %0d never swapped", epoch));
          break;
        end
      end
      if (line_state[targets[0].chan][targets[0].index] == LINE_LIVE) pending_commits++;
      draining_done = -1;
      foreach (tb.u_sb.cpl_log[i])
      if (tb.u_sb.cpl_log[i].epoch == epoch - 2 && tb.u_sb.cpl_log[i].cycle > draining_done)
        draining_done = tb.u_sb.cpl_log[i].cycle;
      $display(
          "FIGURE stripe_commit epoch %0d request %0d copy_end %0d swap_by %0d in_flight %0d last_cpl_of_draining %0d",
          epoch, request_cycle, copy_end, swap_hi(epoch), in_flight, draining_done);
      if (idle_wait_from >= 0)
        tb_error($sformatf(
                 "the commit of epoch %0d still waited at cycle %0d with DRAIN showing no live job",
                 epoch,
                 idle_wait_from
                 ));
      if (swap_hi(epoch) - request_cycle > swap_max) swap_max = swap_hi(epoch) - request_cycle;
      if (copy_end - request_cycle > COMMIT_COPY_LIMIT)
        tb_error($sformatf("the copy of epoch %0d took %0d cycles", epoch, copy_end - request_cycle
                 ));
      if (swap_hi(epoch) - request_cycle > COMMIT_SWAP_LIMIT) begin
        tb_error($sformatf(
                 "epoch %0d swapped in %0d cycles after its commit",
                 epoch,
                 swap_hi(
                     epoch
                 ) - request_cycle
                 ));
        tb.dump_state();
        foreach (tb.u_sb.cpl_log[i]) begin
          if (tb.u_sb.cpl_log[i].epoch != epoch - 2 || tb.u_sb.cpl_log[i].cycle < request_cycle)
            continue;
          $display("  epoch %0d job: channel %0d line %0d tag %0d accepted %0d completed %0d %s",
                   epoch - 2, tb.u_sb.cpl_log[i].chan, tb.u_sb.cpl_log[i].index + 1,
                   tb.u_sb.cpl_log[i].tag,
                   tb.u_req.line_accepted[tb.u_sb.cpl_log[i].chan][tb.u_sb.cpl_log[i].index],
                   tb.u_sb.cpl_log[i].cycle, status_name(tb.u_sb.cpl_log[i].status));
        end
      end
      next_commit = request_cycle + COMMIT_SWAP_LIMIT;
      if (pending_commits == 3) tb.u_req.hold_from[held.chan] = -1;
    end
    $display("FIGURE stripe_commit commits %0d with_target_waiting %0d commit_to_swap_max %0d",
             epoch - 1, pending_commits, swap_max);
    if (pending_commits < 3) tb_error("fewer than three commits came while the target waited");
    finish_traffic();
    stripe_end_checks();
  endtask

  // Stripe A (slot 0) is broken by an ERASED member while a member on channel 3 has its pages
  // held and A's target waits at the quiesced port of channel 2. The slot is closed, an open is
  // refused while the held member is bound, and the slot is opened again for stripe B, which the
  // case places on slot 1 and the test sends on slot 0 under the new generation. The outcome of
  // B does not depend on its slot. A's target, taken after the open, is stale, and the held
  // member drains into a free slot, so both carry stripe_error.
  task automatic run_stripe_reopen();
    localparam int TARGET_CHAN = 2;
    localparam int HELD_CHAN = 3;
    localparam int OLD_SLOT = 0;
    localparam int NEW_SLOT = 1;
    line_ref_t   targets          [        $];
    line_ref_t   old_target;
    line_ref_t   new_target;
    line_ref_t   old_held;
    line_ref_t   erased;
    line_ref_t   members          [        $];
    line_ref_t   new_members      [        $];
    int          first_new        [NUM_CHANS] = '{default: -1};
    int          new_generation;
    bit          found_held = 0;
    bit          found_erased = 0;
    cpl_status_e status;
    cpl_flags_t  flags;

    stripe_lines(ROLE_TARGET, OLD_SLOT, -1, targets);
    if (targets.size() != 1) begin
      tb_error("the case needs one target on slot 0");
      return;
    end
    old_target = targets[0];
    stripe_lines(ROLE_TARGET, NEW_SLOT, -1, targets);
    if (targets.size() != 1 || old_target.chan != TARGET_CHAN) begin
      tb_error("the case needs one target on slot 1 and the target of slot 0 on channel 2");
      return;
    end
    new_target = targets[0];
    new_generation = (int'(line_stripe(old_target.chan, old_target.index).generation) + 1) %
        (1 << STRIPE_GEN_W);
    members_of(old_target, members);
    foreach (members[i]) begin
      if (expected_status(
              members[i].chan, members[i].index, status, flags
          ) && status == CPL_ERASED && !found_erased) begin
        erased = members[i];
        found_erased = 1;
      end
      if (members[i].chan == HELD_CHAN && !found_held) begin
        old_held   = members[i];
        found_held = 1;
      end
    end
    if (!found_erased || !found_held || erased.chan == HELD_CHAN) begin
      tb_error("stripe A needs an ERASED member off channel 3 and a member on channel 3");
      return;
    end
    members_of(new_target, new_members);
    new_members.push_back(new_target);
    foreach (new_members[i]) begin
      req_lines[new_members[i].chan][new_members[i].index].req.stripe.slot = stripe_slot_t'(OLD_SLOT);
      req_lines[new_members[i].chan][new_members[i].index].req.stripe.generation = STRIPE_GEN_W'(new_generation);
      if (first_new[new_members[i].chan] < 0 ||
          new_members[i].index < first_new[new_members[i].chan])
        first_new[new_members[i].chan] = new_members[i].index;
    end
    void'(new_members.pop_back());
    expect_member_flag(old_held, 1);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = first_new[c];
    tb.u_req.hold_from[TARGET_CHAN] = old_target.index;
    tb.set_hold(HELD_CHAN, 1);
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);

    // old target held at a quiesced port
    tb.u_apb.chan_quiesce(4'(1 << TARGET_CHAN));
    tb.u_req.hold_from[TARGET_CHAN] = first_new[TARGET_CHAN];
    wait_line_live(HELD_CHAN, old_held.index, "the held member");
    wait_until_done(erased.chan, erased.index, "the ERASED member");
    stripe_state_check(OLD_SLOT, 3, "after the ERASED member");

    // close, open refused while the held member is bound, then open
    stripe_close(OLD_SLOT);
    stripe_state_check(OLD_SLOT, 0, "after the close");
    stripe_open(OLD_SLOT, new_members.size(), 1, 0, "open with an old member in flight");
    tb.set_hold(HELD_CHAN, 0);
    wait_until_done(HELD_CHAN, old_held.index, "the held member");
    wait_bound_idle(OLD_SLOT, "before the second open");
    stripe_open(OLD_SLOT, new_members.size(), 0, new_generation, "second open");

    // the old target now meets the new opening
    tb.u_apb.chan_enable(4'(1 << TARGET_CHAN));
    wait_until_done(old_target.chan, old_target.index, "the old target");
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    finish_traffic();
    if (!line_result(new_target.chan, new_target.index, status) || status != CPL_PARITY)
      tb_error("the target of the second opening was not rebuilt");
    stripe_state_check(OLD_SLOT, 0, "after the second target");
    stripe_end_checks();
  endtask

  // The case sends the target of slot 0 ahead of its members and breaks slot 1 with an ERASED
  // member. The test adds a second target for slot 0, sent on channel 1 once the first has been
  // recorded, and a target for slot 2, which is never opened. Both must complete UNCORRECTABLE
  // with stripe_error and without a read or a write.
  task automatic run_stripe_errors();
    localparam int SECOND_CHAN = 1;
    localparam int FREE_CHAN = 3;
    localparam int FREE_SLOT = 2;
    line_ref_t                    targets   [$];
    line_ref_t                    members   [$];
    line_ref_t                    first;
    line_ref_t                    added     [2];
    logic        [APB_DATA_W-1:0] data;
    req_t                         request;
    longint                       target_at;
    cpl_status_e                  status;

    stripe_lines(ROLE_TARGET, 0, -1, targets);
    if (targets.size() != 1) begin
      tb_error("the case has no target on slot 0");
      return;
    end
    first = targets[0];
    request = req_lines[first.chan][first.index].req;
    request.tag = unused_tag(0);
    added[0] = '{SECOND_CHAN, tb.u_req.add_line(SECOND_CHAN, request, 1)};
    request.tag = unused_tag(1);
    request.stripe.slot = stripe_slot_t'(FREE_SLOT);
    added[1] = '{FREE_CHAN, tb.u_req.add_line(FREE_CHAN, request, 1)};
    foreach (added[i]) begin
      tb.u_sb.expects[added[i].chan][added[i].index].push_back(
          tb.u_sb.expects[first.chan][first.index][0]);
      tb.u_sb.expects[added[i].chan][added[i].index][0].chan = 2'(added[i].chan);
      tb.u_sb.expects[added[i].chan][added[i].index][0].index = added[i].index;
      tb.u_sb.expects[added[i].chan][added[i].index][0].tag = req_lines[added[i].chan][added[i].index].tag;
      expect_target_unserved(added[i], CPL_UNCORRECTABLE);
      stats_add(int'(request.die), CPL_UNCORRECTABLE, 0, 0);
    end

    tb.u_req.hold_from[SECOND_CHAN] = 0;
    boot();
    start_script();
    wait_line_live(first.chan, first.index, "the first target");
    forever begin
      stripe_status(0, data);
      if (data[UGR_STRIPE_STATUS_TARGET_LSB]) break;
      wait_cycles(20);
    end
    tb.u_req.hold_from[SECOND_CHAN] = -1;
    finish_traffic();
    foreach (added[i]) begin
      if (!line_result(added[i].chan, added[i].index, status) || status != CPL_UNCORRECTABLE)
        tb_error($sformatf("the added target %0d did not end UNCORRECTABLE", i));
    end
    members_of(first, members);
    target_at = tb.u_req.line_accepted[first.chan][first.index];
    foreach (members[i]) begin
      if (tb.u_req.line_accepted[members[i].chan][members[i].index] < target_at)
        tb_error($sformatf(
                 "member on channel %0d line %0d was taken before the target",
                 members[i].chan,
                 members[i].index + 1
                 ));
    end
    if (!line_result(first.chan, first.index, status) || status != CPL_PARITY)
      tb_error("the target sent ahead of its members was not rebuilt");
    stripe_end_checks();
  endtask

  // STRIPE_CLOSE while the target waits, with the members on channel 3 held. The open is refused
  // while the slot is open and again while the held members are bound. The target completes
  // UNCORRECTABLE with stripe_error, and the held members drain into a free slot.
  task automatic run_stripe_close();
    localparam int HELD_CHAN = 3;
    line_ref_t                    targets    [$];
    line_ref_t                    members    [$];
    line_ref_t                    held;
    bit                           found = 0;
    int                           slot;
    int                           generation;
    logic        [APB_DATA_W-1:0] data;
    cpl_status_e                  status;

    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() != 1 || targets[0].chan == HELD_CHAN) begin
      tb_error("the case needs one target, off channel 3");
      return;
    end
    members_of(targets[0], members);
    foreach (members[i]) begin
      if (members[i].chan == HELD_CHAN && !found) begin
        held  = members[i];
        found = 1;
      end
    end
    if (!found) begin
      tb_error("the case has no member on channel 3");
      return;
    end
    slot = int'(line_stripe(targets[0].chan, targets[0].index).slot);
    generation = int'(line_stripe(targets[0].chan, targets[0].index).generation);
    tb.set_hold(HELD_CHAN, 1);
    boot();
    start_script();
    wait_line_live(targets[0].chan, targets[0].index, "the target");
    wait_line_live(held.chan, held.index, "the held member");
    forever begin
      stripe_status(slot, data);
      if (data[UGR_STRIPE_STATUS_TARGET_LSB]) break;
      wait_cycles(20);
    end
    stripe_open(slot, members.size(), 1, 0, "open of an open slot");

    expect_target_unserved(targets[0], CPL_UNCORRECTABLE);
    stats_drop_parity(int'(req_lines[targets[0].chan][targets[0].index].req.die));
    stats_add(int'(req_lines[targets[0].chan][targets[0].index].req.die), CPL_UNCORRECTABLE, 0, 0);
    wait_members_off(targets[0], HELD_CHAN);
    expect_members_after(targets[0], HELD_CHAN);
    stripe_close(slot);
    wait_until_done(targets[0].chan, targets[0].index, "the target after the close");
    void'(line_result(targets[0].chan, targets[0].index, status));
    if (status != CPL_UNCORRECTABLE) tb_error("the target did not end UNCORRECTABLE at the close");
    stripe_status(slot, data);
    if (status_field(data, UGR_STRIPE_STATUS_LIVE_LSB, UGR_STRIPE_STATUS_LIVE_W) == 0)
      tb_error($sformatf("STRIPE_STATUS reads %h with members held", data));
    stripe_open(slot, members.size(), 1, 0, "open with members in flight");
    tb.set_hold(HELD_CHAN, 0);
    finish_traffic();
    wait_bound_idle(slot, "after the traffic");
    stripe_open(slot, members.size(), 0, (generation + 1) % (1 << STRIPE_GEN_W), "open at the end");
    stripe_close(slot);
    stripe_end_checks();
  endtask

  // The channel of a waiting target is aborted while the members on channel 3 are held. The
  // target ends ABORTED without a read, the slot is freed, and the held members drain into a
  // free slot and carry stripe_error.
  task automatic run_stripe_abort_target();
    localparam int HELD_CHAN = 3;
    line_ref_t                    targets  [$];
    longint                       abort_at;
    int                           slot;
    logic        [APB_DATA_W-1:0] data;
    cpl_status_e                  status;

    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() != 1 || targets[0].chan == HELD_CHAN) begin
      tb_error("the case needs one target, off channel 3");
      return;
    end
    slot = int'(line_stripe(targets[0].chan, targets[0].index).slot);
    tb.set_hold(HELD_CHAN, 1);
    boot();
    start_script();
    wait_line_live(targets[0].chan, targets[0].index, "the target");
    forever begin
      stripe_status(slot, data);
      if (data[UGR_STRIPE_STATUS_TARGET_LSB]) break;
      wait_cycles(20);
    end

    expect_target_unserved(targets[0], CPL_ABORTED);
    stats_drop_parity(int'(req_lines[targets[0].chan][targets[0].index].req.die));
    stats_add(int'(req_lines[targets[0].chan][targets[0].index].req.die), CPL_ABORTED, 0, 0);
    wait_members_off(targets[0], HELD_CHAN);
    expect_members_after(targets[0], HELD_CHAN);
    abort_channel(targets[0].chan, abort_at);
    wait_until_done(targets[0].chan, targets[0].index, "the aborted target");
    void'(line_result(targets[0].chan, targets[0].index, status));
    if (status != CPL_ABORTED) tb_error("the waiting target did not end ABORTED");
    stripe_state_check(slot, 0, "after the target's abort");
    tb.set_hold(HELD_CHAN, 0);
    tb.u_apb.chan_enable(4'(1 << targets[0].chan));
    finish_traffic();
    stripe_end_checks();
  endtask

  // A block reset with every read of a stripe held. After it every slot reads free with
  // generation 0, and the whole stripe is sent again under a new opening.
  task automatic run_stripe_reset();
    logic [APB_DATA_W-1:0] data;
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 1);
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    while (in_flight < tb.u_req.lines_total() / 2) @(posedge tb.clk);
    wait_cycles(3000);
    if (tb.u_sb.completions != 0) tb_error("a job completed before the reset");
    $display("FIGURE stripe_reset jobs_in_flight %0d", in_flight);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    boot();
    for (int slot = 0; slot < STRIPES; slot++) begin
      stripe_status(slot, data);
      if (data != '0)
        tb_error($sformatf("STRIPE_STATUS of slot %0d reads %h after reset", slot, data));
      tb.u_apb.read_check(stripe_addr(UGR_REG_STRIPE_OPEN, slot), 0, '1, "STRIPE_OPEN after reset");
    end
    start_script();
    finish_traffic();
    stripe_end_checks();
  endtask

  // Rated hard traffic with four rebuilds landing together or with a quarter of the jobs stripe
  // members and single rebuilds mixed in. Rebuilds must not push hard codewords past their
  // limit, and a single rebuild must end within its own limit of its last member.
  task automatic run_stripe_rated(bit single);
    line_ref_t   targets   [$];
    longint      latency;
    longint      worst = 0;
    cpl_status_e status;

    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() == 0) tb_error("the case has no target");
    run_throughput(2000, 3000);
    foreach (targets[i]) begin
      latency = rebuild_latency(targets[i]);
      $display("FIGURE stripe_rated target %0d cycles_after_last_member %0d", i, latency);
      if (!line_result(targets[i].chan, targets[i].index, status) || status != CPL_PARITY)
        tb_error($sformatf("target %0d did not complete PARITY", i));
      else if (latency < 0) tb_error($sformatf("target %0d completed before its members", i));
      if (latency > worst) worst = latency;
    end
    $display("FIGURE stripe_rated rebuilds %0d worst %0d limit %0d", targets.size(), worst,
             REBUILD_LATENCY_LIMIT);
    if (single && worst > longint'(REBUILD_LATENCY_LIMIT))
      tb_error($sformatf("a single rebuild took %0d cycles after its last member", worst));
    stripe_end_checks();
  endtask

  // The targets of four stripes are set aside at the request ports until every member has
  // completed, so every slot is ready, and are then presented in one cycle, one per channel,
  // while the rated hard traffic runs on. One rebuild holds an output slot at a time, so the
  // k-th rebuild to complete is allowed k times the rebuild limit from that cycle.
  localparam longint HELD_WAIT_LIMIT = 1000;

  task automatic run_stripe_held();
    line_ref_t                   targets            [$];
    line_ref_t                   members            [$];
    logic        [NUM_CHANS-1:0] chans;
    logic        [NUM_CHANS-1:0] used;
    logic        [  STRIPES-1:0] slots;
    logic        [NUM_CHANS-1:0] presented;
    tag_t                        tag;
    tag_t                        free_tags          [$];
    int                          slot;
    int                          waiting;
    int                          count;
    int                          hard_between;
    longint                      release_cycle = -1;
    longint                      start;
    longint                      in_order           [$];
    cpl_status_e                 status;

    // four targets, one per slot and channel, each with members on every channel
    targets_expect(CPL_PARITY, 0, targets);
    if (targets.size() != STRIPES) begin
      tb_error($sformatf("the case has %0d targets", targets.size()));
      return;
    end
    chans = '0;
    slots = '0;
    foreach (targets[i]) begin
      chans[targets[i].chan] = 1'b1;
      slots[line_stripe(targets[i].chan, targets[i].index).slot] = 1'b1;
      members_of(targets[i], members);
      used = '0;
      foreach (members[k]) used[members[k].chan] = 1'b1;
      if (used != '1)
        tb_error($sformatf("the members of target %0d use channels %b only", i, used));
    end
    if (chans != '1 || slots != '1)
      tb_error($sformatf("the targets use channels %b and slots %b", chans, slots));

    // targets on free tags, out of the lists
    foreach (targets[i]) free_tags.push_back(unused_tag(i));
    foreach (targets[i]) begin
      tag = free_tags[i];
      tb.u_req.retag(targets[i].chan, targets[i].index, tag);
      tb.u_sb.retag(targets[i].chan, targets[i].index, tag);
      tb.u_req.set_aside(targets[i].chan, targets[i].index);
    end

    rated_setup(2000, 3000);
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    foreach (targets[i]) begin
      members_of(targets[i], members);
      foreach (members[k]) wait_until_done(members[k].chan, members[k].index, "a member");
    end
    for (slot = 0; slot < STRIPES; slot++)
      stripe_state_check(slot, int'(STRIPE_READY), "before the release");
    for (int c = 0; c < NUM_CHANS; c++) begin
      waiting = 0;
      foreach (req_lines[c][i]) if (line_state[c][i] != LINE_DONE) waiting++;
      $display("FIGURE stripe_held channel %0d lines_open_at_release %0d", c, waiting - 1);
      if (waiting < 2) tb_error($sformatf("channel %0d has no hard traffic left to run", c));
    end

    // all four presented in one cycle
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.pause[c] = 1;
    start = cycle;
    for (int c = 0; c < NUM_CHANS; c++) begin
      while (tb.u_req.presenting[c] && cycle - start < HELD_WAIT_LIMIT) @(posedge tb.clk);
    end
    foreach (targets[i]) tb.u_req.bring_back(targets[i].chan, targets[i].index);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.pause[c] = 0;
    while (release_cycle < 0 && cycle - start < HELD_WAIT_LIMIT) begin
      @(posedge tb.clk);
      presented = '0;
      foreach (targets[i]) begin
        presented[targets[i].chan] = tb.req_valid[targets[i].chan] &&
            tb.req_data[targets[i].chan].tag == line_tag(targets[i].chan, targets[i].index);
      end
      if (presented == '1) release_cycle = cycle;
      else if (presented != '0) begin
        tb_error($sformatf(
                 "only the targets of channels %b were presented in cycle %0d", presented, cycle));
        break;
      end
    end
    $display("FIGURE stripe_held release_cycle %0d", release_cycle);
    if (release_cycle < 0) tb_error("the four targets were not presented together");
    foreach (targets[i]) begin
      wait_line_live(targets[i].chan, targets[i].index, "a target");
      $display("FIGURE stripe_held target %0d channel %0d tag %0d accepted %0d", i,
               targets[i].chan, line_tag(targets[i].chan, targets[i].index),
               tb.u_req.line_accepted[targets[i].chan][targets[i].index]);
    end

    finish_traffic();
    rated_checks();
    rated_iterations_check();

    // each rebuild once and in time, and hard codewords completing among them
    foreach (targets[i]) begin
      if (!line_result(targets[i].chan, targets[i].index, status) || status != CPL_PARITY) begin
        tb_error($sformatf("target %0d did not complete PARITY once", i));
        continue;
      end
      in_order.push_back(tb.u_sb.presented_at[targets[i].chan][targets[i].index]);
      $display(
          "FIGURE stripe_held target %0d completed %0d cycles_after_release %0d cycles_after_last_member %0d",
          i, in_order[$], in_order[$] - release_cycle, rebuild_latency(targets[i]));
    end
    in_order.sort();
    foreach (in_order[k]) begin
      if (in_order[k] - release_cycle > (longint'(k) + 1) * longint'(REBUILD_LATENCY_LIMIT))
        tb_error($sformatf(
                 "rebuild %0d of %0d completed %0d cycles after the release",
                 k + 1,
                 in_order.size(),
                 in_order[k] - release_cycle
                 ));
      if (k > 0)
        $display(
            "FIGURE stripe_held completion %0d cycles_after_previous %0d",
            k + 1,
            in_order[k] - in_order[k-1]
        );
    end
    if (in_order.size() == STRIPES) begin
      hard_between = 0;
      foreach (tb.u_sb.cpl_log[k]) begin
        if (tb.u_sb.cpl_log[k].status inside {CPL_CLEAN, CPL_HARD} &&
            tb.u_sb.cpl_log[k].cycle > release_cycle && tb.u_sb.cpl_log[k].cycle < in_order[$])
          hard_between++;
      end
      $display(
          "FIGURE stripe_held rebuilds %0d first %0d last %0d spread %0d limit_per_place %0d hard_completions_between %0d",
          in_order.size(), in_order[0] - release_cycle, in_order[$] - release_cycle,
          in_order[$] - in_order[0], REBUILD_LATENCY_LIMIT, hard_between);
      if (hard_between == 0) tb_error("no hard codeword completed among the rebuilds");
    end

    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) begin
        count = line_completions(c, i, status);
        if (count != 1)
          tb_error($sformatf("channel %0d line %0d completed %0d times", c, i + 1, count));
      end
    end
    for (slot = 0; slot < STRIPES; slot++) stripe_state_check(slot, 0, "at the end");
    stripe_end_checks();
  endtask

  // stripes across code commits
  localparam int C_EPOCHS = 3;

  // the epoch of a line whose model gives it one, or -1
  function automatic int line_epoch(int c, int index);
    if (tb.u_sb.expects[c][index].size() != 1) return -1;
    return tb.u_sb.expects[c][index][0].epoch;
  endfunction

  // first line of every channel that belongs to a later epoch, -1 when there is none
  function automatic void later_lines(int epoch, output int first[NUM_CHANS]);
    for (int c = 0; c < NUM_CHANS; c++) begin
      first[c] = -1;
      foreach (req_lines[c][i]) if (first[c] < 0 && line_epoch(c, i) > epoch) first[c] = i;
    end
  endfunction

  task automatic wait_lines_before(int first[NUM_CHANS], string what);
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) if (first[c] < 0 || i < first[c]) wait_until_done(c, i, what);
    end
  endtask

  // the line of a job as the model gives it, with the status and stripe_error the case needs
  function automatic void model_line_check(line_ref_t line, cpl_status_e want, bit flagged,
                                           string what);
    cpl_status_e status;
    cpl_flags_t  flags;
    if (!expected_status(
            line.chan, line.index, status, flags
        ) || status != want || flags.stripe_error != flagged)
      tb_error($sformatf(
               "the model gives %s with %s for %s on channel %0d line %0d",
               status_name(
                   status
               ),
               flags_text(
                   flags
               ),
               what,
               line.chan,
               line.index + 1
               ));
  endfunction

  // Three stripes stay open across commits from 16 to 20 block rows (epoch 2) and back (epoch
  // 3). Each line is held until the epoch that the model places it in, and an epoch's lines
  // are let go only once those of the epoch before have completed, so the slots see their
  // members in the model's order. A member of the new C breaks slot 0, the target of slot 1
  // has the new C, and slot 2 is rebuilt from members of epochs 1 and 3.
  task automatic run_stripe_c_differs();
    localparam int BROKEN_SLOT = 0;
    localparam int TARGET_SLOT = 1;
    localparam int SPLIT_SLOT = 2;
    line_ref_t   targets   [         $];
    line_ref_t   members   [         $];
    line_ref_t   target_of [   STRIPES];
    line_ref_t   breaker;
    int          first     [ NUM_CHANS];
    int          rows_of   [C_EPOCHS+1];
    int          tag_lines [  NUM_TAGS] = '{default: 0};
    int          epochs_of [C_EPOCHS+1];
    int          count;
    int          epoch;
    bit          found = 0;
    bit          refused;
    cpl_status_e status;
    cpl_status_e want;
    cpl_flags_t  flags;

    // the case as the test needs it
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) begin
        epoch = line_epoch(c, i);
        if (epoch < 1 || epoch > C_EPOCHS)
          tb_error($sformatf(
                   "channel %0d line %0d has no single epoch of 1 to %0d", c, i + 1, C_EPOCHS));
        else if (i > 0 && epoch < line_epoch(c, i - 1))
          tb_error($sformatf("channel %0d line %0d comes ahead of an earlier epoch", c, i + 1));
        tag_lines[req_lines[c][i].tag]++;
      end
    end
    foreach (tag_lines[t])
      if (tag_lines[t] > 1) tb_error($sformatf("tag %0d serves %0d lines", t, tag_lines[t]));
    stripe_lines(ROLE_TARGET, -1, -1, targets);
    if (targets.size() != 3) begin
      tb_error($sformatf("the case has %0d targets", targets.size()));
      return;
    end
    foreach (targets[i])
      target_of[int'(line_stripe(targets[i].chan, targets[i].index).slot)] = targets[i];
    model_line_check(target_of[BROKEN_SLOT], CPL_UNCORRECTABLE, 1, "the target of the broken slot");
    model_line_check(target_of[TARGET_SLOT], CPL_UNCORRECTABLE, 1, "the target of the new C");
    model_line_check(target_of[SPLIT_SLOT], CPL_PARITY, 0, "the target of the split stripe");
    if (line_epoch(target_of[TARGET_SLOT].chan, target_of[TARGET_SLOT].index) != 2)
      tb_error("the target of slot 1 is not placed in epoch 2");
    members_of(target_of[BROKEN_SLOT], members);
    foreach (members[i]) begin
      if (line_epoch(members[i].chan, members[i].index) != 2) continue;
      breaker = members[i];
      found   = 1;
    end
    if (!found) tb_error("slot 0 has no member in epoch 2");
    else if (!expected_status(
            breaker.chan, breaker.index, status, flags
        ) || !(status inside {CPL_CLEAN, CPL_HARD, CPL_RETRY, CPL_SOFT}) || !flags.stripe_error)
      tb_error($sformatf(
               "the model gives %s with %s for the member of the new C",
               status_name(
                   status
               ),
               flags_text(
                   flags
               )
               ));
    members_of(target_of[SPLIT_SLOT], members);
    epochs_of = '{default: 0};
    foreach (members[i]) epochs_of[line_epoch(members[i].chan, members[i].index)]++;
    if (epochs_of[1] == 0 || epochs_of[3] == 0 || epochs_of[2] != 0)
      tb_error("the members of slot 2 are not split over epochs 1 and 3");

    // epoch 1, then each commit once the lines before it have completed
    later_lines(1, first);
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = first[c];
    boot();
    start_script();
    while (!traffic_go) @(posedge tb.clk);
    rows_of[1] = tb.u_apb.shadow_rows;
    for (int next = 2; next <= C_EPOCHS; next++) begin
      wait_lines_before(first, $sformatf("a line of epoch %0d", next - 1));
      if (next == 2) begin
        stripe_state_check(BROKEN_SLOT, int'(STRIPE_OPEN), "before the commit of epoch 2");
        stripe_state_check(TARGET_SLOT, int'(STRIPE_READY), "before the commit of epoch 2");
      end
      commit_next(next, refused);
      rows_of[next] = tb.u_apb.shadow_rows;
      if (refused) tb_error($sformatf("the commit of epoch %0d was refused", next));
      wait_commit_done($sformatf("commit of epoch %0d", next));
      tb.u_apb.read_check(UGR_REG_EPOCH, EPOCH_VALID | APB_DATA_W'(next), EPOCH_FIELDS, $sformatf(
                          "epoch after commit %0d", next));
      if (next == 2)
        stripe_state_check(SPLIT_SLOT, int'(STRIPE_OPEN), "after the commit of epoch 2");
      later_lines(next, first);
      for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = first[c];
    end
    finish_traffic();
    $display("FIGURE stripe_c_differs R %0d %0d %0d", rows_of[1], rows_of[2], rows_of[3]);
    if (rows_of[2] == rows_of[1] || rows_of[3] != rows_of[1])
      tb_error("the epochs do not go from one R to another and back");

    // every line once, the refused targets without a read, and every slot freed
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (req_lines[c][i]) begin
        count = line_completions(c, i, status);
        if (count != 1)
          tb_error($sformatf("channel %0d line %0d completed %0d times", c, i + 1, count));
      end
    end
    for (int slot = 0; slot <= SPLIT_SLOT; slot++) begin
      want = (slot == SPLIT_SLOT) ? CPL_PARITY : CPL_UNCORRECTABLE;
      if (!line_result(target_of[slot].chan, target_of[slot].index, status) || status != want)
        tb_error($sformatf("the target of slot %0d did not complete %s", slot, status_name(want)));
      if (slot != SPLIT_SLOT && job_reads[line_tag(
              target_of[slot].chan, target_of[slot].index
          )].size() != 0)
        tb_error($sformatf("the target of slot %0d issued a read", slot));
      $display("FIGURE stripe_c_differs slot %0d target %s", slot, status_name(status));
    end
    for (int slot = 0; slot <= SPLIT_SLOT; slot++) stripe_state_check(slot, 0, "at the end");
    stripe_end_checks();
  endtask

  // Reads of STRIPE_STATUS in the calibration openings, around the target's completion, and
  // the offsets of the sweep around the first cycle in which the slot reads free. Cycles are
  // counted from the acceptance of the member.
  localparam longint BIND_READ_BEFORE = 1200;
  localparam longint BIND_READ_AFTER = 16;
  localparam longint BIND_SWEEP_BEFORE = 3;
  localparam longint BIND_SWEEP_AFTER = 3;
  localparam int BIND_TR = 300;
  localparam int BIND_SLOT = 0;

  int bind_state[longint];
  int bind_live [longint];

  function automatic string stripe_status_text(logic [APB_DATA_W-1:0] data);
    return $sformatf(
        "state %0d generation %0d expected %0d accumulated %0d failed %0d target %0d live %0d",
        status_field(
            data, UGR_STRIPE_STATUS_STATE_LSB, UGR_STRIPE_STATUS_STATE_W
        ),
        status_field(
            data, UGR_STRIPE_STATUS_GENERATION_LSB, UGR_STRIPE_STATUS_GENERATION_W
        ),
        status_field(
            data, UGR_STRIPE_STATUS_EXPECTED_LSB, UGR_STRIPE_STATUS_EXPECTED_W
        ),
        status_field(
            data, UGR_STRIPE_STATUS_ACCUMULATED_LSB, UGR_STRIPE_STATUS_ACCUMULATED_W
        ),
        status_field(
            data, UGR_STRIPE_STATUS_FAILED_LSB, UGR_STRIPE_STATUS_FAILED_W
        ),
        status_field(
            data, UGR_STRIPE_STATUS_TARGET_LSB, 1
        ),
        status_field(
            data, UGR_STRIPE_STATUS_LIVE_LSB, UGR_STRIPE_STATUS_LIVE_W
        )
    );
  endfunction

  // every field of STRIPE_STATUS but state and live, which a caller checks on its own
  function automatic void stripe_counts_check(logic [APB_DATA_W-1:0] data, int generation,
                                              int count, int accumulated, bit target, string what);
    if (status_field(
            data, UGR_STRIPE_STATUS_GENERATION_LSB, UGR_STRIPE_STATUS_GENERATION_W
        ) != generation || status_field(
            data, UGR_STRIPE_STATUS_EXPECTED_LSB, UGR_STRIPE_STATUS_EXPECTED_W
        ) != count || status_field(
            data, UGR_STRIPE_STATUS_ACCUMULATED_LSB, UGR_STRIPE_STATUS_ACCUMULATED_W
        ) != accumulated || status_field(
            data, UGR_STRIPE_STATUS_FAILED_LSB, UGR_STRIPE_STATUS_FAILED_W
        ) != 0 || status_field(
            data, UGR_STRIPE_STATUS_TARGET_LSB, 1
        ) != int'(target))
      tb_error($sformatf(
               "%s: STRIPE_STATUS reads %s, expected generation %0d expected %0d accumulated %0d failed 0 target %0d",
               what,
               stripe_status_text(
                   data
               ),
               generation,
               count,
               accumulated,
               target
               ));
  endfunction

  function automatic void status_expect(logic [APB_DATA_W-1:0] data, int state, int live,
                                        string what);
    if (status_field(
            data, UGR_STRIPE_STATUS_STATE_LSB, UGR_STRIPE_STATUS_STATE_W
        ) != state || status_field(
            data, UGR_STRIPE_STATUS_LIVE_LSB, UGR_STRIPE_STATUS_LIVE_W
        ) != live)
      tb_error($sformatf(
               "%s: STRIPE_STATUS reads %s, expected state %0d live %0d",
               what,
               stripe_status_text(
                   data
               ),
               state,
               live
               ));
  endfunction

  // a line of the case sent once more under another generation, with its completion added to
  // the expected statistics
  task automatic bind_send(line_ref_t line, int generation, bit again);
    cpl_expect_t expected = tb.u_sb.expects[line.chan][line.index][0];
    req_lines[line.chan][line.index].req.stripe.generation = STRIPE_GEN_W'(generation);
    if (again) begin
      stats_add(int'(req_lines[line.chan][line.index].req.die), expected.status,
                expected.corrected_bits, expected.iterations);
      tb.u_req.resubmit(line.chan, line.index);
    end
    wait_line_live(line.chan, line.index, "a line of the stripe");
  endtask

  // the target waits in the slot before its member is sent
  task automatic bind_opening(line_ref_t target, line_ref_t member, int generation, bit again,
                              output longint member_at);
    bind_send(target, generation, again);
    bind_send(member, generation, again);
    member_at = tb.u_req.line_accepted[member.chan][member.index];
  endtask

  // The slot's target has completed: the opening counted its member once, and the slot is
  // opened again under the next generation.
  task automatic bind_close_out(line_ref_t target, longint member_at, int generation, int count,
                                output longint latency);
    logic [APB_DATA_W-1:0] data;
    cpl_status_e status;
    wait_until_done(target.chan, target.index, "the target");
    latency = tb.u_sb.presented_at[target.chan][target.index] - member_at;
    void'(line_completions(target.chan, target.index, status));
    if (status != CPL_PARITY)
      tb_error($sformatf("the target of generation %0d did not complete PARITY", generation));
    wait_bound_idle(BIND_SLOT, "after the target");
    stripe_status(BIND_SLOT, data);
    status_expect(data, 0, 0, $sformatf("after the target of generation %0d", generation));
    stripe_counts_check(data, generation, count, count, 1, $sformatf(
                        "after the target of generation %0d", generation));
  endtask

  // STRIPE_OPEN in the cycles around the acceptance of a request of the old opening that meets
  // the release of the slot by the completion of its target. The block is idle between
  // openings, so the cycles of the target's completion repeat from one opening to the next. Three
  // openings read STRIPE_STATUS in every cycle around the release, and the sweep then places
  // the request and, in the cycle after its acceptance, the STRIPE_OPEN write at offsets
  // around it. The outcome of every open follows from the state read there and from the
  // binding of the request.
  task automatic run_stripe_open_bind();
    line_ref_t                  targets                                                     [$];
    line_ref_t                  members                                                     [$];
    line_ref_t                  target;
    line_ref_t                  member;
    line_ref_t                  old_request;
    req_t                       request;
    logic      [APB_DATA_W-1:0] data;
    logic      [APB_DATA_W-1:0] status_before;
    logic      [APB_DATA_W-1:0] status_after;
    bit                         after_refused;
    longint                     read_keys                                                   [$];
    logic      [APB_DATA_W-1:0] unused;
    bit                         refused;
    bit                         bound;
    bit                         bind_alone;
    logic      [APB_ADDR_W-1:0] status_addr = stripe_addr(UGR_REG_STRIPE_STATUS, BIND_SLOT);
    logic      [APB_ADDR_W-1:0] open_addr = stripe_addr(UGR_REG_STRIPE_OPEN, BIND_SLOT);
    bit                         expect_refused;
    bit                         first_old = 1;
    int                         count;
    int                         generation;
    longint                     release_at = -1;
    longint                     request_at;
    int                         bind_refusals = 0;
    longint                     member_at;
    longint                     latency;
    longint                     reference;
    longint                     first_latency;
    longint                     taken_at;
    string                      outcome;

    stripe_lines(ROLE_TARGET, BIND_SLOT, -1, targets);
    if (targets.size() != 1) begin
      tb_error("the case needs one target on slot 0");
      return;
    end
    target = targets[0];
    members_of(target, members);
    if (members.size() != 1) begin
      tb_error("the case needs a stripe of one member");
      return;
    end
    member = members[0];
    count = 1;
    generation = int'(line_stripe(target.chan, target.index).generation);

    // the old request, a copy of the member under a tag of its own
    request = req_lines[member.chan][member.index].req;
    request.tag = unused_tag(0);
    old_request.chan = member.chan;
    old_request.index =
        add_request(member.chan, request, tb.u_sb.expects[member.chan][member.index][0]);
    foreach (tb.u_sb.model_reads[member.chan][key]) begin
      if (int'(key >> 20) == member.index) read_keys.push_back(key);
    end
    foreach (read_keys[i])
      tb.u_sb.model_reads[member.chan][
          tb.u_sb.read_key(old_request.index, int'(read_keys[i]&'hfffff))] =
          tb.u_sb.model_reads[member.chan][read_keys[i]];
    expect_member_flag(old_request, 1);
    tb.u_req.hold_from[old_request.chan] = old_request.index;

    for (int c = 0; c < NUM_CHANS; c++) tb.set_tr(c, BIND_TR, BIND_TR);
    boot();
    start_script();
    while (!script_done) @(posedge tb.clk);

    // first opening, from the configuration script
    bind_opening(target, member, generation, 0, member_at);
    bind_close_out(target, member_at, generation, count, first_latency);
    $display("FIGURE open_bind first target completion %0d cycles after its member", first_latency);
    generation = (generation + 1) % (1 << STRIPE_GEN_W);
    stripe_open(BIND_SLOT, count, 0, generation, "second open");

    // three openings with a read of STRIPE_STATUS in every third cycle
    for (int phase = 0; phase < 3; phase++) begin
      bind_opening(target, member, generation, 1, member_at);
      for (
          longint k = first_latency - BIND_READ_BEFORE + longint'(phase);
          k <= first_latency + BIND_READ_AFTER;
          k += 3
      ) begin
        tb.u_apb.access_at(member_at + k, 0, status_addr, '0, data, refused);
        if (refused) tb_error("STRIPE_STATUS read refused");
        bind_state[k] = status_field(data, UGR_STRIPE_STATUS_STATE_LSB, UGR_STRIPE_STATUS_STATE_W);
        bind_live[k]  = status_field(data, UGR_STRIPE_STATUS_LIVE_LSB, UGR_STRIPE_STATUS_LIVE_W);
      end
      bind_close_out(target, member_at, generation, count, latency);
      if (phase == 0) reference = latency;
      if (latency != reference)
        tb_error($sformatf(
                 "calibration %0d: the target completed %0d cycles after its member, not %0d",
                 phase,
                 latency,
                 reference
                 ));
      generation = (generation + 1) % (1 << STRIPE_GEN_W);
      stripe_open(BIND_SLOT, count, 0, generation, "open after a calibration");
    end
    for (
        longint k = first_latency - BIND_READ_BEFORE; k <= first_latency + BIND_READ_AFTER; k++
    ) begin
      if (k > first_latency - BIND_READ_BEFORE && bind_state[k] == 0 && bind_state[k-1] != 0 &&
          release_at < 0)
        release_at = k;
      if (k == first_latency - BIND_READ_BEFORE || bind_state[k] != bind_state[k-1] ||
          bind_live[k] != bind_live[k-1])
        $display(
            "info open_bind calibration from cycle %0d state %0d live %0d",
            k,
            bind_state[k],
            bind_live[k]
        );
    end
    if (release_at < 0) begin
      tb_error($sformatf(
               "the slot never reads free from %0d to %0d cycles after the member",
               first_latency - BIND_READ_BEFORE,
               first_latency + BIND_READ_AFTER
               ));
      return;
    end
    $display("FIGURE open_bind slot free from cycle %0d, target presented in cycle %0d",
             release_at, reference);
    if (release_at - BIND_SWEEP_BEFORE - 2 < first_latency - BIND_READ_BEFORE ||
        release_at + BIND_SWEEP_AFTER + 4 > first_latency + BIND_READ_AFTER) begin
      tb_error("the release of the slot is too close to the edge of the calibration reads");
      return;
    end

    // the sweep
    for (longint offset = -BIND_SWEEP_BEFORE; offset <= BIND_SWEEP_AFTER; offset++) begin
      request_at = release_at + offset;
      bind_opening(target, member, generation, 1, member_at);

      bound = bind_state[request_at] != 0;
      expect_refused = bound || bind_state[request_at+1] != 0 || bind_live[request_at+1] != 0;
      req_lines[old_request.chan][old_request.index].req.stripe.generation =
          STRIPE_GEN_W'(generation);
      stats_add(int'(request.die), tb.u_sb.expects[old_request.chan][old_request.index][0].status,
                tb.u_sb.expects[old_request.chan][old_request.index][0].corrected_bits,
                tb.u_sb.expects[old_request.chan][old_request.index][0].iterations);
      tb.u_req.send_at[old_request.chan] = member_at + request_at - 1;
      if (first_old) tb.u_req.hold_from[old_request.chan] = -1;
      else tb.u_req.resubmit(old_request.chan, old_request.index);
      first_old = 0;

      tb.u_apb.access_at(member_at + request_at - 2, 0, status_addr, '0, status_before, refused);
      tb.u_apb.access_at(member_at + request_at + 1, 1, open_addr, APB_DATA_W'(count), unused,
                         refused);
      tb.u_apb.access_at(member_at + request_at + 4, 0, status_addr, '0, status_after,
                         after_refused);
      tb.u_req.send_at[old_request.chan] = 0;
      if (after_refused) tb_error($sformatf("offset %0d: STRIPE_STATUS read refused", offset));
      taken_at = tb.u_req.line_accepted[old_request.chan][old_request.index] - member_at;
      if (taken_at != request_at)
        tb_error($sformatf(
                 "offset %0d: the old request was taken in cycle %0d, not %0d",
                 offset,
                 taken_at,
                 request_at
                 ));

      bind_alone = bound && bind_state[request_at+1] == 0 && bind_live[request_at+1] == 0;
      outcome = refused ? "refused" : "accepted";
      if (bind_alone) outcome = {outcome, " by the bind alone"};
      $display(
          "FIGURE open_bind offset %0d request %s in cycle %0d open in cycle %0d %s, status before %s, after %s",
          offset, bound ? "bound" : "stale", request_at, request_at + 1, outcome,
          stripe_status_text(status_before), stripe_status_text(status_after));
      if (refused != expect_refused)
        tb_error($sformatf(
                 "offset %0d: STRIPE_OPEN %s, the slot read state %0d live %0d there and the request was %s",
                 offset,
                 refused ? "refused" : "accepted",
                 bind_state[request_at+1],
                 bind_live[request_at+1],
                 bound ? "bound" : "stale"
                 ));

      // the opening before the write counted its member once
      status_expect(status_before, bind_state[request_at-2], bind_live[request_at-2], $sformatf(
                    "offset %0d, before the open", offset));
      stripe_counts_check(status_before, generation, count, count, 1, $sformatf(
                          "offset %0d, before the open", offset));

      if (!refused) begin
        generation = (generation + 1) % (1 << STRIPE_GEN_W);
        status_expect(status_after, 1, 0, $sformatf("offset %0d, after the open", offset));
        stripe_counts_check(status_after, generation, count, 0, 0, $sformatf(
                            "offset %0d, after the open", offset));
      end else begin
        status_expect(status_after, bind_state[request_at+4], bind_live[request_at+4] + int'(bound),
                      $sformatf("offset %0d, after the refused open", offset));
        stripe_counts_check(status_after, generation, count, count, 1, $sformatf(
                            "offset %0d, after the refused open", offset));
        if (bind_alone) bind_refusals++;
      end
      tb.u_apb.read_check(open_addr, APB_DATA_W'(generation),
                          APB_DATA_W'((1 << UGR_STRIPE_OPEN_GENERATION_W) - 1), $sformatf(
                          "offset %0d, STRIPE_OPEN", offset));

      // the old request completes with stripe_error and leaves the new opening untouched
      wait_until_done(old_request.chan, old_request.index, "the old request");
      wait_until_done(target.chan, target.index, "the target");
      latency = tb.u_sb.presented_at[target.chan][target.index] - member_at;
      if (latency != reference)
        tb_error($sformatf(
                 "offset %0d: the target completed %0d cycles after its member, not %0d",
                 offset,
                 latency,
                 reference
                 ));
      if (refused) begin
        wait_bound_idle(BIND_SLOT, "after the old request");
        generation = (generation + 1) % (1 << STRIPE_GEN_W);
        stripe_open(BIND_SLOT, count, 0, generation, "open after the old request");
      end
      stripe_status(BIND_SLOT, data);
      status_expect(data, 1, 0, $sformatf("offset %0d, after the old request", offset));
      stripe_counts_check(data, generation, count, 0, 0, $sformatf(
                          "offset %0d, after the old request", offset));
    end

    // the last opening, whose target must be rebuilt from its own member alone
    bind_opening(target, member, generation, 1, member_at);
    bind_close_out(target, member_at, generation, count, latency);
    $display("FIGURE open_bind refusals by the bind alone %0d", bind_refusals);
    if (bind_refusals == 0)
      tb_error(
          "no open of the sweep was refused by the bind alone, so the sweep missed the window");
    finish_traffic();
    stripe_end_checks();
  endtask

  // a copy of a line of the case under an unused tag, expected as that line, reads included
  function automatic line_ref_t line_copy(line_ref_t line, int skip);
    req_t        request;
    line_ref_t   copy;
    cpl_expect_t expected;
    longint      keys     [$];

    request = req_lines[line.chan][line.index].req;
    request.tag = unused_tag(skip);
    copy.chan = line.chan;
    copy.index = tb.u_req.add_line(line.chan, request, 0);
    foreach (tb.u_sb.expects[line.chan][line.index][i]) begin
      expected = tb.u_sb.expects[line.chan][line.index][i];
      expected.index = copy.index;
      expected.tag = request.tag;
      tb.u_sb.expects[copy.chan][copy.index].push_back(expected);
    end
    foreach (tb.u_sb.model_reads[line.chan][key]) begin
      if (int'(key >> 20) == line.index) keys.push_back(key);
    end
    foreach (keys[i]) begin
      tb.u_sb.model_reads[line.chan][tb.u_sb.read_key(copy.index, int'(keys[i]&'hfffff))] =
          tb.u_sb.model_reads[line.chan][keys[i]];
    end
    return copy;
  endfunction

  line_ref_t wrap_held        [$];
  bit        wrap_watch = 0;
  longint    wrap_watched = 0;

  // every held copy presented with its own fields, valid high and ready low
  function automatic void held_at_ports(string what);
    int c;
    foreach (wrap_held[i]) begin
      c = wrap_held[i].chan;
      if (line_state[c][wrap_held[i].index] != LINE_WAITING || tb.req_valid[c] !== 1'b1 ||
          tb.req_ready[c] !== 1'b0 || tb.req_data[c] !== req_lines[c][wrap_held[i].index].req)
        tb_error($sformatf(
                 "%s: channel %0d line %0d is not held at its port (valid %b ready %b data %h)",
                 what,
                 c,
                 wrap_held[i].index + 1,
                 tb.req_valid[c],
                 tb.req_ready[c],
                 tb.req_data[c]
                 ));
    end
  endfunction

  // A TARGET and a MEMBER of the case's opening g are copied under unused tags and held at the
  // ports of their quiesced channels while the slot is closed and opened 15 times, which gives
  // generations g + 1 to g + 15. The 16th open would give g again and must be refused. The
  // copies, accepted after CHAN_ENABLE, are stale, so the target completes UNCORRECTABLE with
  // stripe_error and no read, and the member keeps the model's result with stripe_error. The
  // next open must then return g, and the stripe of the case, sent under it, must be rebuilt.
  task automatic run_stripe_gen_wrap();
    localparam int WRAP_SLOT = 0;
    localparam int MEMBER_CHAN = 2;
    localparam int OPENINGS = 15;
    localparam int GENERATIONS = 1 << STRIPE_GEN_W;
    line_ref_t                    targets       [$];
    line_ref_t                    members       [$];
    line_ref_t                    target;
    line_ref_t                    member;
    line_ref_t                    held_target;
    line_ref_t                    held_member;
    logic        [ NUM_CHANS-1:0] held_chans;
    logic        [APB_DATA_W-1:0] data;
    logic        [APB_DATA_W-1:0] status_before;
    bit                           found = 0;
    int                           generation;
    int                           count;
    longint                       start;
    cpl_expect_t                  expected;
    cpl_status_e                  status;

    stripe_lines(ROLE_TARGET, WRAP_SLOT, -1, targets);
    if (targets.size() != 1 || targets[0].chan == MEMBER_CHAN) begin
      tb_error("the case needs one target on slot 0, off channel 2");
      return;
    end
    target = targets[0];
    members_of(target, members);
    foreach (members[i]) begin
      if (members[i].chan == MEMBER_CHAN && line_stripe(
              members[i].chan, members[i].index
          ).role == ROLE_MEMBER && !found) begin
        member = members[i];
        found  = 1;
      end
    end
    if (!found) begin
      tb_error("the case has no data member on channel 2");
      return;
    end
    generation = int'(line_stripe(target.chan, target.index).generation);
    count = members.size();

    // the copies and their outcomes by the rules
    held_target = line_copy(target, 0);
    held_member = line_copy(member, 1);
    expect_target_unserved(held_target, CPL_UNCORRECTABLE);
    stats_add(int'(req_lines[target.chan][target.index].req.die), CPL_UNCORRECTABLE, 0, 0);
    expected = tb.u_sb.expects[member.chan][member.index][0];
    expect_member_flag(held_member, 1);
    stats_add(int'(req_lines[member.chan][member.index].req.die), expected.status,
              expected.corrected_bits, expected.iterations);
    wrap_held  = '{held_target, held_member};
    held_chans = '0;
    foreach (wrap_held[i]) held_chans[wrap_held[i].chan] = 1'b1;
    for (int c = 0; c < NUM_CHANS; c++) begin
      tb.u_req.pause[c] = held_chans[c];
      tb.u_req.hold_from[c] = held_chans[c] ? -1 : 0;
    end

    boot();
    start_script();
    while (!script_done) @(posedge tb.clk);
    stripe_status(WRAP_SLOT, data);
    status_expect(data, 1, 0, "after the script");
    stripe_counts_check(data, generation, count, 0, 0, "after the script");

    // copies presented at quiesced ports, the lines behind them held
    tb.u_apb.chan_quiesce(held_chans);
    foreach (wrap_held[i])
      chan_status_check(wrap_held[i].chan, UGR_CHAN_STATUS_ENABLED_LSB, 0, "after the quiesce");
    foreach (wrap_held[i]) begin
      tb.u_req.set_aside(wrap_held[i].chan, wrap_held[i].index);
      tb.u_req.bring_back(wrap_held[i].chan, wrap_held[i].index);
    end
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.pause[c] = 0;
    foreach (wrap_held[i]) begin
      start = cycle;
      while (!tb.u_req.presenting[wrap_held[i].chan] ||
             tb.u_req.presenting_line[wrap_held[i].chan] != wrap_held[i].index) begin
        @(posedge tb.clk);
        if (cycle - start > 1000) begin
          tb_error($sformatf("the copy on channel %0d was never presented", wrap_held[i].chan));
          return;
        end
      end
      tb.u_req.hold_from[wrap_held[i].chan] = 0;
    end
    wait_cycles(2);
    wrap_watch = 1;
    fork
      while (wrap_watch) begin
        @(negedge tb.clk);
        if (!wrap_watch) break;
        held_at_ports("while the slot goes round its generations");
        wrap_watched++;
      end
    join_none

    // openings g + 1 to g + 15
    stripe_close(WRAP_SLOT);
    for (int k = 1; k <= OPENINGS; k++) begin
      stripe_open(WRAP_SLOT, count, 0, (generation + k) % GENERATIONS, $sformatf("open %0d", k));
      stripe_status(WRAP_SLOT, data);
      status_expect(data, 1, 0, $sformatf("after open %0d", k));
      stripe_counts_check(data, (generation + k) % GENERATIONS, count, 0, 0, $sformatf(
                          "after open %0d", k));
      stripe_close(WRAP_SLOT);
    end

    // the open that would give g again
    stripe_status(WRAP_SLOT, status_before);
    status_expect(status_before, 0, 0, "before open 16");
    stripe_counts_check(status_before, (generation + OPENINGS) % GENERATIONS, count, 0, 0,
                        "before open 16");
    stripe_open(WRAP_SLOT, count, 1, 0, "open 16, with requests of its generation held");
    stripe_status(WRAP_SLOT, data);
    if (data != status_before)
      tb_error($sformatf(
               "open 16: STRIPE_STATUS reads %s after the refusal, %s before",
               stripe_status_text(
                   data
               ),
               stripe_status_text(
                   status_before
               )
               ));
    tb.u_apb.read_check(stripe_addr(UGR_REG_STRIPE_OPEN, WRAP_SLOT),
                        APB_DATA_W'((generation + OPENINGS) % GENERATIONS),
                        APB_DATA_W'(GENERATIONS - 1), "STRIPE_OPEN after open 16");
    wrap_watch = 0;
    @(posedge tb.clk);
    $display("FIGURE stripe_gen_wrap copies held at the ports for %0d cycles", wrap_watched);

    // the copies are taken as stale
    tb.u_apb.chan_enable(held_chans);
    wait_line_live(held_member.chan, held_member.index, "the copy of the member");
    stripe_status(WRAP_SLOT, data);
    if (data != status_before)
      tb_error($sformatf(
               "with the copy of the member in flight STRIPE_STATUS reads %s, %s before",
               stripe_status_text(
                   data
               ),
               stripe_status_text(
                   status_before
               )
               ));
    foreach (wrap_held[i]) wait_until_done(wrap_held[i].chan, wrap_held[i].index, "a held copy");
    if (!line_result(held_target.chan, held_target.index, status) || status != CPL_UNCORRECTABLE)
      tb_error("the copy of the target did not end UNCORRECTABLE");
    if (job_reads[int'(req_lines[held_target.chan][held_target.index].tag)].size() != 0)
      tb_error("the copy of the target issued a read");
    if (!line_result(held_member.chan, held_member.index, status) || status != expected.status)
      tb_error($sformatf("the copy of the member did not end %s", status_name(expected.status)));
    stripe_status(WRAP_SLOT, data);
    if (data != status_before)
      tb_error($sformatf(
               "after the copies STRIPE_STATUS reads %s, %s before",
               stripe_status_text(
                   data
               ),
               stripe_status_text(
                   status_before
               )
               ));

    // opening g again, with the stripe of the case
    stripe_open(WRAP_SLOT, count, 0, generation, "open 17");
    stripe_status(WRAP_SLOT, data);
    status_expect(data, 1, 0, "after open 17");
    stripe_counts_check(data, generation, count, 0, 0, "after open 17");
    for (int c = 0; c < NUM_CHANS; c++) tb.u_req.hold_from[c] = -1;
    finish_traffic();
    $display("FIGURE stripe_gen_wrap target %0d cycles after its last member", rebuild_latency(
             target));
    if (!line_result(target.chan, target.index, status) || status != CPL_PARITY)
      tb_error("the target of the opening after the wrap was not rebuilt");
    stripe_status(WRAP_SLOT, data);
    status_expect(data, 0, 0, "after the rebuild");
    stripe_counts_check(data, generation, count, count, 1, "after the rebuild");
    stripe_end_checks();
  endtask

  // online calibration, expected values from the case files of the model
  localparam longint CAL_APPLY_CYCLES_LIMIT = 400;
  localparam longint CAL_BIN_WAIT_LIMIT = 40;
  // cycles of an APB read with no wait state, as the driver counts them
  localparam longint APB_READ_CYCLES = 3;

  int cal_chan;
  int cal_hold;
  int cal_plan[5];
  int cal_bins_compared = 0;

  function automatic logic [APB_ADDR_W-1:0] cal_bin_addr(int row, int bin);
    return UGR_WIN_CAL_BIN + APB_ADDR_W'(row * UGR_WIN_CAL_BIN_ROW_STRIDE +
                                         bin * UGR_WIN_CAL_BIN_BIN_STRIDE);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] cal_llr_addr(int row, int word);
    return UGR_WIN_LLR + APB_ADDR_W'((row / NUM_BUCKETS) * UGR_WIN_LLR_PTYPE_STRIDE +
                                     (row % NUM_BUCKETS) * UGR_WIN_LLR_BUCKET_STRIDE + 4 * word);
  endfunction

  function automatic int cal_open(string name);
    int fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) tb_error($sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  // cal_plan.txt: channel, first epoch-2 line, apply mask, rows written and skipped, page
  // types skipped, clear mask
  task automatic cal_load_plan();
    hex_field_t f[$];
    int fd = cal_open("cal_plan.txt");
    if (fd == 0) return;
    if (read_hex_row(fd, f) != 7) tb_error("cal_plan.txt: expected one line of seven fields");
    else begin
      cal_chan = int'(f[0]);
      cal_hold = int'(f[1]);
      foreach (cal_plan[i]) cal_plan[i] = int'(f[2+i]);
    end
    $fclose(fd);
  endtask

  // every bin of every row against the model, and the wait states of each read
  task automatic cal_bins_check(string name, bit counts_expected);
    hex_field_t f[$];
    logic [APB_DATA_W-1:0] data;
    int fd = cal_open(name);
    int rows = 0;
    int nonzero = 0;
    int differing = 0;
    longint start;
    longint longest = 0;
    if (fd == 0) return;
    forever begin
      if (read_hex_row(fd, f) == -1) break;
      if (f.size() != 1 + CAL_BINS || f[0] >= 64'(CAL_ROWS)) begin
        tb_error($sformatf("%s line %0d: %0d fields", name, rows + 1, f.size()));
        break;
      end
      rows++;
      for (int i = 0; i < CAL_BINS; i++) begin
        start = cycle;
        tb.u_apb.read(cal_bin_addr(int'(f[0]), i), data);
        if (tb.u_apb.access_end - start > longest) longest = tb.u_apb.access_end - start;
        cal_bins_compared++;
        if (f[1+i] != 0) nonzero++;
        if (data != f[1+i][APB_DATA_W-1:0]) begin
          if (differing < 8)
            tb_error($sformatf(
                     "%s: row %0d bin %0d reads %0d, the model %0d", name, f[0], i, data, f[1+i]));
          differing++;
        end
      end
    end
    $fclose(fd);
    $display("FIGURE cal_bins %s rows %0d nonzero %0d differing %0d longest_read_wait %0d", name,
             rows, nonzero, differing, longest - APB_READ_CYCLES);
    if (rows != CAL_ROWS) tb_error($sformatf("%s holds %0d rows", name, rows));
    if (counts_expected && nonzero == 0) tb_error($sformatf("%s expects no counts", name));
    if (longest - APB_READ_CYCLES > CAL_BIN_WAIT_LIMIT)
      tb_error($sformatf("a bin read waited %0d cycles", longest - APB_READ_CYCLES));
  endtask

  // CAL_SAMPLES and the P and step record of every page type
  task automatic cal_state_check(string name);
    hex_field_t f[$];
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    int fd = cal_open(name);
    if (fd == 0) return;
    if (read_hex_row(fd, f) != 2) tb_error($sformatf("%s line 1: expected two fields", name));
    else begin
      expected = (APB_DATA_W'(f[0]) << UGR_CAL_SAMPLES_ADDED_LSB) |
          (APB_DATA_W'(f[1]) << UGR_CAL_SAMPLES_DROPPED_LSB);
      tb.u_apb.read(UGR_REG_CAL_SAMPLES, data);
      $display("FIGURE cal_samples %s added %0d dropped %0d", name,
               data[UGR_CAL_SAMPLES_ADDED_LSB+:UGR_CAL_SAMPLES_ADDED_W],
               data[UGR_CAL_SAMPLES_DROPPED_LSB+:UGR_CAL_SAMPLES_DROPPED_W]);
      if (data != expected)
        tb_error($sformatf("%s: CAL_SAMPLES reads %h, the model %h", name, data, expected));
    end
    for (int p = 0; p < NUM_PTYPES; p++) begin
      if (read_hex_row(fd, f) != 3) begin
        tb_error($sformatf("%s line %0d: expected three fields", name, p + 2));
        break;
      end
      expected = (APB_DATA_W'(f[0]) << UGR_CAL_RECORD_VALID_LSB) |
          (APB_DATA_W'(f[1]) << UGR_CAL_RECORD_PAIRS_LSB) |
          (APB_DATA_W'(f[2]) << UGR_CAL_RECORD_STEP_LSB);
      tb.u_apb.read(UGR_REG_CAL_RECORD + APB_ADDR_W'(p * UGR_REG_CAL_RECORD_STRIDE), data);
      if (data != expected)
        tb_error($sformatf(
                 "%s: CAL_RECORD of page type %0d reads %h, the model %h", name, p, data, expected
                 ));
    end
    $fclose(fd);
  endtask

  function automatic logic [APB_DATA_W-1:0] cal_status_expected();
    return (APB_DATA_W'(cal_plan[1]) << UGR_CAL_STATUS_WRITTEN_LSB) |
        (APB_DATA_W'(cal_plan[2]) << UGR_CAL_STATUS_SKIPPED_LSB) |
        (APB_DATA_W'(cal_plan[3]) << UGR_CAL_STATUS_PTYPES_SKIPPED_LSB);
  endfunction

  // The apply must read busy from the access after its write, end within its limit and
  // report the rows and page types of the model's fit.
  task automatic cal_apply(int mask);
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    bit error;
    longint start;
    int polls = 0;
    tb.u_apb.access(1, UGR_REG_CAL_APPLY, APB_DATA_W'(mask) << UGR_CAL_APPLY_PTYPES_LSB, data,
                    error);
    start = tb.u_apb.access_end;
    if (error) tb_error("CAL_APPLY was refused");
    do begin
      tb.u_apb.read(UGR_REG_CAL_STATUS, data);
      if (polls == 0 && !data[UGR_CAL_STATUS_BUSY_LSB])
        tb_error("CAL_STATUS.busy reads 0 in the first access after CAL_APPLY");
      polls++;
    end while (data[UGR_CAL_STATUS_BUSY_LSB] && cycle < tb.max_cycles);
    expected = cal_status_expected();
    $display("FIGURE cal_apply mask %h cycles %0d limit %0d status %h", mask,
             tb.u_apb.access_end - start, CAL_APPLY_CYCLES_LIMIT, data);
    if (data != expected)
      tb_error($sformatf("CAL_STATUS after the apply reads %h, the model %h", data, expected));
    if (tb.u_apb.access_end - start > CAL_APPLY_CYCLES_LIMIT + APB_READ_CYCLES)
      tb_error($sformatf("the apply took %0d cycles", tb.u_apb.access_end - start));
  endtask

  task automatic cal_wait_idle(string what);
    tb.u_apb.poll(UGR_REG_CAL_STATUS, 0,
                  (32'(1) << UGR_CAL_STATUS_BUSY_LSB) | (32'(1) << UGR_CAL_STATUS_CLEAR_BUSY_LSB),
                  what);
  endtask

  // A write that must be refused while an apply runs, made in the access after the CAL_APPLY.
  // CAL_STATUS is read after it, and busy must still be set, which shows that the apply was
  // running at the write.
  task automatic cal_refused_in_apply(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                                      string what);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] unused;
    bit apply_error;
    bit error;
    tb.u_apb.access(1, UGR_REG_CAL_APPLY, APB_DATA_W'(cal_plan[0]) << UGR_CAL_APPLY_PTYPES_LSB,
                    unused, apply_error);
    tb.u_apb.access(1, addr, data, unused, error);
    tb.u_apb.read(UGR_REG_CAL_STATUS, status);
    $display("FIGURE cal_refused %s during an apply: pslverr %0d, busy after %0d", what, error,
             status[UGR_CAL_STATUS_BUSY_LSB]);
    if (apply_error) tb_error($sformatf("CAL_APPLY before the %s write was refused", what));
    else if (!status[UGR_CAL_STATUS_BUSY_LSB])
      tb_error($sformatf("the apply had ended when the write of %s was checked", what));
    else if (!error) tb_error($sformatf("a write of %s during an apply was accepted", what));
    cal_wait_idle($sformatf("apply around the write of %s", what));
    tb.u_apb.read(UGR_REG_CAL_STATUS, status);
    if (status != cal_status_expected())
      tb_error($sformatf(
               "CAL_STATUS after the apply around %s reads %h, the model %h",
               what,
               status,
               cal_status_expected()
               ));
  endtask

  // every LLR shadow row against the model's fit of the bins read before the apply
  task automatic cal_llr_check(string name);
    localparam logic [APB_DATA_W-1:0] ENTRIES = 32'h1F1F_1F1F;
    hex_field_t f[$];
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] expected;
    int fd = cal_open(name);
    int rows = 0;
    int differing = 0;
    if (fd == 0) return;
    forever begin
      if (read_hex_row(fd, f) == -1) break;
      if (f.size() != 1 + NUM_REGIONS || f[0] >= 64'(CAL_ROWS)) begin
        tb_error($sformatf("%s line %0d: %0d fields", name, rows + 1, f.size()));
        break;
      end
      rows++;
      for (int w = 0; w < 2; w++) begin
        expected = '0;
        for (int k = 0; k < 4; k++)
        expected |= APB_DATA_W'(f[1+4*w+k][LLR_W-1:0]) << (k * UGR_LLR_ENTRY_STRIDE);
        tb.u_apb.read(cal_llr_addr(int'(f[0]), w), data);
        if ((data & ENTRIES) != expected) begin
          tb_error($sformatf(
                   "%s: LLR row %0d word %0d reads %h, the model %h",
                   name,
                   f[0],
                   w,
                   data & ENTRIES,
                   expected
                   ));
          differing++;
        end
      end
    end
    $fclose(fd);
    $display("FIGURE cal_llr rows %0d differing %0d", rows, differing);
    if (rows != CAL_ROWS) tb_error($sformatf("%s holds %0d rows", name, rows));
  endtask

  function automatic void cal_flag_figures();
    int soft_count = 0;
    int flagged = 0;
    foreach (tb.u_sb.cpl_log[i]) begin
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) soft_count++;
      if (tb.u_sb.cpl_log[i].flags.calibrated) flagged++;
    end
    $display("FIGURE cal_flags calibrated %0d soft_completions %0d", flagged, soft_count);
  endfunction

  // Refusals and clears around the calibration of run_cal. The case has a sampled decode that
  // fails and a row below CAL_MIN. Refused writes leave CAL_CTRL, CAL_MIN, EPOCH, the shadow and
  // the bins as they were, which the later reads show.
  task automatic run_cal_errors();
    logic [APB_DATA_W-1:0] kept;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] unused;
    logic [APB_DATA_W-1:0] llr_cfg;
    bit error;
    longint start;
    int epoch;
    tb.u_sb.cal_enabled = 1;
    cal_load_plan();
    tb.u_req.hold_from[cal_chan] = cal_hold;
    boot();
    start_script();
    for (int i = 0; i < cal_hold; i++) begin
      while (line_state[cal_chan][i] != LINE_DONE && cycle < tb.max_cycles) @(posedge tb.clk);
    end
    cal_bins_check("cal_bins_before.txt", 1);
    cal_state_check("cal_state_before.txt");

    // fields out of range
    tb.u_apb.read(UGR_REG_CAL_CTRL, kept);
    tb.u_apb.write_check(
        UGR_REG_CAL_CTRL,
        (kept & ~(32'h1F << UGR_CAL_CTRL_AGE_LSB)) | (32'(CAL_AGE_MIN - 1) << UGR_CAL_CTRL_AGE_LSB),
        1);
    tb.u_apb.read_check(UGR_REG_CAL_CTRL, kept, '1, "CAL_CTRL after a W of 15");
    tb.u_apb.read(UGR_REG_CAL_MIN, kept);
    tb.u_apb.write_check(UGR_REG_CAL_MIN, 0, 1);
    tb.u_apb.read_check(UGR_REG_CAL_MIN, kept, '1, "CAL_MIN after a write of 0");

    // writes refused while an apply runs
    cal_apply(cal_plan[0]);
    tb.u_apb.read(UGR_REG_EPOCH, kept);
    cal_refused_in_apply(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB, "COMMIT");
    tb.u_apb.read_check(UGR_REG_EPOCH, kept, '1, "EPOCH after a COMMIT refused in an apply");
    tb.u_apb.read_check(UGR_REG_COMMIT_STATUS, 0, 32'(1) << UGR_COMMIT_STATUS_BUSY_LSB,
                        "COMMIT_STATUS after a COMMIT refused in an apply");
    cal_refused_in_apply(cal_llr_addr(1, 0), 32'h0505_0505, "the LLR window");
    tb.u_apb.read(UGR_WIN_LLR_CFG, llr_cfg);
    cal_refused_in_apply(UGR_WIN_LLR_CFG, llr_cfg ^ (32'(1) << UGR_LLR_CFG_STEP_LSB), "LLR_CFG");
    tb.u_apb.read_check(UGR_WIN_LLR_CFG, llr_cfg, '1, "LLR_CFG after a write refused in an apply");
    cal_refused_in_apply(UGR_REG_CAL_APPLY, 32'(cal_plan[0]) << UGR_CAL_APPLY_PTYPES_LSB,
                         "CAL_APPLY");
    cal_refused_in_apply(UGR_REG_CAL_CLEAR, 32'(cal_plan[0]) << UGR_CAL_CLEAR_PTYPES_LSB,
                         "CAL_CLEAR");
    cal_llr_check("cal_llr.txt");
    cal_bins_check("cal_bins_before.txt", 1);
    cal_state_check("cal_state_before.txt");

    // the fitted rows committed, then the jobs of epoch 2
    tb.u_apb.replay({case_dir, "/cal_commit.txt"}, 0);
    tb.u_req.hold_from[cal_chan] = -1;
    finish_traffic();
    cal_bins_check("cal_bins_end.txt", 1);
    cal_state_check("cal_state_end.txt");

    // CAL_APPLY refused while a commit copies, which COMMIT_STATUS read after it must show
    tb.u_apb.read(UGR_REG_EPOCH, kept);
    epoch = int'(kept[EPOCH_W-1:0]);
    tb.u_apb.write(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB);
    tb.u_apb.access(1, UGR_REG_CAL_APPLY, 32'(cal_plan[0]) << UGR_CAL_APPLY_PTYPES_LSB, unused,
                    error);
    tb.u_apb.read(UGR_REG_COMMIT_STATUS, data);
    $display("FIGURE cal_refused CAL_APPLY during a commit copy: pslverr %0d, copying after %0d",
             error, data[UGR_COMMIT_STATUS_COPYING_LSB]);
    if (!data[UGR_COMMIT_STATUS_COPYING_LSB])
      tb_error("the commit copy had ended when the CAL_APPLY write was checked");
    else if (!error) tb_error("CAL_APPLY during a commit copy was accepted");
    wait_commit_done("commit after the epoch 2 jobs");
    tb.u_apb.read_check(UGR_REG_EPOCH, 32'(epoch + 1), 32'(16'hFFFF), "EPOCH after the commit");
    tb.u_apb.read_check(UGR_REG_CAL_STATUS, cal_status_expected(), '1,
                        "CAL_STATUS after a CAL_APPLY refused in a commit copy");
    cal_llr_check("cal_llr.txt");

    // CAL_CLEAR of the calibrated page types, then a write to CAL_SAMPLES
    tb.u_apb.access(1, UGR_REG_CAL_CLEAR, 32'(cal_plan[4]) << UGR_CAL_CLEAR_PTYPES_LSB, unused,
                    error);
    start = tb.u_apb.access_end;
    if (error) tb_error("CAL_CLEAR was refused");
    tb.u_apb.read(UGR_REG_CAL_STATUS, data);
    if (!data[UGR_CAL_STATUS_CLEAR_BUSY_LSB])
      tb_error("CAL_STATUS.clear_busy reads 0 in the first access after CAL_CLEAR");
    cal_wait_idle("CAL_CLEAR");
    $display("FIGURE cal_clear mask %h cycles %0d", cal_plan[4], tb.u_apb.access_end - start);
    if (tb.u_apb.access_end - start > longint'(CAL_ROWS) + CAL_BIN_WAIT_LIMIT)
      tb_error($sformatf("CAL_CLEAR took %0d cycles", tb.u_apb.access_end - start));
    cal_bins_check("cal_bins_cleared.txt", 0);
    cal_state_check("cal_state_cleared.txt");
    tb.u_apb.write(UGR_REG_CAL_SAMPLES, '1);
    tb.u_apb.read_check(UGR_REG_CAL_SAMPLES, 0, '1, "CAL_SAMPLES after a write");
    cal_flag_figures();
  endtask

  // Every calibrated completion is a sample added, and with every decode a success none is
  // dropped. The first load finds the region memory free, so at least one is sampled.
  task automatic cal_share_check();
    logic [APB_DATA_W-1:0] data;
    int soft_count = 0;
    int flagged = 0;
    foreach (tb.u_sb.cpl_log[i]) begin
      if (tb.u_sb.cpl_log[i].status == CPL_SOFT) soft_count++;
      if (tb.u_sb.cpl_log[i].flags.calibrated) flagged++;
    end
    tb.u_apb.read(UGR_REG_CAL_SAMPLES, data);
    $display("FIGURE cal_throughput sampled %0d of %0d soft decodes, share %0.2f, CAL_SAMPLES %h",
             flagged, soft_count, soft_count > 0 ? real'(flagged) / real'(soft_count) : 0.0, data);
    if (flagged == 0) tb_error("no decode was sampled at K = 0");
    if (int'(data[UGR_CAL_SAMPLES_ADDED_LSB+:UGR_CAL_SAMPLES_ADDED_W]) != flagged)
      tb_error($sformatf("CAL_SAMPLES reads %h with %0d calibrated completions", data, flagged));
    if (tb.u_sb.status_count[CPL_UNCORRECTABLE] == 0 &&
        data[UGR_CAL_SAMPLES_DROPPED_LSB+:UGR_CAL_SAMPLES_DROPPED_W] != '0)
      tb_error($sformatf("CAL_SAMPLES reads %h, dropped with every decode a success", data));
  endtask

  // Soft jobs one at a time at K = 0, so that every one that succeeds is added. The bins and
  // records are read against the model, the rows fitted and committed as epoch 2, and the
  // jobs held until then decode with the fitted rows.
  task automatic run_cal();
    longint start;
    tb.u_sb.cal_enabled = 1;
    cal_load_plan();
    tb.u_req.hold_from[cal_chan] = cal_hold;
    boot();
    start_script();
    for (int i = 0; i < cal_hold; i++) begin
      while (line_state[cal_chan][i] != LINE_DONE && cycle < tb.max_cycles) @(posedge tb.clk);
    end
    if (tb.u_sb.completions != cal_hold)
      tb_error($sformatf(
               "%0d completions before the apply, expected %0d", tb.u_sb.completions, cal_hold));
    cal_flag_figures();

    cal_bins_check("cal_bins_before.txt", 1);
    cal_state_check("cal_state_before.txt");
    cal_apply(cal_plan[0]);
    cal_llr_check("cal_llr.txt");
    start = cycle;
    tb.u_apb.replay({case_dir, "/cal_commit.txt"}, 0);
    $display("FIGURE cal_commit cycles %0d", cycle - start);

    tb.u_req.hold_from[cal_chan] = -1;
    finish_traffic();
    cal_bins_check("cal_bins_end.txt", 1);
    cal_state_check("cal_state_end.txt");
    cal_flag_figures();
    if (!tb.u_sb.epoch_completions.exists(2)) tb_error("no job completed in epoch 2");
    else $display("FIGURE cal epoch_2 completions %0d", tb.u_sb.epoch_completions[2]);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "case";
    void'($value$plusargs("max_cycles=%d", tb.max_cycles));
    $display("test %s, case %s", test_name, case_dir);
    tb.load_case(case_dir);

    case (test_name)
      "clean": begin
        want_status = int'(CPL_CLEAN);
        run_plain();
      end
      "hard": begin
        want_status = int'(CPL_HARD);
        run_plain();
      end
      "retry_one", "retry_many": begin
        want_status = int'(CPL_RETRY);
        run_plain();
      end
      "erased": begin
        want_status = int'(CPL_ERASED);
        run_plain();
      end
      "uncorrectable", "bad_crc": begin
        want_status = int'(CPL_UNCORRECTABLE);
        run_plain();
      end
      "bf_pending_flip": run_plain();
      "dup_tag": run_duplicate();
      "malformed": run_malformed();
      "stale": run_stale();
      "sense_timeout": run_sense_timeout();
      "axi_error": run_axi_error();
      "full_buffer": run_full_buffer();
      "reset_traffic": run_reset_traffic();
      "reset_first_cycle": run_first_cycle();
      "random": begin
        random_backpressure();
        run_plain();
      end
      "throughput": run_throughput(2000, 3000);
      "throughput_short_tr": run_throughput(500, 3000);
      "latency": run_latency();
      "stale_after_reset": run_stale_after_reset();
      "abort": run_abort();
      "quiesce": run_quiesce();
      "flush": run_flush();
      "commit": run_commit();
      "commit_rate": run_commit_rate();
      "commit_code": run_commit_code();
      "soft": begin
        want_status = int'(CPL_SOFT);
        run_soft();
      end
      "soft_commit": run_soft_commit();
      "soft_abort": run_soft_abort();
      "soft_fail": run_soft_fail();
      "soft_merge": begin
        want_status = int'(CPL_SOFT);
        run_soft_merge();
      end
      "soft_throughput": run_soft_throughput();
      "cal_throughput": run_soft_throughput(1);
      "cal_errors": run_cal_errors();
      "latency_soft": run_latency_soft(1);
      "latency_soft_cluster": run_latency_soft(0);
      "history": begin
        want_status = int'(CPL_RETRY);
        plan_fails('{INJ_SHORT}, '{2});
        run_plain();
        fails_done();
      end
      "history_lru": begin
        want_status = int'(CPL_CLEAN);
        run_plain();
      end
      "history_evict": run_history_evict();
      "stats": run_stats();
      "soft_page_types": begin
        want_status = int'(CPL_SOFT);
        run_soft_page_types();
      end
      "soft_fail_refill": run_soft_fail_refill();
      "history_order": begin
        want_status = int'(CPL_CLEAN);
        run_history_order();
      end
      "tag_handshake": run_tag_handshake();
      "full_tags": run_full_tags();
      "chan_meet": run_chan_meet();
      "history_clear": run_history_clear();
      "commit_shadow": run_commit_shadow();
      "err_saturate": run_err_saturate();
      "cancel_cross": run_cancel_cross();
      "cancel_wrap": begin
        want_status = int'(CPL_SOFT);
        run_cancel_wrap();
      end
      "cancel_wrap_abort": begin
        want_status = int'(CPL_CLEAN);
        run_cancel_wrap_abort();
      end
      "cancel_late_abort": run_cancel_late_abort();
      "cancel_late_flush": begin
        want_status = int'(CPL_RETRY);
        run_cancel_late_flush();
      end
      "quiesce_abort": run_quiesce_abort();
      "commit_cpl_hold": run_commit_cpl_hold();
      "xfer_multi": run_xfer_multi();
      "flush_live": run_flush_live();
      "flush_abort": run_flush_abort();
      "abort_enable": run_abort_enable();
      "commit_error": run_commit_error();
      "latency_soft_four": begin
        want_status = int'(CPL_SOFT);
        run_latency_soft_four();
      end
      "soft_long_tr": run_soft_long_tr();
      "throughput_rated": begin
        run_throughput(2000, 3000);
        rated_iterations_check();
      end
      "epoch_wrap": run_epoch_wrap();
      "retired_ahead": run_retired_ahead();
      "commit_ms_limit": run_commit_ms_limit();
      "chan_idle": run_chan_idle();
      "abort_window": run_abort_window();
      "stripe_rebuild_odd": run_stripe_rebuild(0);
      "stripe_rebuild_even": run_stripe_rebuild(1);
      "stripe_assist_1": run_stripe_assist(1);
      "stripe_assist_2": run_stripe_assist(2);
      "stripe_reopen": run_stripe_reopen();
      "stripe_abort_phases": run_stripe_abort_phases();
      "stripe_dup_die": run_stripe_dup_die();
      "stripe_commit": run_stripe_commit();
      "stripe_parity_miscorrect_odd": run_stripe_miscorrect(0);
      "stripe_parity_miscorrect_even": run_stripe_miscorrect(1);
      "stripe_rebuild4": run_stripe_rated(0);
      "stripe_rebuild4_held": run_stripe_held();
      "stripe_errors": run_stripe_errors();
      "stripe_close": run_stripe_close();
      "stripe_abort_target": run_stripe_abort_target();
      "stripe_reset": run_stripe_reset();
      "stripe_rated": run_stripe_rated(1);
      "stripe_c_differs": run_stripe_c_differs();
      "stripe_open_bind": run_stripe_open_bind();
      "stripe_gen_wrap": run_stripe_gen_wrap();
      "cal": begin
        want_status = int'(CPL_SOFT);
        run_cal();
      end
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    conclude();
  end

endmodule
