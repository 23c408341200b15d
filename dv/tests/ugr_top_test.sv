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
    for (int s = 0; s < 7; s++) begin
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

  // Fail the stage-H read of jobs that the model sends to a retry row, one fault each. Such a
  // job ends as the model says with sense_error set.
  task automatic fail_stage_h_reads(inj_kind_e kinds[$], int args[$], int count);
    int chans[$];
    int lines[$];
    tb.u_sb.find_lines(CPL_RETRY, 1, chans, lines);
    if (chans.size() < count)
      tb_error($sformatf("the case has %0d retry jobs, the test needs %0d", chans.size(), count));
    for (int i = 0; i < count && i < chans.size(); i++) begin
      tb.inject(chans[i], req_lines[chans[i]][lines[i]].tag, kinds[i%kinds.size()],
                args[i%args.size()]);
      tb.u_sb.expect_sense_error(chans[i], lines[i]);
    end
  endtask

  task automatic run_malformed();
    boot();
    tb.u_apb.write(UGR_REG_SENSE_TIMEOUT, 4);
    fail_stage_h_reads('{INJ_SHORT, INJ_LONG, INJ_WRONG_STROBE, INJ_SHORT}, '{1, 4, 0, 300}, 4);
    start_script();
    finish_traffic();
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
    fail_stage_h_reads('{INJ_HANG, INJ_LATE}, '{0, 20_000}, 2);
    start_script();
    finish_traffic();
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

  // 64 jobs accepted while every read is held, so the sense buffer fills
  task automatic run_full_buffer();
    boot();
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 1);
    start_script();
    while (in_flight < NUM_TAGS) begin
      @(posedge tb.clk);
      if (cycle > 200_000) break;
    end
    $display("FIGURE jobs_in_flight %0d", in_flight);
    if (in_flight < NUM_TAGS) tb_error($sformatf("only %0d jobs were accepted", in_flight));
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
    real rate;
    bit  stalled = 0;

    tb.set_sequencers(tr_min, tr_max, RATE_NUM, RATE_DEN, 0, 100, 100);
    tb.set_order_random(0);
    $display("FIGURE throughput_setup tR %0d to %0d cycles, %0d/%0d beat per cycle", tr_min,
             tr_max, RATE_NUM, RATE_DEN);
    tb.u_dram.aw_ready_pct  = 75;
    tb.u_dram.w_ready_pct   = 75;
    tb.u_dram.b_latency_min = 10;
    tb.u_dram.b_latency_max = 30;
    boot();
    start_script();
    finish_traffic();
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
    tb.g_seq[0].u_bfm.pass[failing] = 1;
    boot();
    start_script();
    while (reads_done[failing] == 0) @(posedge tb.clk);
    tb.g_seq[0].u_bfm.pass[failing] = 0;
    for (int c = 0; c < NUM_CHANS; c++) begin
      while (!tb.sequencer_has_ready(c)) @(posedge tb.clk);
    end
    repeat (100) @(posedge tb.clk);
    for (int c = 0; c < NUM_CHANS; c++) tb.set_hold(c, 0);
    finish_traffic();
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
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    conclude();
  end

endmodule
