module tb_ms;

  import ugr_pkg::*;

  localparam int unsigned JOBS_MAX = 128;
  localparam int unsigned RESULT_READY_PCT = 60;
  localparam int unsigned VERIFY_READY_PCT = 45;
  localparam longint unsigned WATCHDOG = 2_000_000;
  localparam int unsigned NO_ABORT = 'hFFFF;
  localparam int unsigned CYCLES_PER_CODEWORD_MAX = 4915;
  localparam int unsigned RESET_DELAY = 5000;

  // phases written by the generator
  localparam int unsigned PHASE_DIRECTED = 0;
  localparam int unsigned PHASE_RANDOM = 1;
  localparam int unsigned PHASE_ROWS = 2;
  localparam int unsigned PHASE_HAZARD = 3;
  localparam int unsigned PHASE_RATE = 4;
  localparam int unsigned PHASE_RESET = 5;
  localparam int unsigned PHASE_LIMIT = 6;
  localparam int unsigned CONFIGS_MAX = 16;

  typedef struct {
    int unsigned index;
    int unsigned phase;
    int unsigned cfg;
    int unsigned tag;
    int unsigned soft_slot;
    int unsigned gap;
    int unsigned abort_layer;
    bit          converged;
    bit          aborted;
    int unsigned iterations;
    int unsigned corrected;
    bit          drains;
    bit          drain_always;
    int unsigned stripe;
    int unsigned assist;
  } job_t;

  logic clk;
  logic rst_n;

  logic seq_ms_req_valid;
  logic ms_seq_req_ready;
  ms_req_t seq_ms_req;
  logic ms_seq_result_valid;
  logic seq_ms_result_ready;
  dec_result_t ms_seq_result;
  tag_vec_t intake_abort_vec;
  code_cfg_vec_t code_slot_cfg;
  logic ms_code_layer_valid;
  code_layer_req_t ms_code_layer_req;
  layer_slot_t code_ms_layer;
  logic ms_llr_table_valid;
  llr_rd_req_t ms_llr_table_req;
  logic ms_sbuf_soft_rd_valid;
  logic sbuf_ms_soft_rd_ready;
  soft_rd_req_t ms_sbuf_soft_rd_req;
  logic llr_ms_col_valid;
  soft_col_t llr_ms_col;
  logic ms_sbuf_slot_release_valid;
  logic [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot;
  logic ms_verify_dec_valid;
  logic verify_ms_dec_ready;
  dec_pair_t ms_verify_dec;

  string dir;
  job_t jobs[JOBS_MAX];
  int unsigned job_count;
  line_t words[JOBS_MAX*COLS_MAX];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned unconverged_drains;
  int unsigned issued_queue[$];
  bit result_seen[JOBS_MAX];
  bit drain_seen[JOBS_MAX];
  bit drain_owed[NUM_TAGS];
  int unsigned tag_job[NUM_TAGS];
  longint unsigned result_cycle[JOBS_MAX];
  line_t drain_cols[COLS_MAX];
  int slot_of_config[CONFIGS_MAX];
  int unsigned next_victim;
  logic req_taken;
  logic result_ready_always;
  logic verify_ready_always;

  ugr_ms u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .seq_ms_req_valid          (seq_ms_req_valid),
      .ms_seq_req_ready          (ms_seq_req_ready),
      .seq_ms_req                (seq_ms_req),
      .ms_seq_result_valid       (ms_seq_result_valid),
      .seq_ms_result_ready       (seq_ms_result_ready),
      .ms_seq_result             (ms_seq_result),
      .intake_abort_vec          (intake_abort_vec),
      .code_slot_cfg             (code_slot_cfg),
      .ms_code_layer_valid       (ms_code_layer_valid),
      .ms_code_layer_req         (ms_code_layer_req),
      .code_ms_layer             (code_ms_layer),
      .ms_llr_table_valid        (ms_llr_table_valid),
      .ms_llr_table_req          (ms_llr_table_req),
      .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
      .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
      .llr_ms_col_valid          (llr_ms_col_valid),
      .llr_ms_col                (llr_ms_col),
      .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
      .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot),
      .ms_verify_dec_valid       (ms_verify_dec_valid),
      .verify_ms_dec_ready       (verify_ms_dec_ready),
      .ms_verify_dec             (ms_verify_dec)
  );

  tb_ms_code u_code (
      .clk                (clk),
      .code_slot_cfg      (code_slot_cfg),
      .ms_code_layer_valid(ms_code_layer_valid),
      .ms_code_layer_req  (ms_code_layer_req),
      .code_ms_layer      (code_ms_layer)
  );

  tb_ms_soft #(
      .JOBS_MAX(JOBS_MAX)
  ) u_soft (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ms_llr_table_valid        (ms_llr_table_valid),
      .ms_llr_table_req          (ms_llr_table_req),
      .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
      .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
      .llr_ms_col_valid          (llr_ms_col_valid),
      .llr_ms_col                (llr_ms_col),
      .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
      .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endfunction

  task automatic read_jobs();
    int fd;
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ms: no jobs.txt in %s", dir);
    if ($fscanf(fd, "%h", job_count) != 1) $fatal(1, "tb_ms: bad jobs.txt");
    if (job_count > JOBS_MAX) $fatal(1, "tb_ms: %0d jobs, at most %0d", job_count, JOBS_MAX);
    for (int j = 0; j < job_count; j++) begin
      job_t job;
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              job.index,
              job.phase,
              job.cfg,
              job.tag,
              job.soft_slot,
              job.gap,
              job.abort_layer,
              job.converged,
              job.aborted,
              job.iterations,
              job.corrected,
              job.drains,
              job.drain_always,
              job.stripe,
              job.assist
          ) != 15 || job.index != j) begin
        $fatal(1, "tb_ms: bad jobs.txt line %0d", j + 2);
      end
      jobs[j] = job;
    end
    $fclose(fd);
    $readmemh({dir, "/words.hex"}, words);
  endtask

  // layers started in the current decode and cycles that issue waited on writes in flight
  int unsigned layers_started;
  int unsigned stall_cycles;

  always @(posedge clk) begin
    if (!rst_n || u_dut.u_dec.start) begin
      layers_started <= 0;
    end else if (u_dut.u_dec.token_valid && u_dut.u_dec.token.meta.layer_start) begin
      layers_started <= layers_started + 1;
    end
    if (rst_n && u_dut.u_dec.u_issue.running && (u_dut.u_dec.u_issue.front_count != 0) &&
        !u_dut.u_dec.u_issue.pick_found) begin
      stall_cycles <= stall_cycles + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ms: FAIL watchdog at cycle %0d", cycle);
  end

  // ready on the result and drain sides
  always @(posedge clk) begin
    seq_ms_result_ready <= result_ready_always || (($urandom % 100) < RESULT_READY_PCT);
    verify_ms_dec_ready <= verify_ready_always || (($urandom % 100) < VERIFY_READY_PCT);
  end

  // results in request order against the model
  task automatic check_result(dec_result_t result);
    int unsigned j;
    job_t job;
    checks++;
    if (issued_queue.size() == 0) begin
      fail($sformatf("result for tag %0d with no request open", result.tag));
      return;
    end
    j = issued_queue.pop_front();
    job = jobs[j];
    result_seen[j] = 1'b1;
    result_cycle[j] = cycle;
    if (result.tag != TAG_W'(job.tag)) fail($sformatf("job %0d: result tag %0d", j, result.tag));
    if (result.converged != job.converged || result.aborted != job.aborted ||
        result.iterations != ITER_W'(job.iterations) ||
        result.corrected_bits != BIT_COUNT_W'(job.corrected) || result.clean || result.erased ||
        result.syndrome_weight != '0 || result.ones != '0) begin
      fail($sformatf(
           "job %0d: converged %0d aborted %0d iterations %0d corrected %0d, model %0d %0d %0d %0d",
           j,
           result.converged,
           result.aborted,
           result.iterations,
           result.corrected_bits,
           job.converged,
           job.aborted,
           job.iterations,
           job.corrected
           ));
    end
    drain_owed[job.tag] = job.drains;

    // A drain owed by an unconverged result never comes, so stop here rather than at the watchdog.
    if (job.drains && !result.converged && !job.drain_always) begin
      $fatal(1, "tb_ms: FAIL job %0d did not converge, where the model drains it (%0d errors)", j,
             errors);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_abort_vec <= '0;
    end else begin
      // an abort placed at a layer is raised once that many layers have started
      if (!u_dut.u_dec.dec_pool_idle) begin
        int unsigned j;
        j = tag_job[u_dut.u_dec.tag_q];
        if (jobs[j].abort_layer != NO_ABORT && jobs[j].abort_layer != 0 &&
            layers_started == jobs[j].abort_layer) begin
          intake_abort_vec[jobs[j].tag] <= 1'b1;
        end
      end
      if (ms_seq_result_valid && seq_ms_result_ready) begin
        intake_abort_vec[ms_seq_result.tag] <= 1'b0;
        check_result(ms_seq_result);
      end
    end
  end

  // drained codewords against the model's decisions
  always @(posedge clk) begin
    if (rst_n && ms_verify_dec_valid && verify_ms_dec_ready) begin
      dec_pair_t   beat;
      int unsigned j;
      int unsigned cols;
      beat = ms_verify_dec;
      j = tag_job[beat.tag];
      cols = int'(code_slot_cfg[beat.slot].cols);
      for (int h = 0; h < 2; h++) begin
        int unsigned col;
        col = 2 * int'(beat.pair) + h;
        if (beat.cols_valid[h] != (col < cols)) fail($sformatf("job %0d column %0d valid", j, col));
        if (col < COLS_MAX) drain_cols[col] = beat.data[h];
      end
      if (beat.age != AGE_W'(j)) fail($sformatf("job %0d drained with age %0d", j, beat.age));
      if (beat.stripe != pair_stripe_t'(jobs[j].stripe)) begin
        fail($sformatf("job %0d drained with stripe flags %b", j, beat.stripe));
      end
      if (beat.converged != jobs[j].converged) begin
        fail($sformatf("job %0d drained with converged bit %0d", j, beat.converged));
      end
      if (beat.last) begin
        checks++;
        if (!drain_owed[beat.tag]) begin
          fail($sformatf("drain of job %0d that owes none", j));
        end else begin
          for (int c = 0; c < cols; c++) begin
            if (drain_cols[c] !== words[j*COLS_MAX+c]) begin
              fail($sformatf("job %0d column %0d decoded word differs from the model", j, c));
            end
          end
          if (!jobs[j].converged) unconverged_drains++;
        end
        drain_owed[beat.tag] = 1'b0;
        drain_seen[j] = 1'b1;
      end
    end
  end

  function automatic bit job_done(int unsigned j);
    return result_seen[j] && (drain_seen[j] || !jobs[j].drains);
  endfunction

  task automatic wait_done(int unsigned j);
    while (!job_done(j)) @(negedge clk);
  endtask

  task automatic wait_all();
    for (int j = 0; j < job_count; j++) begin
      if (issued(j)) wait_done(j);
    end
  endtask

  bit was_issued[JOBS_MAX];

  function automatic bit issued(int unsigned j);
    return was_issued[j];
  endfunction

  // a config gets a slot; a slot is reassigned only with the decoder empty
  task automatic slot_for(int unsigned cfg, output int unsigned slot);
    if (slot_of_config[cfg] >= 0) begin
      slot = slot_of_config[cfg];
      return;
    end
    wait_all();
    for (int c = 0; c < CONFIGS_MAX; c++) begin
      if (slot_of_config[c] == int'(next_victim)) slot_of_config[c] = -1;
    end
    slot = next_victim;
    slot_of_config[cfg] = slot;
    u_code.set_slot(slot, cfg);
    next_victim = (next_victim + 1) % NUM_SLOTS;
  endtask

  always @(posedge clk) begin
    req_taken <= seq_ms_req_valid && ms_seq_req_ready;
  end

  task automatic issue(int unsigned j);
    job_t job;
    int unsigned slot;
    job = jobs[j];
    slot_for(job.cfg, slot);
    tag_job[job.tag] = j;
    u_soft.tag_job[job.tag] = j;
    seq_ms_req.tag = TAG_W'(job.tag);
    seq_ms_req.chan = CHAN_W'(j);
    seq_ms_req.slot = SLOT_W'(slot);
    seq_ms_req.age = AGE_W'(j);
    seq_ms_req.soft_slot = SOFT_SLOT_W'(job.soft_slot);
    seq_ms_req.ptype = PTYPE_W'(j);
    seq_ms_req.bucket = BUCKET_W'(j >> 2);
    seq_ms_req.drain_always = job.drain_always;
    seq_ms_req.stripe = pair_stripe_t'(job.stripe);
    seq_ms_req.assist = assist_t'(job.assist);
    u_soft.tag_req[job.tag] = seq_ms_req;
    u_soft.tag_cols[job.tag] = int'(code_slot_cfg[slot].cols);
    if (job.abort_layer == 0) intake_abort_vec[job.tag] = 1'b1;
    result_seen[j] = 1'b0;
    drain_seen[j]  = 1'b0;
    was_issued[j]  = 1'b1;
    issued_queue.push_back(j);
    seq_ms_req_valid = 1'b1;
    do @(negedge clk); while (!req_taken);
    seq_ms_req_valid = 1'b0;
  endtask

  task automatic run_phase(int unsigned phase, bit one_at_a_time);
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase != phase) continue;
      repeat (jobs[j].gap) @(negedge clk);
      issue(j);
      if (one_at_a_time) wait_done(j);
    end
    wait_all();
  endtask

  task automatic check_stalls(int unsigned phase, int unsigned cfg);
    int unsigned stalls_before;
    stalls_before = stall_cycles;
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == phase && jobs[j].cfg == cfg) issue(j);
    end
    wait_all();
    checks++;
    $display("tb_ms: config %0d stalled %0d cycles on writes in flight", cfg,
             stall_cycles - stalls_before);
    if (stall_cycles == stalls_before) fail($sformatf("config %0d never stalled", cfg));
  endtask

  initial begin
    int unsigned rate_jobs;
    int unsigned rate_stalls;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int unsigned hazard_cfgs[$];
    int unsigned reset_jobs[$];

    if (!$value$plusargs("data=%s", dir)) $fatal(1, "tb_ms: FAIL no +data=<folder>");
    read_jobs();
    u_code.load(dir);
    u_soft.load(dir);
    for (int c = 0; c < CONFIGS_MAX; c++) slot_of_config[c] = -1;
    next_victim = 0;
    result_ready_always = 1'b0;
    verify_ready_always = 1'b0;

    rst_n = 1'b0;
    cycle = 0;
    stall_cycles = 0;
    errors = 0;
    checks = 0;
    unconverged_drains = 0;
    seq_ms_req_valid = 1'b0;
    seq_ms_req = '0;
    for (int j = 0; j < JOBS_MAX; j++) begin
      was_issued[j]  = 1'b0;
      result_seen[j] = 1'b0;
      drain_seen[j]  = 1'b0;
    end
    for (int t = 0; t < NUM_TAGS; t++) drain_owed[t] = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // directed jobs one at a time, then random jobs back to back
    run_phase(PHASE_DIRECTED, 1'b1);
    $display("tb_ms: directed jobs done at cycle %0d", cycle);
    run_phase(PHASE_RANDOM, 1'b0);
    $display("tb_ms: random jobs done at cycle %0d", cycle);
    run_phase(PHASE_ROWS, 1'b0);
    $display("tb_ms: row counts done at cycle %0d", cycle);

    // limits of 1, 62 and 63 in both modes
    run_phase(PHASE_LIMIT, 1'b1);
    $display("tb_ms: iteration limits done at cycle %0d", cycle);

    // every hazard config must have waited for writes in flight
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == PHASE_HAZARD && !(jobs[j].cfg inside {hazard_cfgs})) begin
        hazard_cfgs.push_back(jobs[j].cfg);
      end
    end
    foreach (hazard_cfgs[k]) check_stalls(PHASE_HAZARD, hazard_cfgs[k]);

    // back to back at a fixed 10 iterations on the default code
    rate_jobs   = 0;
    rate_stalls = stall_cycles;
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == PHASE_RATE) begin
        int unsigned slot;
        slot_for(jobs[j].cfg, slot);
      end
    end
    fork
      begin
        for (int j = 0; j < job_count; j++) begin
          if (jobs[j].phase == PHASE_RATE) issue(j);
        end
      end
    join_none
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase != PHASE_RATE) continue;
      while (!was_issued[j]) @(negedge clk);
      wait_done(j);
      if (rate_jobs == 1) first_cycle = result_cycle[j];
      last_cycle = result_cycle[j];
      rate_jobs++;
    end
    checks++;
    if (rate_jobs < 3) begin
      fail("too few jobs to measure the rate");
    end else begin
      longint unsigned per_codeword;
      per_codeword = (last_cycle - first_cycle) / 64'(rate_jobs - 2);
      $display(
          "tb_ms: %0d cycles per codeword at a fixed 10 iterations, default code, back to back",
          per_codeword);
      $display("tb_ms: %0d stall cycles on writes in flight over %0d codewords",
               stall_cycles - rate_stalls, rate_jobs);
      if (per_codeword > longint'(CYCLES_PER_CODEWORD_MAX)) begin
        fail($sformatf("%0d cycles per codeword, at most %0d", per_codeword, CYCLES_PER_CODEWORD_MAX
             ));
      end
    end

    // reset with jobs loading and decoding, then the same jobs from the first cycle
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == PHASE_RESET) reset_jobs.push_back(j);
    end
    fork
      foreach (reset_jobs[k]) issue(reset_jobs[k]);
    join_none
    repeat (RESET_DELAY) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    seq_ms_req_valid = 1'b0;
    repeat (3) @(negedge clk);
    issued_queue.delete();
    for (int t = 0; t < NUM_TAGS; t++) drain_owed[t] = 1'b0;
    foreach (reset_jobs[k]) begin
      was_issued[reset_jobs[k]]  = 1'b0;
      result_seen[reset_jobs[k]] = 1'b0;
      drain_seen[reset_jobs[k]]  = 1'b0;
    end
    rst_n = 1'b1;
    foreach (reset_jobs[k]) issue(reset_jobs[k]);
    wait_all();
    repeat (20) @(negedge clk);

    if (unconverged_drains == 0) fail("no unconverged decode was drained");
    errors += u_code.errors + u_soft.errors;
    $display("tb_ms: %0d jobs, %0d checks, %0d loads, %0d stall cycles in all", job_count, checks,
             u_soft.loads, stall_cycles);
    $display("tb_ms: %0d unconverged drains compared", unconverged_drains);
    if (errors != 0) begin
      $display("tb_ms: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_ms: PASS");
    $finish;
  end

endmodule
