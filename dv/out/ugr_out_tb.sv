module ugr_out_tb;
  import ugr_pkg::*;

  localparam int unsigned JOBS_TOTAL = 400;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned SLOT_PAIRS = (INFO_COLS + 1) / 2;
  localparam int unsigned STALL_CHAN = 3;
  localparam logic [AXI_ADDR_W-1:0] DATA_BASE = 40'h12_3456_7000;
  localparam logic [AXI_ADDR_W-1:0] META_BASE = 40'h0a_0000_0040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic top_init_done = 1'b0;

  always #1 clk = ~clk;

  logic      [ OUT_SLOTS-1:0] out_verify_slot_free;
  logic                       verify_out_alloc_valid = 1'b0;
  out_slot_t                  verify_out_alloc_slot = '0;
  logic                       verify_out_wr_valid = 1'b0;
  out_wr_t                    verify_out_wr = '0;
  logic                       seq_out_cmd_valid = 1'b0;
  out_cmd_t                   seq_out_cmd = '0;
  logic                       out_seq_cmd_ready;
  logic      [  AXI_ID_W-1:0] axi_awid;
  logic      [AXI_ADDR_W-1:0] axi_awaddr;
  logic      [ AXI_LEN_W-1:0] axi_awlen;
  logic      [           2:0] axi_awsize;
  logic      [           1:0] axi_awburst;
  logic                       axi_awlock;
  logic      [           3:0] axi_awcache;
  logic      [           2:0] axi_awprot;
  logic      [           3:0] axi_awqos;
  logic                       axi_awvalid;
  logic                       axi_awready = 1'b0;
  logic      [AXI_DATA_W-1:0] axi_wdata;
  logic      [AXI_STRB_W-1:0] axi_wstrb;
  logic                       axi_wlast;
  logic                       axi_wvalid;
  logic                       axi_wready = 1'b0;
  logic      [  AXI_ID_W-1:0] axi_bid = '0;
  logic      [           1:0] axi_bresp = '0;
  logic                       axi_bvalid = 1'b0;
  logic                       axi_bready;
  logic      [ NUM_CHANS-1:0] cpl_valid;
  logic      [ NUM_CHANS-1:0] cpl_ready = '0;
  cpl_t      [ NUM_CHANS-1:0] cpl_data;
  logic                       out_regs_live_dec_valid;
  slot_t                      out_regs_live_dec_slot;
  logic                       out_regs_xfer_error;
  tag_vec_t                   out_intake_tag_free;

  ugr_out dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .top_init_done          (top_init_done),
      .out_verify_slot_free   (out_verify_slot_free),
      .verify_out_alloc_valid (verify_out_alloc_valid),
      .verify_out_alloc_slot  (verify_out_alloc_slot),
      .verify_out_wr_valid    (verify_out_wr_valid),
      .verify_out_wr          (verify_out_wr),
      .seq_out_cmd_valid      (seq_out_cmd_valid),
      .seq_out_cmd            (seq_out_cmd),
      .out_seq_cmd_ready      (out_seq_cmd_ready),
      .regs_out_data_base     (DATA_BASE),
      .regs_out_meta_base     (META_BASE),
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

  // scoreboard state
  int unsigned errors = 0;
  int unsigned completed = 0;
  int unsigned data_jobs = 0;
  int unsigned live_decs = 0;
  int unsigned admitted_jobs = 0;
  int unsigned xfer_pulses = 0;
  int unsigned injected_errors = 0;
  int unsigned stall_window_other_cpls = 0;
  bit stall_window = 1'b0;
  bit [NUM_TAGS-1:0] tag_busy = '0;
  cpl_t expected_cpl[NUM_TAGS];
  chan_t expected_chan[NUM_TAGS];
  bit expected_data[NUM_TAGS];
  bit job_error[NUM_TAGS];
  line_t written[NUM_TAGS][INFO_COLS];
  line_t dram[logic [AXI_ADDR_W-1:0]];

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t %s", $time, what);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endtask

  // axi dram subordinate with random ready and response latency
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
  } aw_item_t;

  aw_item_t aw_queue[$];
  int unsigned b_pending[$];
  int unsigned b_due[$];
  logic [1:0] b_resp_queue[$];
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_awvalid && axi_awready) begin
        if (axi_awsize != 3'd5 || axi_awburst != 2'b01 || axi_awid != '0) fail("aw attributes");
        aw_queue.push_back('{addr: axi_awaddr, beats: 32'(axi_awlen) + 1});
      end
      if (axi_wvalid && axi_wready) begin
        if (aw_queue.size() == 0) begin
          fail("w beat before its address");
        end else begin
          if (axi_wstrb != '1) fail("partial strobes");
          dram[aw_queue[0].addr] = axi_wdata;
          aw_queue[0].addr += AXI_ADDR_W'(AXI_STRB_W);
          aw_queue[0].beats--;
          if ((aw_queue[0].beats == 0) != axi_wlast) fail("wlast misplaced");
          if (aw_queue[0].beats == 0) begin
            logic [1:0] resp;
            resp = ($urandom_range(0, 40) == 0) ? 2'b10 : 2'b00;
            b_due.push_back(cycle + $urandom_range(1, 30));
            b_resp_queue.push_back(resp);
            void'(aw_queue.pop_front());
          end
        end
      end
      if (axi_bvalid && axi_bready) begin
        axi_bvalid <= 1'b0;
      end
      if ((!axi_bvalid || axi_bready) && b_due.size() != 0 && b_due[0] <= cycle) begin
        axi_bvalid <= 1'b1;
        axi_bresp  <= b_resp_queue[0];
        void'(b_due.pop_front());
        void'(b_resp_queue.pop_front());
      end
      axi_awready <= $urandom_range(0, 3) != 0;
      axi_wready  <= $urandom_range(0, 4) != 0;
    end
  end

  // error responses are tied to the job by address when they are sent
  function automatic tag_t tag_of(input logic [AXI_ADDR_W-1:0] addr);
    if (addr >= META_BASE && addr < META_BASE + NUM_TAGS * META_STRIDE) begin
      return tag_t'((addr - META_BASE) / AXI_ADDR_W'(META_STRIDE));
    end
    return tag_t'((addr - DATA_BASE) / AXI_ADDR_W'(DATA_STRIDE));
  endfunction

  logic [AXI_ADDR_W-1:0] b_addr_queue[$];
  always @(posedge clk) begin
    if (rst_n && axi_wvalid && axi_wready && axi_wlast) b_addr_queue.push_back(axi_awaddr_of_w());
    if (rst_n && axi_bvalid && axi_bready) begin
      tag_t tag;
      tag = tag_of(b_addr_queue.pop_front());
      if (axi_bresp != 2'b00) begin
        job_error[tag] = 1'b1;
        injected_errors++;
      end
    end
  end

  // start address of the burst whose last beat is on the w channel now
  logic [AXI_ADDR_W-1:0] w_burst_start[$];
  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready) w_burst_start.push_back(axi_awaddr);
  end
  function automatic logic [AXI_ADDR_W-1:0] axi_awaddr_of_w();
    return w_burst_start.pop_front();
  endfunction

  // completion ports: random ready, one channel stalled for a window
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CHANS; ch++) begin
        cpl_ready[ch] <= (stall_window && ch == STALL_CHAN) ? 1'b0 : ($urandom_range(0, 2) != 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CHANS; ch++) begin
        if (cpl_valid[ch] && cpl_ready[ch]) begin
          cpl_t seen;
          cpl_t want;
          tag_t tag;
          seen = cpl_data[ch];
          tag = seen.tag;
          want = expected_cpl[tag];
          want.flags.xfer_error = want.flags.xfer_error | job_error[tag];
          if (!tag_busy[tag]) fail($sformatf("completion for idle tag %0d", tag));
          if (expected_chan[tag] != chan_t'(ch)) fail($sformatf("tag %0d on channel %0d", tag, ch));
          if (seen != want) fail($sformatf("tag %0d record %h, expected %h", tag, seen, want));
          if (!out_intake_tag_free[tag]) fail($sformatf("tag %0d not freed at handshake", tag));
          if (expected_data[tag]) begin
            for (int col = 0; col < INFO_COLS; col++) begin
              logic [AXI_ADDR_W-1:0] addr;
              addr = (col < USER_COLS) ? DATA_BASE + AXI_ADDR_W'(tag) * DATA_STRIDE
                  + AXI_ADDR_W'(col) * AXI_STRB_W : META_BASE + AXI_ADDR_W'(tag) * META_STRIDE;
              if (!dram.exists(addr) || dram[addr] != written[tag][col]) begin
                fail($sformatf("tag %0d column %0d data", tag, col));
              end
            end
          end
          if (stall_window && ch != STALL_CHAN) stall_window_other_cpls++;
          tag_busy[tag] = 1'b0;
          completed++;
        end
      end
      if (out_regs_live_dec_valid) live_decs++;
      if (out_regs_xfer_error) xfer_pulses++;
    end
  end

  int unsigned cmds_taken = 0;
  always @(posedge clk) if (rst_n && seq_out_cmd_valid && out_seq_cmd_ready) cmds_taken++;


  // verify side: claim a slot, fill it, then hand the command over
  out_cmd_t cmd_queue[$];

  task automatic fill_slot(input tag_t tag, output out_slot_t slot);
    while (out_verify_slot_free == '0) @(posedge clk);
    for (int s = 0; s < OUT_SLOTS; s++) begin
      if (out_verify_slot_free[s]) begin
        slot = out_slot_t'(s);
        break;
      end
    end
    verify_out_alloc_valid <= 1'b1;
    verify_out_alloc_slot  <= slot;
    @(posedge clk);
    verify_out_alloc_valid <= 1'b0;
    for (int pair = 0; pair < SLOT_PAIRS; pair++) begin
      out_wr_t wr;
      while ($urandom_range(
          0, 5
      ) == 0) begin
        verify_out_wr_valid <= 1'b0;
        @(posedge clk);
      end
      wr.slot = slot;
      wr.pair = pair_t'(pair);
      wr.cols_valid = (2 * pair + 1 < INFO_COLS) ? 2'b11 : 2'b01;
      for (int half = 0; half < 2; half++) begin
        line_t line;
        for (int word = 0; word < LINE_W / 32; word++) line[word*32+:32] = $urandom();
        wr.data[half] = line;
        if (2 * pair + half < INFO_COLS) written[tag][2*pair+half] = line;
      end
      verify_out_wr_valid <= 1'b1;
      verify_out_wr       <= wr;
      @(posedge clk);
    end
    verify_out_wr_valid <= 1'b0;
  endtask

  function automatic cpl_t random_cpl(input tag_t tag, input cpl_status_e status);
    cpl_t cpl;
    cpl.tag = tag;
    cpl.status = status;
    cpl.corrected_bits = 16'($urandom());
    cpl.iterations = 8'($urandom());
    cpl.steps = 6'($urandom());
    cpl.final_offsets = 32'($urandom());
    cpl.epoch = 16'($urandom());
    cpl.flags.sense_error = 1'($urandom());
    cpl.flags.xfer_error = 1'b0;
    return cpl;
  endfunction

  task automatic produce_jobs();
    for (int job = 0; job < JOBS_TOTAL; job++) begin
      tag_t        tag;
      out_cmd_t    cmd;
      int unsigned kind;
      do begin
        tag = tag_t'($urandom());
        if (tag_busy[tag]) @(posedge clk);
      end while (tag_busy[tag]);
      tag_busy[tag] = 1'b1;
      job_error[tag] = 1'b0;
      kind = $urandom_range(0, 9);
      cmd = '0;
      cmd.chan = chan_t'($urandom());
      cmd.epoch_slot = slot_t'($urandom_range(0, NUM_SLOTS - 1));
      cmd.admitted = kind != 9;
      if (kind < 6) begin
        cmd.cpl = random_cpl(tag, CPL_HARD);
        cmd.write_data = 1'b1;
        cmd.slot_valid = 1'b1;
        fill_slot(tag, cmd.out_slot);
        data_jobs++;
      end else if (kind < 7) begin
        cmd.cpl = random_cpl(tag, CPL_UNCORRECTABLE);
        cmd.slot_valid = 1'b1;
        fill_slot(tag, cmd.out_slot);
      end else begin
        cmd.cpl = random_cpl(tag, kind == 9 ? CPL_ABORTED : CPL_ERASED);
      end
      expected_cpl[tag]  = cmd.cpl;
      expected_chan[tag] = cmd.chan;
      expected_data[tag] = cmd.write_data;
      if (cmd.admitted) admitted_jobs++;
      cmd_queue.push_back(cmd);
    end
  endtask

  task automatic drive_commands();
    forever begin
      bit taken;
      if (cmd_queue.size() == 0 || $urandom_range(0, 3) == 0) begin
        seq_out_cmd_valid <= 1'b0;
        @(posedge clk);
      end else begin
        seq_out_cmd_valid <= 1'b1;
        seq_out_cmd <= cmd_queue.pop_front();
        // sample ready between edges, where it belongs to the cycle that ends in the handshake
        do begin
          @(negedge clk);
          taken = out_seq_cmd_ready;
          @(posedge clk);
        end while (!taken);
      end
    end
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (out_seq_cmd_ready || axi_bready) fail("ready before initialization ends");
    top_init_done <= 1'b1;
    fork
      produce_jobs();
      drive_commands();
      begin
        repeat (3000) @(posedge clk);
        stall_window = 1'b1;
        repeat (6000) @(posedge clk);
        stall_window = 1'b0;
      end
    join_any
    while (completed < JOBS_TOTAL) @(posedge clk);
    repeat (20) @(posedge clk);
    if (live_decs != admitted_jobs)
      fail($sformatf("live decrements %0d, admitted %0d", live_decs, admitted_jobs));
    if (xfer_pulses != injected_errors)
      fail($sformatf("xfer pulses %0d, injected %0d", xfer_pulses, injected_errors));
    if (stall_window_other_cpls == 0) fail("a stalled channel held back the others");
    if (out_verify_slot_free != '1) fail("slots not all free at the end");
    if (injected_errors == 0) fail("no error response was exercised");
    $display("jobs %0d with data %0d errors injected %0d completions while stalled %0d", completed,
             data_jobs, injected_errors, stall_window_other_cpls);
    if (errors == 0) $display("PASS ugr_out_tb");
    else $display("FAIL ugr_out_tb with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL ugr_out_tb watchdog after %0d cycles, %0d of %0d completed", WATCHDOG_CYCLES,
             completed, JOBS_TOTAL);
    $display("slots free %b, commands queued %0d, cpl_valid %b, tags busy %0d, b pending %0d",
             out_verify_slot_free, cmd_queue.size(), cpl_valid, $countones(tag_busy), b_due.size());
    $display("commands taken %0d", cmds_taken);
    $display(
        "jobs %0d aw_jobs %0d w_bursts %0d outstanding %0d w fifo %0d cpl fifos %0d %0d %0d %0d",
        dut.job_count_q, dut.aw_jobs_q, dut.w_bursts_q, dut.outstanding_q, dut.w_fifo_count,
        dut.cpl_fifo_count[0], dut.cpl_fifo_count[1], dut.cpl_fifo_count[2], dut.cpl_fifo_count[3]);
    $finish;
  end

endmodule
