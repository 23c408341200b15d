module ugr_regs_tb
  import ugr_pkg::*;
;

  localparam int unsigned CODE_INIT_CYCLES = 300;
  localparam int unsigned WAIT_LIMIT = 20000;
  localparam int unsigned ERR_REGS = 6;
  localparam logic [15:0] ERR_ADDRS[ERR_REGS] = '{
      UGR_REG_ERR_DUP_TAG,
      UGR_REG_ERR_STALE,
      UGR_REG_ERR_MALFORMED,
      UGR_REG_ERR_SENSE_TIMEOUT,
      UGR_REG_ERR_CANCEL_TIMEOUT,
      UGR_REG_ERR_XFER
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // reset is asserted by an edge so that every flop leaves its random initial value
  initial #1 rst_n = 1'b0;

  // dut ports
  logic top_init_done;
  logic regs_init_done;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_STRB_W-1:0] apb_pstrb = '1;
  logic [2:0] apb_pprot = '0;
  logic apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  chan_cmd_t regs_intake_chan_cmd;
  epoch_t regs_epoch_active;
  logic regs_epoch_valid;
  logic intake_regs_admit_valid = 1'b0;
  slot_t intake_regs_admit_slot = '0;
  chan_state_vec_t intake_regs_chan_state;
  logic intake_regs_dup_tag = 1'b0;
  logic out_regs_live_dec_valid = 1'b0;
  slot_t out_regs_live_dec_slot = '0;
  logic out_regs_xfer_error = 1'b0;
  logic seq_regs_retry_valid = 1'b0;
  retry_rd_req_t seq_regs_retry_req = '0;
  offsets_t regs_seq_retry_offsets;
  retry_rows_t regs_seq_retry_rows;
  soft_cfg_vec_t regs_seq_soft_cfg;
  timeout_t regs_seq_sense_timeout;
  timeout_t regs_seq_cancel_timeout;
  logic seq_regs_sense_timeout = 1'b0;
  logic [NUM_CHANS-1:0] seq_regs_cancel_timeout = '0;
  logic [NUM_CHANS-1:0] seq_regs_chan_synced = '0;
  logic [NUM_CHANS-1:0] seq_regs_flush_done = '0;
  logic [NUM_CHANS-1:0] sbuf_regs_stale = '0;
  logic [NUM_CHANS-1:0] sbuf_regs_malformed = '0;
  logic regs_code_shadow_valid;
  code_shadow_req_t regs_code_shadow_req;
  logic code_regs_shadow_ready = 1'b0;
  logic code_regs_shadow_rvalid = 1'b0;
  logic [APB_DATA_W-1:0] code_regs_shadow_rdata = '0;
  logic regs_code_compile_valid;
  slot_t regs_code_compile_slot;
  logic code_regs_compile_done = 1'b0;
  code_err_e code_regs_compile_error = CODE_ERR_NONE;
  logic llr_regs_table_valid = 1'b0;
  llr_rd_req_t llr_regs_table_req = '0;
  llr_row_t regs_llr_table_row;
  logic [BIT_COUNT_W-1:0] regs_llr_erased_thresh;
  logic [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift;
  est_cfg_vec_t regs_track_est_cfg;
  logic regs_track_clear;
  logic track_regs_clear_busy;
  logic regs_verify_stat_valid;
  stat_req_t regs_verify_stat_req;
  logic [STAT_W-1:0] verify_regs_stat_rdata = '0;
  logic [AXI_ADDR_W-1:0] regs_out_data_base;
  logic [AXI_ADDR_W-1:0] regs_out_meta_base;
  logic [PRIOR_W-1:0] regs_llr_prior;
  stripe_status_vec_t xor_slot_status;
  logic regs_xor_open_valid;
  stripe_open_t regs_xor_open;
  logic [STRIPES-1:0] regs_xor_close;
  logic seq_regs_stripe_error = 1'b0;
  cal_cfg_t regs_cal_cfg;
  logic regs_cal_apply_valid;
  logic [NUM_PTYPES-1:0] regs_cal_apply_mask;
  logic regs_cal_clear_valid;
  logic [NUM_PTYPES-1:0] regs_cal_clear_mask;
  logic regs_cal_samples_clear;
  soft_cfg_t [NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg;
  cal_status_t cal_regs_status = '0;
  cal_record_vec_t cal_regs_record = '0;
  logic regs_cal_bin_rd_valid;
  cal_bin_rd_t regs_cal_bin_rd;
  logic cal_regs_bin_rd_ready = 1'b0;
  logic cal_regs_bin_rvalid = 1'b0;
  logic [CAL_BIN_W-1:0] cal_regs_bin_rdata = '0;
  logic cal_regs_llr_wr_valid = 1'b0;
  cal_llr_wr_t cal_regs_llr_wr = '0;

  logic [NUM_CHANS-1:0] chan_enabled = '0;
  logic [NUM_CHANS-1:0] chan_quiescing = '0;
  logic [NUM_CHANS-1:0] chan_aborting = '0;
  logic [NUM_CHANS-1:0] chan_idle = '1;

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan_state
    assign intake_regs_chan_state[chan] = '{
            enabled: chan_enabled[chan],
            quiescing: chan_quiescing[chan],
            aborting: chan_aborting[chan],
            idle: chan_idle[chan]
        };
  end

  ugr_regs u_dut (.*);

  // Channel state as ugr_intake keeps it, from the cycle after each command pulse: an enable
  // clears quiescing and aborting, a quiesce sets quiescing, an abort sets both. Off until the
  // CHAN_IDLE checks, which need it.
  bit chan_model = 1'b0;

  always @(posedge clk) begin
    if (rst_n && chan_model) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (regs_intake_chan_cmd.enable[chan]) begin
          chan_enabled[chan]   = 1'b1;
          chan_quiescing[chan] = 1'b0;
          chan_aborting[chan]  = 1'b0;
        end else if (regs_intake_chan_cmd.quiesce[chan] || regs_intake_chan_cmd.abort_jobs[chan]) begin
          chan_enabled[chan]   = 1'b0;
          chan_quiescing[chan] = 1'b1;
          chan_aborting[chan]  = chan_aborting[chan] || regs_intake_chan_cmd.abort_jobs[chan];
        end
      end
    end
  end

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ugr_regs_tb: ERROR at %0t: %s", $time, what);
      if ($test$plusargs("stop_on_error")) begin
        $display("FAIL stopped at the first error");
        $finish;
      end
    end
  endtask

  // behavioural ugr_code: shadow store, random ready and read delay, timed compile
  int unsigned code_init_count = 0;
  logic [APB_DATA_W-1:0] code_store[string];
  int unsigned code_writes = 0;
  int unsigned code_read_delay = 0;
  logic [APB_DATA_W-1:0] code_read_data;
  int unsigned compile_delay = 0;
  int unsigned compile_cycles = 200;
  code_err_e compile_result = CODE_ERR_NONE;
  int unsigned compiles = 0;
  slot_t compile_slot;
  bit compiling = 1'b0;
  code_shadow_req_t last_code_req;

  assign top_init_done = regs_init_done && (code_init_count >= CODE_INIT_CYCLES);

  function automatic string code_key(input code_shadow_req_t req);
    return $sformatf("%0d/%0d/%0d/%0d", req.sel, req.bf_thresh, req.row, req.col);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_init_count <= 0;
    end else if (code_init_count < CODE_INIT_CYCLES) begin
      code_init_count <= code_init_count + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && regs_code_shadow_valid && code_regs_shadow_ready) begin
      last_code_req = regs_code_shadow_req;
      if (regs_code_shadow_req.write) begin
        code_store[code_key(regs_code_shadow_req)] = regs_code_shadow_req.wdata;
        code_writes++;
        check(!compiling, "code shadow written during a compile");
      end else begin
        code_read_data = code_store.exists(code_key(regs_code_shadow_req)) ?
            code_store[code_key(regs_code_shadow_req)] :
            32'hC0DE_0000 ^ 32'({regs_code_shadow_req.row, regs_code_shadow_req.col});
        code_read_delay = 1 + $urandom_range(0, 4);
      end
    end
    if (rst_n && regs_code_compile_valid) begin
      check(!compiling, "compile started while one runs");
      compiling = 1'b1;
      compile_slot = regs_code_compile_slot;
      compile_delay = compile_cycles;
      compiles++;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      compiling = 1'b0;
      code_read_delay = 0;
    end
    code_regs_shadow_ready  = ($urandom_range(0, 3) != 0);
    code_regs_shadow_rvalid = 1'b0;
    if (code_read_delay != 0) begin
      code_read_delay--;
      if (code_read_delay == 0) begin
        code_regs_shadow_rvalid = 1'b1;
        code_regs_shadow_rdata  = code_read_data;
      end
    end
    code_regs_compile_done = 1'b0;
    if (compiling) begin
      if (compile_delay == 0) begin
        code_regs_compile_done = 1'b1;
        code_regs_compile_error = compile_result;
        compiling = 1'b0;
      end else begin
        compile_delay--;
      end
    end
  end

  // cycle count, c during the cycle that ends at the edge after which it reads c + 1
  int unsigned cycle_count = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // behavioural ugr_track: a clear keeps busy high for a walk of HIST_SETS cycles
  int unsigned track_clears = 0;
  int unsigned track_walk = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_walk <= 0;
    end else if (regs_track_clear) begin
      track_clears <= track_clears + 1;
      track_walk   <= HIST_SETS;
    end else if (track_walk != 0) begin
      track_walk <= track_walk - 1;
    end
  end

  assign track_regs_clear_busy = track_walk != 0;

  // behavioural ugr_verify statistics: the counter is valid STAT_RD_LATENCY cycles after the
  // request and random in every other cycle
  logic [STAT_W-1:0] stat_model[NUM_DIES][STAT_COUNTERS];
  logic [STAT_W-1:0] stat_value;
  int unsigned stat_due = 0;
  int unsigned stat_reads = 0;
  int unsigned stat_clears = 0;

  always @(posedge clk) begin
    if (rst_n && regs_verify_stat_valid) begin
      if (regs_verify_stat_req.clear) begin
        for (int counter = 0; counter < STAT_COUNTERS; counter++) begin
          stat_model[regs_verify_stat_req.die][counter] = '0;
        end
        stat_clears++;
      end else begin
        stat_value = stat_model[regs_verify_stat_req.die][regs_verify_stat_req.counter];
        stat_due   = cycle_count + STAT_RD_LATENCY;
        stat_reads++;
      end
    end
  end

  always @(negedge clk) begin
    verify_regs_stat_rdata = (cycle_count == stat_due) ? stat_value : $urandom();
  end

  // Behavioural ugr_xor: the slot state that STRIPE_STATUS shows, changed by the open and close
  // pulses at the edge that ends their cycle. Each pulse must fall in the access cycle of an
  // accepted write to its register.
  stripe_status_t xor_model[STRIPES];
  int unsigned xor_opens = 0;
  int unsigned xor_close_pulses = 0;
  stripe_open_t xor_last_open;
  logic [STRIPES-1:0] xor_last_close;

  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_xor_status
    assign xor_slot_status[slot] = xor_model[slot];
  end

  task automatic xor_reset();
    foreach (xor_model[slot]) xor_model[slot] = '0;
  endtask

  // Behavioural ugr_intake for the stripe hold: the requests presented at the ports in the last
  // cycle, each marking its slot when it names the generation that the slot's next open gives.
  logic [NUM_CHANS-1:0] present_valid = '0;
  stripe_t [NUM_CHANS-1:0] present_stripe = '0;
  logic [NUM_CHANS-1:0] presented_valid = '0;
  stripe_t [NUM_CHANS-1:0] presented_stripe = '0;
  logic [STRIPES-1:0] intake_regs_stripe_held;

  always @(posedge clk) begin
    presented_valid  <= present_valid;
    presented_stripe <= present_stripe;
  end

  always_comb begin
    intake_regs_stripe_held = '0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      automatic stripe_t stripe = presented_stripe[chan];
      if (presented_valid[chan] && stripe.role != ROLE_NONE &&
          stripe.generation == xor_slot_status[stripe.slot].generation + 4'd1) begin
        intake_regs_stripe_held[stripe.slot] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && regs_xor_open_valid) begin
      automatic int slot = int'(regs_xor_open.slot);
      check(
          apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
                apb_paddr == 16'h00A0 + 16'(4 * slot),
          "stripe open outside the access cycle of its STRIPE_OPEN write");
      check(
          xor_model[slot].state == STRIPE_FREE && xor_model[slot].live == '0 &&
                !xor_model[slot].binding,
          $sformatf("stripe slot %0d opened while not free, with live jobs or a bind", slot));
      check(!intake_regs_stripe_held[slot], $sformatf(
            "stripe slot %0d opened the generation of a request presented before the access", slot
            ));
      xor_opens++;
      xor_last_open = regs_xor_open;
      xor_model[slot].state = STRIPE_OPEN;
      xor_model[slot].generation = xor_model[slot].generation + 1'b1;
      xor_model[slot].expected = regs_xor_open.expected;
      xor_model[slot].accumulated = '0;
      xor_model[slot].failed = '0;
      xor_model[slot].target = 1'b0;
    end
    if (rst_n && regs_xor_close != '0) begin
      check(
          apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
                apb_paddr == 16'h00C0 && !regs_xor_open_valid,
          "stripe close outside the access cycle of its STRIPE_CLOSE write");
      xor_close_pulses++;
      xor_last_close = regs_xor_close;
      for (int slot = 0; slot < STRIPES; slot++) begin
        if (regs_xor_close[slot]) xor_model[slot].state = STRIPE_FREE;
      end
    end
  end

  // Behavioural ugr_cal. An apply or clear raises its busy bit cal_busy_delay cycles after the
  // request pulse, an apply writes a random row for about three of four buckets of each page type
  // of its mask into the LLR shadow, and a clear also clears the records of its page types. A bin
  // read is taken when ready is high and returns its histogram word 1 to 6 cycles later, with
  // random data in every other cycle.
  int unsigned cal_busy_delay = 1;
  int unsigned cal_applies = 0;
  int unsigned cal_clears = 0;
  int unsigned cal_samples_clears = 0;
  int unsigned cal_rows = 0;
  logic [NUM_PTYPES-1:0] cal_last_apply_mask;
  logic [NUM_PTYPES-1:0] cal_last_clear_mask;
  logic [CAL_BIN_W-1:0] hist_model[CAL_ROWS][CAL_BINS];
  int unsigned bin_due = 0;
  logic [CAL_BIN_W-1:0] bin_value;
  cal_bin_rd_t bin_last_req;
  int unsigned bin_reqs = 0;

  task automatic cal_apply_run(input logic [NUM_PTYPES-1:0] mask);
    int unsigned written = 0;
    int unsigned skipped = 0;
    repeat (cal_busy_delay) @(negedge clk);
    cal_regs_status.busy = 1'b1;
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      if (!mask[ptype]) continue;
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        repeat (NUM_REGIONS + $urandom_range(0, 3)) @(negedge clk);
        if ($urandom_range(0, 3) == 0) begin
          skipped++;
          continue;
        end
        cal_regs_llr_wr_valid  = 1'b1;
        cal_regs_llr_wr.ptype  = 2'(ptype);
        cal_regs_llr_wr.bucket = 3'(bucket);
        for (int region = 0; region < NUM_REGIONS; region++) begin
          cal_regs_llr_wr.row[region] = LLR_W'($urandom());
          llr_model[ptype][bucket][region] = cal_regs_llr_wr.row[region];
        end
        written++;
        cal_rows++;
        @(negedge clk);
        cal_regs_llr_wr_valid = 1'b0;
        cal_regs_llr_wr = cal_llr_wr_t'($bits(cal_llr_wr_t)'({$urandom(), $urandom()}));
      end
    end
    repeat (2) @(negedge clk);
    cal_regs_status.rows_written = 6'(written);
    cal_regs_status.rows_skipped = 6'(skipped);
    cal_regs_status.ptypes_skipped = '0;
    cal_regs_status.busy = 1'b0;
  endtask

  task automatic cal_clear_run(input logic [NUM_PTYPES-1:0] mask);
    repeat (cal_busy_delay) @(negedge clk);
    cal_regs_status.clear_busy = 1'b1;
    repeat (CAL_ROWS + 4) @(negedge clk);
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      if (mask[ptype]) cal_regs_record[ptype] = '0;
    end
    cal_regs_status.clear_busy = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && regs_cal_apply_valid) begin
      check(!cal_regs_status.busy && !cal_regs_status.clear_busy,
            "apply requested while an apply or clear runs");
      cal_applies++;
      cal_last_apply_mask = regs_cal_apply_mask;
      fork
        cal_apply_run(regs_cal_apply_mask);
      join_none
    end
    if (rst_n && regs_cal_clear_valid) begin
      check(!cal_regs_status.busy && !cal_regs_status.clear_busy,
            "clear requested while an apply or clear runs");
      cal_clears++;
      cal_last_clear_mask = regs_cal_clear_mask;
      fork
        cal_clear_run(regs_cal_clear_mask);
      join_none
    end
    if (rst_n && regs_cal_samples_clear) begin
      cal_samples_clears++;
      cal_regs_status.added   = '0;
      cal_regs_status.dropped = '0;
    end
    if (rst_n && regs_cal_bin_rd_valid && cal_regs_bin_rd_ready) begin
      bin_value = hist_model[{regs_cal_bin_rd.ptype, regs_cal_bin_rd.bucket}][regs_cal_bin_rd.bin];
      bin_last_req = regs_cal_bin_rd;
      bin_due = $urandom_range(1, 6);
      bin_reqs++;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      bin_due = 0;
      cal_regs_status = '0;
      cal_regs_record = '0;
    end
    cal_regs_bin_rvalid = 1'b0;
    cal_regs_bin_rdata  = $urandom();
    if (bin_due != 0) begin
      bin_due--;
      if (bin_due == 0) begin
        cal_regs_bin_rvalid = 1'b1;
        cal_regs_bin_rdata  = bin_value;
      end
    end
    cal_regs_bin_rd_ready = (bin_due == 0) && ($urandom_range(0, 2) != 0);
  end

  function automatic logic [15:0] cal_bin_addr(input int row, input int bin);
    return UGR_WIN_CAL_BIN + 16'(row * UGR_WIN_CAL_BIN_ROW_STRIDE + bin * UGR_WIN_CAL_BIN_BIN_STRIDE);
  endfunction

  function automatic logic [31:0] cal_status_word(input bit busy, input bit clear_busy);
    return {
      4'h0,
      cal_regs_status.ptypes_skipped,
      2'h0,
      cal_regs_status.rows_skipped,
      2'h0,
      cal_regs_status.rows_written,
      6'h0,
      clear_busy,
      busy
    };
  endfunction

  function automatic logic [31:0] cal_record_word(input int ptype);
    return {
      15'h0,
      cal_regs_record[ptype].valid,
      cal_regs_record[ptype].step,
      6'h0,
      cal_regs_record[ptype].pairs
    };
  endfunction

  // CAL_CTRL [0] enable, [15:8] K, [20:16] W; CAL_SCALE [7:0]; CAL_MIN [23:0]
  task automatic cal_reset_values();
    read_expect(16'h00D0, 32'h0018_0000);
    read_expect(16'h00D4, 32'd55);
    read_expect(16'h00D8, 32'd1);
    read_expect(16'h00DC, 32'h0);
    read_expect(16'h00E0, 32'h0);
    read_expect(16'h00E4, 32'h0);
    read_expect(16'h00E8, 32'h0);
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) read_expect(16'h00F0 + 16'(4 * ptype), 32'h0);
    check(regs_cal_cfg == '{enable: 1'b0, k: 8'd0, age: 5'd24, scale: 8'd55, min: 24'd1},
          "calibration settings after reset");
    check(!regs_cal_apply_valid && !regs_cal_clear_valid && !regs_cal_samples_clear,
          "calibration request after reset");
  endtask

  task automatic cal_wait_idle();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      read(16'h00E4, status);
      polls++;
      if (polls > WAIT_LIMIT) $fatal(1, "ugr_regs_tb FAIL: calibration apply or clear never ends");
    end while (status[1:0] != 2'b00);
  endtask

  task automatic check_cal_bin(input int row, input int bin);
    read_expect(cal_bin_addr(row, bin), hist_model[row][bin]);
    check(last_waits >= 3 && last_waits <= 40, $sformatf("CAL_BIN read in %0d waits", last_waits));
    check(32'({bin_last_req.ptype, bin_last_req.bucket}) == row && 32'(bin_last_req.bin) == bin,
          $sformatf(
          "CAL_BIN read of row %0d bin %0d requested row %0d bin %0d",
          row,
          bin,
          {
            bin_last_req.ptype, bin_last_req.bucket
          },
          bin_last_req.bin
          ));
  endtask

  task automatic test_cal();
    logic [31:0] rdata;
    logic [31:0] status;
    logic [31:0] value;
    int unsigned applies_before;
    int unsigned clears_before;
    int slot;

    cal_reset_values();

    // CAL_CTRL fields, W from 16 to 31 and the others refused
    for (int round = 0; round < 8; round++) begin
      int unsigned age = (round == 0) ? 16 : (round == 1) ? 31 : $urandom_range(16, 31);
      value = $urandom();
      value[20:16] = 5'(age);
      write_ok(16'h00D0, value);
      check(last_waits == 0, "CAL_CTRL write with wait states");
      read_expect(16'h00D0, value & 32'h001F_FF01);
      check(
          regs_cal_cfg.enable == value[0] && regs_cal_cfg.k == value[15:8] &&
            32'(regs_cal_cfg.age) == age,
          "CAL_CTRL settings output");
    end
    for (int round = 0; round < 4; round++) begin
      logic [31:0] refused = $urandom();
      refused[20:16] = (round == 0) ? 5'd15 : (round == 1) ? 5'd0 : 5'($urandom_range(0, 15));
      write_refused(16'h00D0, refused);
      read_expect(16'h00D0, value & 32'h001F_FF01);
    end
    write_ok(16'h00D0, 32'h0018_0000);

    // CAL_SCALE, any value; CAL_MIN, a zero count refused
    for (int round = 0; round < 4; round++) begin
      value = (round == 0) ? 32'h0 : $urandom();
      write_ok(16'h00D4, value);
      read_expect(16'h00D4, value & 32'hFF);
      check(regs_cal_cfg.scale == value[7:0], "CAL_SCALE setting output");
    end
    for (int round = 0; round < 4; round++) begin
      value = (round == 0) ? 32'hFF00_0001 : $urandom() | 32'h0000_0100;
      write_ok(16'h00D8, value);
      read_expect(16'h00D8, value & 32'h00FF_FFFF);
      check(regs_cal_cfg.min == value[23:0], "CAL_MIN setting output");
    end
    write_refused(16'h00D8, 32'h0);
    write_refused(16'h00D8, 32'hFF00_0000);
    read_expect(16'h00D8, value & 32'h00FF_FFFF);
    write_ok(16'h00D4, 32'd55);
    write_ok(16'h00D8, 32'd1);

    // read-only registers, the CAL_BIN window included
    write_refused(16'h00E4, '1);
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) write_refused(16'h00F0 + 16'(4 * ptype), '1);
    write_refused(cal_bin_addr(0, 0), '1);
    write_refused(cal_bin_addr(CAL_ROWS - 1, CAL_BINS - 1), 32'h0);
    read_refused(16'h00EC);
    read_refused(cal_bin_addr(CAL_ROWS, 0));

    // CAL_STATUS, CAL_SAMPLES and CAL_RECORD fields from ugr_cal
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      cal_regs_status = cal_status_t'($bits(cal_status_t)'({$urandom(), $urandom()}));
      cal_regs_status.busy = 1'b0;
      cal_regs_status.clear_busy = 1'b0;
      foreach (cal_regs_record[ptype])
      cal_regs_record[ptype] = cal_record_t'($bits(cal_record_t)'($urandom()));
      read_expect(16'h00E4, cal_status_word(1'b0, 1'b0));
      read_expect(16'h00E8, {cal_regs_status.dropped, cal_regs_status.added});
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        read_expect(16'h00F0 + 16'(4 * ptype), cal_record_word(ptype));
      end
    end
    @(negedge clk);
    cal_regs_status.busy = 1'b1;
    read_expect(16'h00E4, cal_status_word(1'b1, 1'b0));
    @(negedge clk);
    cal_regs_status.busy = 1'b0;
    cal_regs_status.clear_busy = 1'b1;
    read_expect(16'h00E4, cal_status_word(1'b0, 1'b1));
    @(negedge clk);
    cal_regs_status.clear_busy = 1'b0;

    // a write of any value to CAL_SAMPLES clears both counts, once
    @(negedge clk);
    cal_regs_status.added   = 16'hFFFF;
    cal_regs_status.dropped = 16'h1234;
    read_expect(16'h00E8, 32'h1234_FFFF);
    write_ok(16'h00E8, 32'h0);
    check(last_waits == 0, "CAL_SAMPLES write with wait states");
    read_expect(16'h00E8, 32'h0);
    check(cal_samples_clears == 1, "CAL_SAMPLES write did not clear once");
    @(negedge clk);
    cal_regs_status.added = 16'd7;
    write_ok(16'h00E8, $urandom());
    read_expect(16'h00E8, 32'h0);
    check(cal_samples_clears == 2, "second CAL_SAMPLES write did not clear once");

    // the SHADOW LLR_CFG of every page type
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      check(
          regs_cal_shadow_soft_cfg[ptype] == {llr_cfg_model[ptype][1:0], llr_cfg_model[ptype][15:8]
            },
          $sformatf("shadow soft settings of page type %0d", ptype));
    end
    value = {16'h0, 8'($urandom()), 6'h0, 2'd3};
    write_ok(UGR_WIN_LLR_CFG + 16'd8, value);
    llr_cfg_model[2] = value;
    check(regs_cal_shadow_soft_cfg[2] == {2'd3, value[15:8]}, "shadow soft settings after a write");

    // histogram bins, wait states until the data returns
    foreach (hist_model[row, bin]) hist_model[row][bin] = $urandom();
    check_cal_bin(0, 0);
    check_cal_bin(0, CAL_BINS - 1);
    check_cal_bin(CAL_ROWS - 1, 0);
    check_cal_bin(CAL_ROWS - 1, CAL_BINS - 1);
    for (int round = 0; round < 40; round++) begin
      check_cal_bin($urandom_range(0, CAL_ROWS - 1), $urandom_range(0, CAL_BINS - 1));
    end

    // a zero mask starts nothing
    applies_before = cal_applies;
    clears_before  = cal_clears;
    write_ok(16'h00DC, 32'hFFFF_FFF0);
    write_ok(16'h00E0, 32'hFFFF_FFF0);
    read_expect(16'h00E4, cal_status_word(1'b0, 1'b0));
    check(cal_applies == applies_before && cal_clears == clears_before,
          "CAL_APPLY or CAL_CLEAR with a zero mask sent a request");

    // Apply: busy from the next access, whatever the delay of ugr_cal, and the exclusion while
    // it runs. Rows of the page types outside the mask are read meanwhile.
    for (int round = 0; round < 4; round++) begin
      logic [NUM_PTYPES-1:0] mask = (round == 0) ? 4'b0101 : (round == 1) ? 4'b1111 :
          4'($urandom_range(
          1, 15
      ));
      int unsigned compiles_before = compiles;
      int other = -1;
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) if (!mask[ptype]) other = ptype;
      cal_busy_delay = (round % 2 == 0) ? 4 : 1;
      applies_before = cal_applies;
      write_ok(16'h00DC, {28'($urandom()), mask});
      check(last_waits == 0, "CAL_APPLY write with wait states");
      read(16'h00E4, rdata);
      check(rdata[0] == 1'b1, $sformatf("CAL_STATUS.busy not set after CAL_APPLY: %h", rdata));
      check(cal_applies == applies_before + 1 && cal_last_apply_mask == mask,
            "CAL_APPLY did not send its mask once");
      write_refused(16'h00DC, 32'h1);
      write_refused(16'h00E0, 32'h1);
      write_refused(UGR_REG_COMMIT, 32'h1);
      write_refused(llr_addr(other < 0 ? 0 : other, 2, 0), 32'h0101_0101);
      write_refused(UGR_WIN_LLR_CFG + 16'd4, 32'h0000_2202);
      write_refused(16'h1510 + 16'd4, 32'h4321);
      write_ok(UGR_REG_COMMIT, 32'h0);
      read(UGR_REG_COMMIT_STATUS, status);
      check(status[0] == 1'b0 && compiles == compiles_before, "commit started during an apply");
      write_retry(1, 3, $urandom());
      write_ok(16'h00D4, 32'd55);
      if (other >= 0) begin
        for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
          read_expect(llr_addr(other, bucket, bucket % 2), llr_word(other, bucket, bucket % 2));
        end
      end
      read_expect(UGR_WIN_LLR_CFG + 16'd4, llr_cfg_model[1]);
      read_expect(16'h1510 + 16'd4, prior_model[1]);
      check_cal_bin(5, 9);
      cal_wait_idle();
      read_expect(16'h00E4, cal_status_word(1'b0, 1'b0));
      check_shadow();
    end
    check(cal_rows != 0, "no calibration row was written");
    write_llr(3, 7, 1, $urandom());
    write_ok(UGR_WIN_LLR_CFG + 16'd12, {16'h0, 8'h21, 6'h0, 2'd2});
    llr_cfg_model[3] = {16'h0, 8'h21, 6'h0, 2'd2};
    write_prior(3, $urandom());

    // Clear: clear_busy from the next access, a second clear and an apply refused, LLR shadow
    // writes accepted. The records of the cleared page types read zero after it.
    for (int round = 0; round < 2; round++) begin
      logic [NUM_PTYPES-1:0] mask = (round == 0) ? 4'b0110 : 4'b1001;
      cal_busy_delay = (round == 0) ? 4 : 1;
      foreach (cal_regs_record[ptype]) cal_regs_record[ptype] = '{1'b1, 2'(ptype), 8'($urandom())};
      clears_before = cal_clears;
      write_ok(16'h00E0, {28'h0, mask});
      read(16'h00E4, rdata);
      check(rdata[1:0] == 2'b10, $sformatf("CAL_STATUS after CAL_CLEAR: %h", rdata));
      check(cal_clears == clears_before + 1 && cal_last_clear_mask == mask,
            "CAL_CLEAR did not send its mask once");
      write_refused(16'h00E0, 32'hF);
      write_refused(16'h00DC, 32'h1);
      write_llr(0, 1, 0, $urandom());
      cal_wait_idle();
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        read_expect(16'h00F0 + 16'(4 * ptype), mask[ptype] ? 32'h0 : cal_record_word(ptype));
      end
    end
    check_shadow();

    // an apply is refused while a commit copies, a clear is not
    pending_snapshot = take_snapshot();
    compile_cycles   = 400;
    write_ok(UGR_REG_COMMIT, 32'h1);
    write_refused(16'h00DC, 32'h2);
    cal_busy_delay = 1;
    write_ok(16'h00E0, 32'h2);
    wait_commit(status);
    read(UGR_REG_EPOCH, rdata);
    slot_model[int'(rdata[17:16])] = pending_snapshot;
    compile_cycles = 150;
    cal_wait_idle();
    write_ok(16'h00DC, 32'h2);
    cal_wait_idle();

    // a commit waiting for its draining epoch does not block an apply
    @(negedge clk);
    admit_at = cycle_count + 2;
    cycles(4);
    commit_ok(slot);
    pending_snapshot = take_snapshot();
    write_ok(UGR_REG_COMMIT, 32'h1);
    do read(UGR_REG_COMMIT_STATUS, status); while (!status[UGR_COMMIT_STATUS_WAITING_LSB]);
    applies_before = cal_applies;
    write_ok(16'h00DC, 32'h8);
    read(16'h00E4, rdata);
    check(rdata[0] && cal_applies == applies_before + 1,
          "CAL_APPLY not taken while a commit waits");
    cal_wait_idle();
    @(negedge clk);
    release_at = cycle_count + 1;
    wait_commit(status);
    read(UGR_REG_EPOCH, rdata);
    slot = int'(rdata[17:16]);
    slot_model[slot] = pending_snapshot;
    check_shadow();
    check_slot(slot);
  endtask

  function automatic logic [15:0] stat_addr(input int die, input int counter);
    if (counter == 16) return 16'h2200 + 16'(die * 4);
    return 16'h2000 + 16'(die * 'h40 + counter * 4);
  endfunction

  // apb manager
  int unsigned last_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    last_waits  = 0;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
      last_waits++;
      if (last_waits > WAIT_LIMIT) $fatal(1, "ugr_regs_tb FAIL: apb access to %h hangs", addr);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    check(!slverr, $sformatf("write %h got PSLVERR", addr));
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    check(slverr, $sformatf("write %h was not refused", addr));
    check(last_waits == 0, $sformatf("refused write %h took %0d wait states", addr, last_waits));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    check(!slverr, $sformatf("read %h got PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    read(addr, rdata);
    check(rdata == expected, $sformatf("read %h = %h, expected %h", addr, rdata, expected));
  endtask

  task automatic read_refused(input logic [15:0] addr);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    check(slverr, $sformatf("read %h was not refused", addr));
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // shadow model
  logic [31:0] retry_model[NUM_PTYPES][RETRY_ROWS_MAX];
  logic [LLR_W-1:0] llr_model[NUM_PTYPES][NUM_BUCKETS][NUM_REGIONS];
  logic [31:0] retry_cfg_model[NUM_PTYPES];
  logic [31:0] llr_cfg_model[NUM_PTYPES];
  logic [31:0] prior_model[NUM_PTYPES];

  typedef struct {
    logic [31:0] retry[NUM_PTYPES][RETRY_ROWS_MAX];
    logic [LLR_W-1:0] llr[NUM_PTYPES][NUM_BUCKETS][NUM_REGIONS];
    logic [31:0] retry_cfg[NUM_PTYPES];
    logic [31:0] llr_cfg[NUM_PTYPES];
    logic [31:0] prior[NUM_PTYPES];
  } snapshot_t;

  snapshot_t slot_model[NUM_SLOTS];
  snapshot_t pending_snapshot;

  function automatic logic [15:0] retry_addr(input int ptype, input int row);
    return UGR_WIN_RETRY + 16'(ptype * UGR_WIN_RETRY_PTYPE_STRIDE + row * UGR_WIN_RETRY_ROW_STRIDE);
  endfunction

  function automatic logic [15:0] llr_addr(input int ptype, input int bucket, input int half);
    return UGR_WIN_LLR + 16'(ptype * UGR_WIN_LLR_PTYPE_STRIDE + bucket * UGR_WIN_LLR_BUCKET_STRIDE
                             + half * 4);
  endfunction

  function automatic logic [31:0] llr_word(input int ptype, input int bucket, input int half);
    logic [31:0] word = '0;
    for (int region = 0; region < 4; region++) begin
      word[region*8+:LLR_W] = llr_model[ptype][bucket][half*4+region];
    end
    return word;
  endfunction

  task automatic reset_model();
    foreach (retry_model[ptype, row]) retry_model[ptype][row] = '0;
    foreach (llr_model[ptype, bucket, region]) llr_model[ptype][bucket][region] = '0;
    foreach (retry_cfg_model[ptype]) retry_cfg_model[ptype] = '0;
    foreach (llr_cfg_model[ptype]) llr_cfg_model[ptype] = 32'h1;
    foreach (prior_model[ptype]) prior_model[ptype] = '0;
  endtask

  task automatic write_retry(input int ptype, input int row, input logic [31:0] value);
    write_ok(retry_addr(ptype, row), value);
    retry_model[ptype][row] = value;
  endtask

  task automatic write_llr(input int ptype, input int bucket, input int half,
                           input logic [31:0] value);
    write_ok(llr_addr(ptype, bucket, half), value);
    for (int region = 0; region < 4; region++) begin
      llr_model[ptype][bucket][half*4+region] = value[region*8+:LLR_W];
    end
  endtask

  task automatic fill_shadow(input int entries);
    for (int index = 0; index < entries; index++) begin
      int ptype = $urandom_range(0, NUM_PTYPES - 1);
      write_retry(ptype, $urandom_range(0, RETRY_ROWS_MAX - 1), $urandom());
      write_llr(ptype, $urandom_range(0, NUM_BUCKETS - 1), $urandom_range(0, 1), $urandom());
    end
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      logic [31:0] retry_cfg = {
        8'h0,
        8'($urandom()),
        4'($urandom()),
        4'($urandom()),
        2'b0,
        6'($urandom_range(0, RETRY_ROWS_MAX))
      };
      logic [31:0] llr_cfg = {16'h0, 8'($urandom()), 6'h0, 2'($urandom_range(1, 3))};
      write_ok(UGR_WIN_RETRY_CFG + 16'(4 * ptype), retry_cfg);
      write_ok(UGR_WIN_LLR_CFG + 16'(4 * ptype), llr_cfg);
      retry_cfg_model[ptype] = retry_cfg;
      llr_cfg_model[ptype]   = llr_cfg;
      write_prior(ptype, $urandom());
    end
  endtask

  // LLR_PRIOR keeps A[1] to A[4] in bits [15:0]
  task automatic write_prior(input int ptype, input logic [31:0] value);
    write_ok(16'h1510 + 16'(4 * ptype), value);
    prior_model[ptype] = value & 32'hFFFF;
  endtask

  task automatic check_shadow();
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      for (int row = 0; row < RETRY_ROWS_MAX; row++) begin
        read_expect(retry_addr(ptype, row), retry_model[ptype][row]);
      end
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        for (int half = 0; half < 2; half++) begin
          read_expect(llr_addr(ptype, bucket, half), llr_word(ptype, bucket, half));
        end
      end
      read_expect(UGR_WIN_RETRY_CFG + 16'(4 * ptype), retry_cfg_model[ptype]);
      read_expect(UGR_WIN_LLR_CFG + 16'(4 * ptype), llr_cfg_model[ptype]);
      read_expect(16'h1510 + 16'(4 * ptype), prior_model[ptype]);
      check(last_waits == 0, "LLR_PRIOR read with wait states");
    end
  endtask

  function automatic snapshot_t take_snapshot();
    snapshot_t snap;
    snap.retry = retry_model;
    snap.llr = llr_model;
    snap.retry_cfg = retry_cfg_model;
    snap.llr_cfg = llr_cfg_model;
    snap.prior = prior_model;
    return snap;
  endfunction

  // slot contents through the ugr_seq and ugr_llr read ports
  logic [PRIOR_W-1:0] prior_held;
  llr_row_t row_held;

  task automatic check_slot(input int slot);
    @(negedge clk);
    prior_held = regs_llr_prior;
    row_held   = regs_llr_table_row;
    for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
      check(regs_seq_retry_rows[slot][ptype] == slot_model[slot].retry_cfg[ptype][5:0], $sformatf(
            "slot %0d ptype %0d row count", slot, ptype));
      check(
          regs_track_est_cfg[slot][ptype] == {slot_model[slot].retry_cfg[ptype][11:8],
            slot_model[slot].retry_cfg[ptype][15:12], slot_model[slot].retry_cfg[ptype][23:16]},
          $sformatf("slot %0d ptype %0d estimator settings", slot, ptype));
      check(
          regs_seq_soft_cfg[slot][ptype] == {
            slot_model[slot].llr_cfg[ptype][1:0], slot_model[slot].llr_cfg[ptype][15:8]},
          $sformatf("slot %0d ptype %0d soft settings", slot, ptype));
      for (int row = 0; row < RETRY_ROWS_MAX; row++) begin
        @(negedge clk);
        seq_regs_retry_valid = 1'b1;
        seq_regs_retry_req   = '{slot: slot_t'(slot), ptype: 2'(ptype), row: 5'(row)};
        @(negedge clk);
        seq_regs_retry_valid = 1'b0;
        seq_regs_retry_req   = '0;
        @(negedge clk);
        check(regs_seq_retry_offsets == slot_model[slot].retry[ptype][row], $sformatf(
              "slot %0d retry %0d/%0d = %h, expected %h",
              slot,
              ptype,
              row,
              regs_seq_retry_offsets,
              slot_model[slot].retry[ptype][row]
              ));
      end
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        llr_row_t expected;
        int prior = bucket % PRIORS;
        logic [3:0] prior_expected = slot_model[slot].prior[ptype][4*prior+:4];
        for (int region = 0; region < NUM_REGIONS; region++) begin
          expected[region] = slot_model[slot].llr[ptype][bucket][region];
        end
        @(negedge clk);
        llr_regs_table_valid = 1'b1;
        llr_regs_table_req = '{
            slot: slot_t'(slot),
            ptype: 2'(ptype),
            bucket: 3'(bucket),
            assist: '{valid: 1'($urandom), slot: 2'($urandom), prior: 2'(prior)}
        };
        @(negedge clk);
        llr_regs_table_valid = 1'b0;
        check(regs_llr_prior == prior_held && regs_llr_table_row == row_held,
              "llr row or prior changed before the read latency");
        @(negedge clk);
        check(regs_llr_table_row == expected, $sformatf(
              "slot %0d llr %0d/%0d = %h, expected %h",
              slot,
              ptype,
              bucket,
              regs_llr_table_row,
              expected
              ));
        check(regs_llr_prior == prior_expected, $sformatf(
              "slot %0d prior A[%0d] of ptype %0d = %0d, expected %0d",
              slot,
              prior + 1,
              ptype,
              regs_llr_prior,
              prior_expected
              ));
        prior_held = regs_llr_prior;
        row_held   = regs_llr_table_row;
      end
    end
  endtask

  // live jobs, kept per epoch number
  int unsigned live_by_epoch[int unsigned];
  int unsigned job_epoch[$];
  slot_t job_slot[$];
  bit traffic = 1'b0;
  bit release_all = 1'b0;
  int unsigned admit_percent = 30;
  int unsigned finish_percent = 20;
  int unsigned hold_epoch = 32'hFFFF_FFFF;
  int unsigned swaps_seen = 0;
  int unsigned epoch_seen = 0;
  int unsigned drain_seen = 32'hFFFF_FFFF;

  int unsigned admit_at = 0;
  int unsigned release_at = 0;

  always @(negedge clk) begin
    intake_regs_admit_valid = 1'b0;
    out_regs_live_dec_valid = 1'b0;
    if (rst_n && (cycle_count == release_at) && (job_epoch.size() != 0)) begin
      out_regs_live_dec_valid = 1'b1;
      out_regs_live_dec_slot  = job_slot[0];
      live_by_epoch[job_epoch[0]]--;
      job_epoch.delete(0);
      job_slot.delete(0);
    end
    if (rst_n && (cycle_count == admit_at)) begin
      intake_regs_admit_valid = 1'b1;
      intake_regs_admit_slot  = regs_epoch_active.slot;
      job_epoch.push_back(32'(regs_epoch_active.number));
      job_slot.push_back(regs_epoch_active.slot);
      if (!live_by_epoch.exists(32'(regs_epoch_active.number))) begin
        live_by_epoch[32'(regs_epoch_active.number)] = 0;
      end
      live_by_epoch[32'(regs_epoch_active.number)]++;
    end else if (rst_n && release_all && (job_epoch.size() != 0)) begin
      out_regs_live_dec_valid = 1'b1;
      out_regs_live_dec_slot  = job_slot[0];
      live_by_epoch[job_epoch[0]]--;
      job_epoch.delete(0);
      job_slot.delete(0);
    end else if (rst_n && traffic) begin
      if (regs_epoch_valid && (job_epoch.size() < NUM_TAGS) && ($urandom_range(
              0, 99
          ) < admit_percent)) begin
        intake_regs_admit_valid = 1'b1;
        intake_regs_admit_slot  = regs_epoch_active.slot;
        job_epoch.push_back(32'(regs_epoch_active.number));
        job_slot.push_back(regs_epoch_active.slot);
        if (!live_by_epoch.exists(32'(regs_epoch_active.number))) begin
          live_by_epoch[32'(regs_epoch_active.number)] = 0;
        end
        live_by_epoch[32'(regs_epoch_active.number)]++;
      end
      if (job_epoch.size() != 0 && ($urandom_range(0, 99) < finish_percent)) begin
        automatic int pick = $urandom_range(0, job_epoch.size() - 1);
        if (job_epoch[pick] != hold_epoch) begin
          out_regs_live_dec_valid = 1'b1;
          out_regs_live_dec_slot  = job_slot[pick];
          live_by_epoch[job_epoch[pick]]--;
          job_epoch.delete(pick);
          job_slot.delete(pick);
        end
      end
    end
  end

  // The swap rule: the epoch moves only once the draining epoch has no live job, counting
  // completions queued before the edge of the swap.
  always @(posedge clk) begin
    if (rst_n && regs_epoch_valid && (32'(regs_epoch_active.number) != epoch_seen)) begin
      swaps_seen++;
      check(32'(regs_epoch_active.number) == ((epoch_seen + 1) % 65536),
            "epoch did not step by one");
      if (drain_seen != 32'hFFFF_FFFF && live_by_epoch.exists(drain_seen)) begin
        check(live_by_epoch[drain_seen] == 0, $sformatf(
              "swap to epoch %0d while epoch %0d had %0d live jobs",
              regs_epoch_active.number,
              drain_seen,
              live_by_epoch[drain_seen]
              ));
      end
      drain_seen = epoch_seen;
      epoch_seen = 32'(regs_epoch_active.number);
    end
  end

  task automatic wait_commit(output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      read(UGR_REG_COMMIT_STATUS, status);
      polls++;
      if (polls > WAIT_LIMIT) begin
        $fatal(1, "ugr_regs_tb FAIL: commit never ends, status %h, epoch %0d, %0d jobs", status,
               epoch_seen, job_epoch.size());
      end
    end while (status[UGR_COMMIT_STATUS_BUSY_LSB]);
  endtask

  function automatic bit retired_expected(input logic [15:0] epoch_number,
                                          input logic [15:0] active);
    logic [15:0] distance = active - epoch_number;
    if (distance == 0 || distance[15]) return 1'b0;
    if (live_by_epoch.exists(32'(epoch_number)) && live_by_epoch[32'(epoch_number)] != 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_retired(input logic [15:0] active);
    logic [15:0] probes[6];
    probes = '{
        active,
        active - 16'd1,
        active - 16'd2,
        active + 16'd1,
        active - 16'd32767,
        active - 16'd32768
    };
    foreach (probes[index]) begin
      write_ok(UGR_REG_RETIRED, {16'h0, probes[index]});
      read_expect(UGR_REG_RETIRED, {15'h0, retired_expected(probes[index], active), probes[index]});
    end
  endtask

  // successful commit: shadow snapshot lands in the new active slot
  task automatic commit_ok(output int new_slot);
    logic [31:0] status;
    logic [31:0] epoch_before;
    logic [31:0] epoch_after;
    read(UGR_REG_EPOCH, epoch_before);
    pending_snapshot = take_snapshot();
    compile_result   = CODE_ERR_NONE;
    write_ok(UGR_REG_COMMIT, 32'h1);
    wait_commit(status);
    check(!status[UGR_COMMIT_STATUS_ERROR_LSB], "commit reported an error");
    read(UGR_REG_EPOCH, epoch_after);
    check(epoch_after[15:0] == epoch_before[15:0] + 16'd1, "commit did not step the epoch");
    check(epoch_after[UGR_EPOCH_VALID_LSB], "epoch not valid after a commit");
    check(epoch_after[17:16] != epoch_before[17:16] || !epoch_before[UGR_EPOCH_VALID_LSB],
          "commit kept the active slot");
    check(32'(epoch_after[17:16]) < NUM_SLOTS, "active slot out of range");
    check(compile_slot == epoch_after[17:16], "compile went to another slot than the new active");
    new_slot = int'(epoch_after[17:16]);
    slot_model[new_slot] = pending_snapshot;
  endtask

  // STRIPE_STATUS as the interface chapter places its fields
  function automatic logic [31:0] stripe_word(input stripe_status_t status);
    logic [31:0] word = '0;
    word[1:0]   = status.state;
    word[2]     = status.target;
    word[7:4]   = status.generation;
    word[12:8]  = status.expected;
    word[17:13] = status.accumulated;
    word[22:18] = status.failed;
    word[29:23] = status.live;
    return word;
  endfunction

  task automatic stripe_open_refused(input int slot, input logic [31:0] value, input string why);
    int unsigned opens_before = xor_opens;
    write_refused(16'h00A0 + 16'(4 * slot), value);
    check(xor_opens == opens_before, $sformatf("refused STRIPE_OPEN (%s) opened the slot", why));
  endtask

  task automatic check_stripe_reads(input int slot);
    read_expect(16'h00A0 + 16'(4 * slot), {28'h0, xor_model[slot].generation});
    check(last_waits == 0, "STRIPE_OPEN read with wait states");
    read_expect(16'h00B0 + 16'(4 * slot), stripe_word(xor_model[slot]));
    check(last_waits == 0, "STRIPE_STATUS read with wait states");
  endtask

  // A STRIPE_OPEN write of N = 2 with a request presented at port 1 in chosen cycles: when[2] two
  // cycles before the access cycle, when[1] the cycle before it, when[0] the access cycle itself.
  task automatic open_presented(input int slot, input stripe_t stripe, input logic [2:0] when,
                                input bit refused, input string why);
    int unsigned opens_before = xor_opens;
    @(negedge clk);
    present_stripe[1] = stripe;
    present_valid[1]  = when[2];
    @(negedge clk);
    present_valid[1] = when[1];
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = 16'h00A0 + 16'(4 * slot);
    apb_pwdata = 32'd2;
    @(negedge clk);
    present_valid[1] = when[0];
    apb_penable = 1'b1;
    #1;
    check(apb_pready, $sformatf("STRIPE_OPEN write with wait states (%s)", why));
    check(apb_pslverr == refused, $sformatf(
          "STRIPE_OPEN PSLVERR %b, expected %b (%s)", apb_pslverr, refused, why));
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);
    present_valid[1] = 1'b0;
    check(xor_opens == opens_before + (refused ? 0 : 1), $sformatf(
          "STRIPE_OPEN opened %0d times (%s)", xor_opens - opens_before, why));
  endtask

  function automatic stripe_t stripe_of(input stripe_role_e role, input int slot,
                                        input int generation);
    return '{role: role, slot: stripe_slot_t'(slot), generation: STRIPE_GEN_W'(generation)};
  endfunction

  task automatic test_stripe_held();
    stripe_role_e roles[3] = '{ROLE_MEMBER, ROLE_PARITY, ROLE_TARGET};

    // every slot free, at generation 0
    @(negedge clk);
    xor_reset();
    present_valid = '0;

    // slot 0 opens generation 1 next
    open_presented(0, stripe_of(ROLE_MEMBER, 0, 1), 3'b110, 1'b1,
                   "member of 1 presented two cycles before and in the cycle before");
    read_expect(16'h00B0, 32'h0);
    open_presented(0, stripe_of(ROLE_MEMBER, 0, 1), 3'b011, 1'b1,
                   "member of 1 presented in the cycle before and in the access cycle");
    read_expect(16'h00A0, 32'h0);
    foreach (roles[index]) begin
      open_presented(0, stripe_of(roles[index], 0, 1), 3'b010, 1'b1, $sformatf(
                     "role %s of 1 presented in the cycle before", roles[index].name()));
    end
    read_expect(16'h00B0, 32'h0);
    open_presented(0, stripe_of(ROLE_MEMBER, 0, 1), 3'b100, 1'b0,
                   "member of 1 presented two cycles before only");
    read_expect(16'h00A0, 32'd1);
    read_expect(16'h00B0, 32'h0000_0211);
    write_ok(16'h00C0, 32'b0001);

    // slot 0 at 1 opens 2 next
    open_presented(0, stripe_of(ROLE_TARGET, 0, 2), 3'b001, 1'b0,
                   "target of 2 presented in the access cycle only");
    read_expect(16'h00A0, 32'd2);
    write_ok(16'h00C0, 32'b0001);
    open_presented(0, stripe_of(ROLE_MEMBER, 0, 2), 3'b111, 1'b0,
                   "member of the present generation 2");
    read_expect(16'h00A0, 32'd3);
    write_ok(16'h00C0, 32'b0001);
    open_presented(0, stripe_of(ROLE_PARITY, 0, 5), 3'b111, 1'b0,
                   "parity of 5, two openings ahead");
    read_expect(16'h00A0, 32'd4);
    write_ok(16'h00C0, 32'b0001);
    open_presented(0, stripe_of(ROLE_NONE, 0, 5), 3'b111, 1'b0, "role NONE of 5");
    read_expect(16'h00A0, 32'd5);
    write_ok(16'h00C0, 32'b0001);

    // a request for the next opening of slot 1 refuses slot 1 only
    open_presented(0, stripe_of(ROLE_MEMBER, 1, 1), 3'b111, 1'b0, "member of slot 1");
    read_expect(16'h00A0, 32'd6);
    open_presented(1, stripe_of(ROLE_MEMBER, 1, 1), 3'b111, 1'b1,
                   "member of slot 1 for its next opening");
    read_expect(16'h00A4, 32'd0);
    write_ok(16'h00C0, 32'b0001);

    // A target and a member of opening 0 of slot 2 wait at their ports while the slot is opened
    // and closed 15 times. The 16th open would give 0 again and is refused, until they go.
    @(negedge clk);
    present_stripe[2] = stripe_of(ROLE_TARGET, 2, 0);
    present_stripe[3] = stripe_of(ROLE_MEMBER, 2, 0);
    present_valid[2]  = 1'b1;
    present_valid[3]  = 1'b1;
    for (int opening = 1; opening <= 15; opening++) begin
      write_ok(16'h00A8, 32'd3);
      read_expect(16'h00A8, 32'(opening));
      write_ok(16'h00C0, 32'b0100);
    end
    stripe_open_refused(2, 32'd3, "requests of opening 0 held through 15 openings");
    read_expect(16'h00B0 + 16'd8, 32'h0000_03F0);
    @(negedge clk);
    present_valid[2] = 1'b0;
    stripe_open_refused(2, 32'd3, "member of opening 0 still held");
    @(negedge clk);
    present_valid[3] = 1'b0;
    write_ok(16'h00A8, 32'd3);
    read_expect(16'h00A8, 32'd0);
    read_expect(16'h00B0 + 16'd8, 32'h0000_0301);
    write_ok(16'h00C0, 32'b0100);
  endtask

  task automatic test_stripes();
    int unsigned expected_gen[STRIPES];
    int unsigned count[STRIPES];
    logic [31:0] status;
    logic [31:0] rdata;

    // reset values
    for (int slot = 0; slot < STRIPES; slot++) begin
      read_expect(16'h00A0 + 16'(4 * slot), 32'h0);
      read_expect(16'h00B0 + 16'(4 * slot), 32'h0);
      expected_gen[slot] = 0;
    end
    read_expect(16'h00C0, 32'h0);

    // every slot opens with its own N, the bits above [4:0] ignored
    for (int slot = 0; slot < STRIPES; slot++) begin
      int unsigned opens_before = xor_opens;
      count[slot] = (slot == 3) ? 31 : $urandom_range(1, 30);
      write_ok(16'h00A0 + 16'(4 * slot), {27'($urandom), 5'(count[slot])});
      check(last_waits == 0, "STRIPE_OPEN write with wait states");
      check(xor_opens == opens_before + 1, "STRIPE_OPEN write did not open once");
      check(xor_last_open.slot == 2'(slot) && 32'(xor_last_open.expected) == count[slot], $sformatf(
            "open of slot %0d sent slot %0d N %0d", slot, xor_last_open.slot, xor_last_open.expected
            ));
      expected_gen[slot]++;
      read_expect(16'h00A0 + 16'(4 * slot), 32'(expected_gen[slot]));
      read_expect(16'h00B0 + 16'(4 * slot), 32'(count[slot] << 8 | expected_gen[slot] << 4 | 1));
    end

    // refusals: open, ready or broken slots, live jobs on a free slot, N = 0
    stripe_open_refused(1, 32'd4, "slot open");
    write_ok(16'h00C0, 32'b0101);
    check(xor_last_close == 4'b0101, "STRIPE_CLOSE mask");
    read_expect(16'h00B0, 32'(count[0] << 8 | expected_gen[0] << 4));
    read_expect(16'h00B0 + 16'd8, 32'(count[2] << 8 | expected_gen[2] << 4));
    read_expect(16'h00B0 + 16'd4, 32'(count[1] << 8 | expected_gen[1] << 4 | 1));
    stripe_open_refused(0, 32'd0, "N = 0");
    stripe_open_refused(0, 32'hFFFF_FFE0, "N = 0 with upper bits set");
    @(negedge clk);
    xor_model[0].live = 7'd1;
    stripe_open_refused(0, 32'd2, "live count 1");
    @(negedge clk);
    xor_model[0].live = 7'd64;
    stripe_open_refused(0, 32'd2, "live count 64");
    @(negedge clk);
    xor_model[0].live = '0;
    xor_model[0].binding = 1'b1;
    stripe_open_refused(0, 32'd2, "bind in the access cycle");
    @(negedge clk);
    xor_model[0].binding = 1'b0;
    xor_model[2].state   = STRIPE_READY;
    stripe_open_refused(2, 32'd2, "slot ready");
    @(negedge clk);
    xor_model[2].state = STRIPE_BROKEN;
    stripe_open_refused(2, 32'd2, "slot broken");
    read_expect(16'h00B0 + 16'd8, 32'(count[2] << 8 | expected_gen[2] << 4 | 3));
    write_ok(16'h00C0, 32'b0100);
    write_refused(16'h00B0, 32'h1);
    write_refused(16'h00BC, 32'h0);

    // reopen after the close, then a close of every slot at once
    write_ok(16'h00A0, 32'd9);
    expected_gen[0]++;
    read_expect(16'h00A0, 32'(expected_gen[0]));
    read_expect(16'h00B0, 32'(9 << 8 | expected_gen[0] << 4 | 1));
    write_ok(16'h00C0, 32'hFFFF_FFFF);
    check(xor_last_close == 4'b1111, "STRIPE_CLOSE of every slot");
    write_ok(16'h00C0, 32'h0);
    check(xor_last_close == 4'b1111, "STRIPE_CLOSE of no slot sent a pulse");

    // the generation wraps after 16 openings
    for (int round = 0; round < 16; round++) begin
      write_ok(16'h00A0 + 16'd12, 32'd1);
      expected_gen[3] = (expected_gen[3] + 1) % 16;
      read_expect(16'h00A0 + 16'd12, 32'(expected_gen[3]));
      write_ok(16'h00C0, 32'b1000);
    end

    // every field of STRIPE_STATUS in its place
    for (int round = 0; round < 24; round++) begin
      int slot = $urandom_range(0, STRIPES - 1);
      logic [63:0] random_status = {$urandom(), $urandom()};
      @(negedge clk);
      xor_model[slot] = random_status[$bits(stripe_status_t)-1:0];
      check_stripe_reads(slot);
    end
    @(negedge clk);
    xor_reset();

    // STRIPE_OPEN is no shadow and is taken while a commit copies
    pending_snapshot = take_snapshot();
    compile_cycles   = 400;
    write_ok(UGR_REG_COMMIT, 32'h1);
    write_ok(16'h00A0 + 16'd4, 32'd3);
    check(xor_model[1].state == STRIPE_OPEN, "STRIPE_OPEN refused during a commit copy");
    wait_commit(status);
    read(UGR_REG_EPOCH, rdata);
    slot_model[int'(rdata[17:16])] = pending_snapshot;
    compile_cycles = 150;
    write_ok(16'h00C0, 32'b0010);
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] status;
    bit slverr;
    int slot;
    int slots_seen[NUM_SLOTS];

    reset_model();
    xor_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // held until the post-reset walk ends
    apb(1'b0, UGR_REG_STATUS, '0, rdata, slverr);
    check(last_waits >= CODE_INIT_CYCLES - 5, $sformatf("first access took %0d waits", last_waits));
    check(rdata == 32'h1, $sformatf("STATUS after init %h", rdata));

    // reset values and zero wait states
    read_expect(UGR_REG_ID, UGR_ID_VALUE);
    check(last_waits == 0, "register read with wait states");
    read_expect(UGR_REG_EPOCH, 32'h0);
    read_expect(UGR_REG_COMMIT_STATUS, 32'h0);
    read_expect(UGR_REG_DRAIN, 32'h0);
    read_expect(UGR_REG_ERASED_THRESH, 32'd256);
    read_expect(UGR_REG_CHAN_STATUS, 32'h0808_0808);
    read_expect(UGR_REG_IRQ_STATUS, 32'h0);
    read_expect(UGR_REG_COMMIT, 32'h0);
    read_expect(UGR_REG_CHAN_ENABLE, 32'h0);
    check(!irq, "irq after reset");
    check_shadow();

    // read/write registers
    begin
      automatic
      logic [15:0]
      addrs[9] = '{
          UGR_REG_DATA_BASE_LO,
          UGR_REG_DATA_BASE_HI,
          UGR_REG_META_BASE_LO,
          UGR_REG_META_BASE_HI,
          UGR_REG_SENSE_TIMEOUT,
          UGR_REG_CANCEL_TIMEOUT,
          UGR_REG_ERASED_THRESH,
          UGR_REG_HIST_CFG,
          UGR_REG_IRQ_ENABLE
      };
      automatic
      logic [31:0]
      masks[9] = '{
          32'hFFFF_FFFF,
          32'hFF,
          32'hFFFF_FFFF,
          32'hFF,
          32'hFFFF,
          32'hFFFF,
          32'hFFFF,
          32'hF,
          32'h3FF
      };
      logic [31:0] values[9];
      foreach (addrs[index]) begin
        values[index] = $urandom() & ~32'(1 << UGR_HIST_CFG_CLEAR_LSB);
        write_ok(addrs[index], values[index]);
        check(last_waits == 0, "register write with wait states");
      end
      foreach (addrs[index]) read_expect(addrs[index], values[index] & masks[index]);
      check(regs_out_data_base == {values[1][7:0], values[0][31:12], 12'h0}, "data base output");
      check(regs_out_meta_base == {values[3][7:0], values[2][31:5], 5'h0}, "meta base output");
      check(regs_seq_sense_timeout == values[4][15:0], "sense timeout output");
      check(regs_seq_cancel_timeout == values[5][15:0], "cancel timeout output");
      check(regs_llr_erased_thresh == values[6][15:0], "erased threshold output");
      check(regs_track_group_shift == values[7][3:0], "history group output");
      write_ok(UGR_REG_IRQ_ENABLE, 32'h0);
    end

    // refused accesses
    begin
      automatic
      logic [15:0]
      unmapped[16] = '{
          16'h0008,
          16'h0024,
          16'h009C,
          16'h00C4,
          16'h00EC,
          16'h0100,
          16'h2FFC,
          16'h3800,
          16'h1210,
          16'h1520,
          16'h1610,
          16'h2220,
          16'h2400,
          16'h8000 + 16'd20 * 16'h400,
          16'h8000 + 16'd149 * 4,
          16'hFFFC
      };
      automatic
      logic [15:0]
      read_only[10] = '{
          UGR_REG_ID,
          UGR_REG_STATUS,
          UGR_REG_COMMIT_STATUS,
          UGR_REG_EPOCH,
          UGR_REG_DRAIN,
          UGR_REG_CHAN_STATUS,
          16'h00B0,
          16'h00B4,
          16'h00B8,
          16'h00BC
      };
      foreach (unmapped[index]) begin
        read_refused(unmapped[index]);
        write_refused(unmapped[index], $urandom());
      end
      foreach (read_only[index]) write_refused(read_only[index], '1);
      read_expect(UGR_REG_ID, UGR_ID_VALUE);
      read_expect(UGR_REG_EPOCH, 32'h0);
      write_refused(UGR_WIN_RETRY_CFG, 32'd33);
      write_refused(UGR_WIN_LLR_CFG + 16'd4, 32'h0000_1200);
      read_expect(UGR_WIN_RETRY_CFG, 32'h0);
      read_expect(UGR_WIN_LLR_CFG + 16'd4, 32'h1);
      write_ok(UGR_WIN_RETRY_CFG, 32'd32);
      retry_cfg_model[0] = 32'd32;
      read_expect(UGR_WIN_RETRY_CFG, 32'd32);
    end

    // shadow tables
    fill_shadow(200);
    check_shadow();

    // code window and settings go to ugr_code
    begin
      automatic logic [31:0] value = $urandom();
      write_ok(16'h8000 + 16'd3 * 16'h400 + 16'd100 * 4, value);
      check(
          last_code_req.write && last_code_req.sel == CODE_SHADOW_MATRIX &&
                last_code_req.row == 3 && last_code_req.col == 100 && last_code_req.wdata == value,
          "code entry write request");
      read_expect(16'h8000 + 16'd3 * 16'h400 + 16'd100 * 4, value);
      write_ok(UGR_REG_CODE_DIM, 32'd18);
      check(last_code_req.sel == CODE_SHADOW_DIM, "CODE_DIM request");
      write_ok(UGR_REG_CODE_BF_THRESH, 32'h00AB_CDEF);
      check(last_code_req.sel == CODE_SHADOW_BF && last_code_req.bf_thresh,
            "CODE_BF_THRESH request");
      write_ok(UGR_REG_CODE_BF, 32'h10A);
      check(last_code_req.sel == CODE_SHADOW_BF && !last_code_req.bf_thresh, "CODE_BF request");
      write_ok(UGR_REG_CODE_MS, 32'h1_010A);
      check(last_code_req.sel == CODE_SHADOW_MS, "CODE_MS request");
      read_expect(UGR_REG_CODE_DIM, 32'd18);
      read_expect(UGR_REG_CODE_BF_THRESH, 32'h00AB_CDEF);
      read_expect(16'h8000 + 16'd19 * 16'h400 + 16'd148 * 4, 32'hC0DE_0000 ^ 32'({5'd19, 8'd148}));
    end

    // first commit, with refusals while it copies
    write_ok(UGR_REG_IRQ_ENABLE, 32'h1FF);
    pending_snapshot = take_snapshot();
    compile_cycles   = 600;
    write_ok(UGR_REG_COMMIT, 32'h1);
    read(UGR_REG_COMMIT_STATUS, status);
    check(status[2:0] == 3'b011, $sformatf("COMMIT_STATUS while copying %h", status));
    write_refused(retry_addr(1, 5), 32'hDEAD_BEEF);
    write_refused(llr_addr(2, 3, 1), 32'h0101_0101);
    write_refused(UGR_WIN_RETRY_CFG + 16'd8, 32'd3);
    write_refused(UGR_WIN_LLR_CFG, 32'd2);
    write_refused(16'h1510 + 16'd8, 32'h4321);
    read_expect(16'h1510 + 16'd8, prior_model[2]);
    check(last_waits == 0, "LLR_PRIOR read held in a copy");
    write_refused(UGR_REG_COMMIT, 32'h1);
    write_refused(UGR_REG_CODE_DIM, 32'd17);
    write_refused(16'h8000, 32'h1FF);
    write_ok(UGR_REG_COMMIT, 32'h0);
    cycles(300);
    read(UGR_REG_COMMIT_STATUS, status);
    check(status[2:0] == 3'b011, "copying ended before the compile");
    write_refused(retry_addr(0, 0), 32'h1);
    wait_commit(status);
    check(status == 32'h0, $sformatf("COMMIT_STATUS after the first commit %h", status));
    read(UGR_REG_EPOCH, rdata);
    check(rdata[15:0] == 16'd1 && rdata[UGR_EPOCH_VALID_LSB], "first commit makes epoch 1");
    slot = int'(rdata[17:16]);
    slot_model[slot] = pending_snapshot;
    read_expect(UGR_REG_STATUS, 32'h3);
    read_expect(UGR_REG_IRQ_STATUS, 32'h1);
    check(irq, "irq with COMMIT_DONE enabled");
    write_ok(UGR_REG_IRQ_STATUS, 32'h1);
    read_expect(UGR_REG_IRQ_STATUS, 32'h0);
    check(!irq, "irq after clear");
    check_shadow();
    check_slot(slot);
    compile_cycles = 150;

    // commits under traffic rotate the slots and follow the swap rule
    traffic = 1'b1;
    foreach (slots_seen[index]) slots_seen[index] = 0;
    for (int round = 0; round < 12; round++) begin
      fill_shadow(20);
      if (round % 3 == 1) begin
        // hold the oldest live epoch so that the commit waits for it
        hold_epoch = epoch_seen;
        pending_snapshot = take_snapshot();
        compile_result = CODE_ERR_NONE;
        write_ok(UGR_REG_COMMIT, 32'h1);
        cycles(400);
        hold_epoch = 32'hFFFF_FFFF;
        wait_commit(status);
        check(!status[UGR_COMMIT_STATUS_ERROR_LSB], "held commit failed");
        read(UGR_REG_EPOCH, rdata);
        slot = int'(rdata[17:16]);
        slot_model[slot] = pending_snapshot;
      end else begin
        commit_ok(slot);
      end
      slots_seen[slot]++;
    end
    foreach (slots_seen[index]) check(slots_seen[index] == 4, "slots did not rotate evenly");

    // a commit that waits for the draining epoch, with traffic stopped to read the counts
    hold_epoch = epoch_seen;
    cycles(50);
    commit_ok(slot);
    traffic = 1'b0;
    cycles(5);
    pending_snapshot = take_snapshot();
    write_ok(UGR_REG_COMMIT, 32'h1);
    cycles(400);
    read(UGR_REG_COMMIT_STATUS, status);
    if (live_by_epoch.exists(drain_seen) && live_by_epoch[drain_seen] != 0) begin
      check(status[2:0] == 3'b101, $sformatf("commit not waiting: %h", status));
      read(UGR_REG_DRAIN, rdata);
      check(
          rdata[15:0] == drain_seen[15:0] && rdata[16] &&
                32'(rdata[30:24]) == live_by_epoch[drain_seen],
          $sformatf(
          "DRAIN %h, epoch %0d with %0d live", rdata, drain_seen, live_by_epoch[drain_seen]));
      check_retired(16'(epoch_seen));
      write_refused(UGR_REG_COMMIT, 32'h1);
      write_retry(0, 0, $urandom());
    end else begin
      check(1'b0, "the held epoch had no live job");
    end

    // release the held jobs one by one; the swap follows the last
    hold_epoch  = 32'hFFFF_FFFF;
    release_all = 1'b1;
    wait (job_epoch.size() == 0);
    release_all = 1'b0;
    wait_commit(status);
    read(UGR_REG_EPOCH, rdata);
    slot = int'(rdata[17:16]);
    slot_model[slot] = pending_snapshot;
    read_expect(UGR_REG_DRAIN, {16'h0, rdata[15:0] - 16'd1});
    check_retired(rdata[15:0]);
    for (int index = 0; index < NUM_SLOTS; index++) begin
      if (index != int'(u_dut.epoch_slot_staging)) check_slot(index);
    end

    // compile error leaves the epoch alone
    read(UGR_REG_EPOCH, rdata);
    compile_result = CODE_ERR_LAYER_WEIGHT;
    write_ok(UGR_REG_IRQ_STATUS, 32'h1FF);
    write_ok(UGR_REG_COMMIT, 32'h1);
    wait_commit(status);
    check(status == {25'h0, 3'(CODE_ERR_LAYER_WEIGHT), 4'b1000}, $sformatf(
          "COMMIT_STATUS after a compile error %h", status));
    read_expect(UGR_REG_EPOCH, rdata);
    read_expect(UGR_REG_IRQ_STATUS, 32'h2);
    compile_result = CODE_ERR_NONE;
    commit_ok(slot);
    read(UGR_REG_COMMIT_STATUS, status);
    check(status == 32'h0, "error not cleared by the next commit");

    // error counters and interrupts
    write_ok(UGR_REG_IRQ_STATUS, 32'h1FF);
    write_ok(UGR_REG_IRQ_ENABLE, 32'h0);
    foreach (ERR_ADDRS[index]) write_ok(ERR_ADDRS[index], 32'h0);
    @(negedge clk);
    sbuf_regs_stale = 4'b1011;
    sbuf_regs_malformed = 4'b0110;
    seq_regs_cancel_timeout = 4'b1111;
    intake_regs_dup_tag = 1'b1;
    seq_regs_sense_timeout = 1'b1;
    out_regs_xfer_error = 1'b1;
    @(negedge clk);
    sbuf_regs_stale = 4'b0001;
    sbuf_regs_malformed = '0;
    seq_regs_cancel_timeout = '0;
    intake_regs_dup_tag = 1'b0;
    seq_regs_sense_timeout = 1'b0;
    out_regs_xfer_error = 1'b0;
    @(negedge clk);
    sbuf_regs_stale = '0;
    read_expect(UGR_REG_ERR_DUP_TAG, 32'd1);
    read_expect(UGR_REG_ERR_STALE, 32'd4);
    read_expect(UGR_REG_ERR_MALFORMED, 32'd2);
    read_expect(UGR_REG_ERR_SENSE_TIMEOUT, 32'd1);
    read_expect(UGR_REG_ERR_CANCEL_TIMEOUT, 32'd4);
    read_expect(UGR_REG_ERR_XFER, 32'd1);
    read_expect(UGR_REG_IRQ_STATUS, 32'h13C);
    check(!irq, "irq while disabled");
    write_ok(UGR_REG_IRQ_ENABLE, 32'h20);
    check(irq, "irq with XFER_ERROR enabled");
    write_ok(UGR_REG_IRQ_STATUS, 32'h20);
    check(!irq, "irq after XFER_ERROR clear");
    read_expect(UGR_REG_IRQ_STATUS, 32'h11C);
    read_expect(UGR_REG_CHAN_STATUS, 32'h2828_2828);
    write_ok(UGR_REG_ERR_STALE, 32'h0);
    read_expect(UGR_REG_ERR_STALE, 32'd0);
    read_expect(UGR_REG_ERR_MALFORMED, 32'd2);

    // saturation
    @(negedge clk);
    sbuf_regs_stale = 4'b1111;
    repeat (16400) @(negedge clk);
    sbuf_regs_stale = '0;
    read_expect(UGR_REG_ERR_STALE, 32'hFFFF);
    write_ok(UGR_REG_ERR_STALE, 32'h0);
    read_expect(UGR_REG_ERR_STALE, 32'd0);

    // channel commands, status and causes
    begin
      automatic chan_cmd_t cmd_seen = '0;
      int unsigned pulse_cycles;
      fork
        begin
          repeat (8) begin
            @(negedge clk);
            cmd_seen = cmd_seen | regs_intake_chan_cmd;
          end
        end
        write_ok(UGR_REG_CHAN_ENABLE, 32'h5);
      join
      check(cmd_seen == '{enable: 4'h5, quiesce: 4'h0, abort_jobs: 4'h0, flush: 4'h0},
            "enable command pulse");
      cmd_seen = '0;
      pulse_cycles = 0;
      fork
        begin
          repeat (8) begin
            @(negedge clk);
            if (regs_intake_chan_cmd != '0) pulse_cycles++;
            cmd_seen = cmd_seen | regs_intake_chan_cmd;
          end
        end
        write_ok(UGR_REG_CHAN_ABORT, 32'h2);
      join
      check(cmd_seen == '{enable: 4'h0, quiesce: 4'h0, abort_jobs: 4'h2, flush: 4'h0},
            "abort command pulse");
      check(pulse_cycles == 1, "abort command longer than one cycle");
      write_ok(UGR_REG_IRQ_STATUS, 32'h1FF);
      @(negedge clk);
      chan_enabled = 4'b0101;
      chan_quiescing = 4'b0010;
      chan_aborting = 4'b0010;
      chan_idle = 4'b1101;
      seq_regs_chan_synced = 4'b0011;
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      @(negedge clk);
      chan_idle = 4'b1111;
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      read_expect(UGR_REG_CHAN_STATUS, 32'h2829_3E39);
      write_ok(UGR_REG_CHAN_FLUSH, 32'h4);
      read_expect(UGR_REG_CHAN_STATUS, 32'h2809_3E39);
      @(negedge clk);
      seq_regs_flush_done = 4'b0100;
      @(negedge clk);
      seq_regs_flush_done = 4'b0000;
      read_expect(UGR_REG_IRQ_STATUS, 32'hC0);
    end

    // ERR_STRIPE and STRIPE_ERROR count every completion command with stripe_error
    write_ok(UGR_REG_IRQ_STATUS, 32'h3FF);
    write_ok(UGR_REG_IRQ_ENABLE, 32'h0);
    write_ok(16'h0098, 32'h0);
    read_expect(16'h0098, 32'h0);
    @(negedge clk);
    seq_regs_stripe_error = 1'b1;
    cycles(2);
    seq_regs_stripe_error = 1'b0;
    cycles(3);
    seq_regs_stripe_error = 1'b1;
    @(negedge clk);
    seq_regs_stripe_error = 1'b0;
    read_expect(16'h0098, 32'd3);
    read_expect(UGR_REG_IRQ_STATUS, 32'h200);
    check(!irq, "irq with STRIPE_ERROR disabled");
    write_ok(UGR_REG_IRQ_ENABLE, 32'h200);
    check(irq, "irq with STRIPE_ERROR enabled");
    write_ok(UGR_REG_IRQ_STATUS, 32'h200);
    check(!irq, "irq after the STRIPE_ERROR clear");
    read_expect(16'h0098, 32'd3);
    write_ok(16'h0098, 32'h5);
    read_expect(16'h0098, 32'h0);
    write_ok(UGR_REG_IRQ_ENABLE, 32'h0);

    // stripe slots
    test_stripes();
    test_stripe_held();

    // online llr calibration
    test_cal();

    // history clear: one pulse per write of bit 8, bit 9 follows the walk
    begin
      automatic int unsigned clears_before = track_clears;
      write_ok(UGR_REG_HIST_CFG, 32'h0000_0305);
      cycles(2);
      check(track_clears == clears_before + 1, "HIST_CFG clear did not pulse once");
      read_expect(UGR_REG_HIST_CFG, 32'h0000_0205);
      check(regs_track_group_shift == 4'h5, "group shift after a clear");
      cycles(HIST_SETS);
      read_expect(UGR_REG_HIST_CFG, 32'h0000_0005);
      write_ok(UGR_REG_HIST_CFG, 32'h0000_0003);
      cycles(2);
      check(track_clears == clears_before + 1, "HIST_CFG write without bit 8 pulsed a clear");
      read_expect(UGR_REG_HIST_CFG, 32'h0000_0003);
    end

    // Statistics: reads wait for the counter, a write clears the die. Counters 0 to 15 sit at
    // 0x2000 + die x 0x40 + counter x 4 and counter 16 (PARITY) at 0x2200 + die x 4.
    begin
      foreach (stat_model[die, counter]) stat_model[die][counter] = $urandom();
      for (int die = 0; die < NUM_DIES; die++) begin
        for (int counter = 0; counter < 17; counter++) begin
          read_expect(stat_addr(die, counter), stat_model[die][counter]);
          check(last_waits > STAT_RD_LATENCY, $sformatf("statistics read in %0d waits", last_waits
                ));
        end
      end
      write_ok(stat_addr(3, 5), 32'h1234);
      check(last_waits == 0, "statistics clear with wait states");
      cycles(2);
      check(stat_clears == 1, "statistics write did not clear once");
      for (int counter = 0; counter < 17; counter++) begin
        read_expect(stat_addr(3, counter), 32'h0);
        read_expect(stat_addr(4, counter), stat_model[4][counter]);
      end
      write_ok(stat_addr(5, 16), 32'hFFFF_FFFF);
      check(last_waits == 0, "PARITY counter clear with wait states");
      cycles(2);
      check(stat_clears == 2, "PARITY counter write did not clear once");
      for (int counter = 0; counter < 17; counter++) begin
        read_expect(stat_addr(5, counter), 32'h0);
        read_expect(stat_addr(6, counter), stat_model[6][counter]);
      end
      check(stat_reads == NUM_DIES * 17 + 4 * 17, "statistics reads forwarded once each");
    end

    // An admission in the swap cycle makes the newly draining epoch live. RETIRED and DRAIN
    // are read in each of the cycles that follow.
    traffic = 1'b0;
    release_all = 1'b1;
    wait (job_epoch.size() == 0);
    release_all = 1'b0;
    for (int probe = 0; probe < 7; probe++) begin
      automatic int unsigned offset = (probe < 4) ? probe : probe - 3;
      automatic int unsigned swap_cycle;
      automatic logic [15:0] held;
      automatic logic [15:0] draining;

      // one live job in the active epoch, then a commit so that it drains
      wait_commit(status);
      read(UGR_REG_EPOCH, rdata);
      @(negedge clk);
      admit_at = cycle_count + 2;
      cycles(4);
      held = rdata[15:0];
      commit_ok(slot);
      read(UGR_REG_EPOCH, rdata);
      draining = rdata[15:0];

      // a second commit waits for it
      pending_snapshot = take_snapshot();
      write_ok(UGR_REG_COMMIT, 32'h1);
      do read(UGR_REG_COMMIT_STATUS, status); while (!status[UGR_COMMIT_STATUS_WAITING_LSB]);
      read_expect(UGR_REG_DRAIN, {1'b0, 7'd1, 7'h0, 1'b1, held});
      write_ok(UGR_REG_RETIRED, {16'h0, draining});

      // release it; the swap falls two cycles later, with an admission in that cycle
      @(negedge clk);
      swap_cycle = cycle_count + 4;
      release_at = swap_cycle - 2;
      admit_at   = swap_cycle;
      while (cycle_count + 2 < swap_cycle + offset) @(negedge clk);
      if (probe < 4) begin
        read(UGR_REG_RETIRED, rdata);
        check(rdata == {15'h0, retired_expected(draining, draining + 16'(offset != 0)), draining},
              $sformatf("RETIRED %h in cycle %0d after an admission at the swap", rdata, offset));
        check(!rdata[UGR_RETIRED_FLAG_LSB], $sformatf(
              "epoch %0d retired with a live job, cycle %0d of the swap", draining, offset));
      end else begin
        read(UGR_REG_DRAIN, rdata);
        check(rdata == {1'b0, 7'(live_by_epoch[32'(draining)]), 7'h0, 1'b1, draining}, $sformatf(
              "DRAIN %h in cycle %0d after an admission at the swap", rdata, offset));
      end
      read(UGR_REG_EPOCH, rdata);
      check(rdata[15:0] == draining + 16'd1, "no swap after the release");
      slot = int'(rdata[17:16]);
      slot_model[slot] = pending_snapshot;
      check(job_epoch.size() == 1 && job_epoch[0] == 32'(draining),
            "the swap-cycle admission took another epoch");

      // retired once its job is queued
      @(negedge clk);
      release_at = cycle_count + 1;
      cycles(4);
      read_expect(UGR_REG_RETIRED, {15'h0, 1'b1, draining});
      read_expect(UGR_REG_DRAIN, {16'h0, draining});
    end

    // reset during a commit, then an access right after it
    traffic = 1'b0;
    write_ok(UGR_REG_COMMIT, 32'h1);
    cycles(20);
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    xor_reset();
    cycles(3);
    rst_n = 1'b1;
    epoch_seen = 0;
    drain_seen = 32'hFFFF_FFFF;
    live_by_epoch.delete();
    job_epoch.delete();
    job_slot.delete();
    apb(1'b0, UGR_REG_EPOCH, '0, rdata, slverr);
    check(!slverr && rdata == 32'h0, "EPOCH after a reset in a commit");
    read_expect(UGR_REG_COMMIT_STATUS, 32'h0);
    read_expect(UGR_REG_ERR_MALFORMED, 32'd0);
    check_shadow();
    cal_reset_values();
    commit_ok(slot);

    // CHAN_IDLE is raised by every quiesce or abort that finds its channel idle, whether or not
    // it was quiescing, and by a quiescing channel becoming idle
    begin
      chan_model = 1'b1;
      chan_idle  = 4'b1111;
      write_ok(UGR_REG_CHAN_ENABLE, 32'hF);
      cycles(2);
      write_ok(UGR_REG_IRQ_STATUS, 32'h1FF);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      check(chan_enabled == 4'b1111 && chan_quiescing == '0, "channel model after the enable");

      // enabled and idle, then already quiescing and idle, then aborted while quiescing
      write_ok(UGR_REG_CHAN_QUIESCE, 32'h1);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      write_ok(UGR_REG_CHAN_QUIESCE, 32'h1);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_CHAN_ABORT, 32'h1);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_CHAN_ABORT, 32'h1);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);

      // busy channel: nothing at the quiesce, the cause when it becomes idle, and again at a
      // second quiesce once idle, but not at a second quiesce while still busy
      @(negedge clk);
      chan_idle = 4'b1101;
      write_ok(UGR_REG_CHAN_QUIESCE, 32'h2);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      write_ok(UGR_REG_CHAN_QUIESCE, 32'h2);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      write_ok(UGR_REG_CHAN_ABORT, 32'h2);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      @(negedge clk);
      chan_idle = 4'b1111;
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      write_ok(UGR_REG_CHAN_QUIESCE, 32'h2);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);

      // an enabled channel is not idle-raised by an enable, and a write naming two idle
      // channels raises the one cause
      write_ok(UGR_REG_CHAN_ENABLE, 32'h3);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h0);
      write_ok(UGR_REG_CHAN_ABORT, 32'hC);
      cycles(2);
      read_expect(UGR_REG_IRQ_STATUS, 32'h40);
      check(chan_aborting == 4'b1100 && chan_quiescing == 4'b1100,
            "channel model after the aborts");
      write_ok(UGR_REG_IRQ_STATUS, 32'h40);
      chan_model = 1'b0;
    end

    if (errors != 0) begin
      $display("ugr_regs_tb: %0d of %0d checks failed", errors, checks);
      $fatal(1, "ugr_regs_tb FAIL");
    end
    $display("ugr_regs_tb PASS, %0d checks, %0d commits, %0d swaps", checks, compiles, swaps_seen);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "ugr_regs_tb FAIL: time-out");
  end

endmodule
