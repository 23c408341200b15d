module tb_bf;

  import ugr_pkg::*;

  localparam int unsigned JOBS_MAX = NUM_TAGS;
  localparam int unsigned RESULT_READY_PCT = 60;
  localparam int unsigned VERIFY_READY_PCT = 45;
  localparam longint unsigned WATCHDOG = 40_000;
  // cycles from the page count to the result beyond the stop slot itself
  localparam int unsigned STOP_SLACK = 64;
  localparam int unsigned ABORT_DELAY = 250;
  localparam int unsigned RESET_DELAY = 300;
  localparam int unsigned RESET_CYCLES = 3;

  typedef struct {
    int unsigned tag;
    int unsigned slot;
    bit          erase_check;
    int unsigned abort_mode;
    int unsigned gap;
    int unsigned phase;
    bit          converged;
    bit          clean;
    bit          erased;
    bit          aborted;
    int unsigned iterations;
    int unsigned corrected;
    int unsigned weight;
    int unsigned ones;
    int unsigned stop_slot;
    int unsigned drains;
    bit          member;
    bit          crc_zero_page;
  } job_t;

  logic clk;
  logic rst_n;

  logic seq_bf_req_valid;
  bf_req_t seq_bf_req;
  logic bf_seq_req_ready;
  logic bf_seq_result_valid;
  dec_result_t bf_seq_result;
  logic seq_bf_result_ready;
  tag_vec_t intake_abort_vec;
  logic bf_sbuf_rd_valid;
  sbuf_rd_req_t bf_sbuf_rd_req;
  logic sbuf_bf_rd_ready;
  logic llr_bf_pair_valid;
  hard_pair_t llr_bf_pair;
  logic llr_bf_count_valid;
  hard_count_t llr_bf_count;
  code_cfg_vec_t code_slot_cfg;
  logic bf_code_load_valid;
  code_col_req_t bf_code_load_req;
  pair_list_t code_bf_load_list;
  logic [BF_ENGINES-1:0] bf_code_dec_valid;
  code_col_req_t [BF_ENGINES-1:0] bf_code_dec_req;
  pair_list_t [BF_ENGINES-1:0] code_bf_dec_list;
  logic [BF_ENGINES-1:0] bf_verify_dec_valid;
  dec_pair_t [BF_ENGINES-1:0] bf_verify_dec;
  logic [BF_ENGINES-1:0] verify_bf_dec_ready;

  string dir;
  job_t jobs[JOBS_MAX];
  int unsigned job_count;
  int unsigned erased_threshold;
  line_t words[NUM_TAGS*COLS_MAX];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned results_seen[JOBS_MAX];
  int unsigned drains_seen[JOBS_MAX];
  longint unsigned count_cycle[JOBS_MAX];
  longint unsigned abort_cycle[JOBS_MAX];
  longint unsigned result_cycle[JOBS_MAX];
  line_t drain_cols[BF_ENGINES][COLS_MAX];
  longint unsigned both_busy_cycles;
  longint unsigned both_busy_stalled;
  int unsigned limit_jobs;
  int unsigned midpass_jobs;
  int unsigned member_limits;
  int unsigned iteration_sum;
  int unsigned iteration_jobs;
  longint unsigned reset_cycle;
  logic req_taken;
  int unsigned reset_results;

  ugr_bf u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_bf_req_valid   (seq_bf_req_valid),
      .seq_bf_req         (seq_bf_req),
      .bf_seq_req_ready   (bf_seq_req_ready),
      .bf_seq_result_valid(bf_seq_result_valid),
      .bf_seq_result      (bf_seq_result),
      .seq_bf_result_ready(seq_bf_result_ready),
      .intake_abort_vec   (intake_abort_vec),
      .bf_sbuf_rd_valid   (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req     (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready   (sbuf_bf_rd_ready),
      .llr_bf_pair_valid  (llr_bf_pair_valid),
      .llr_bf_pair        (llr_bf_pair),
      .llr_bf_count_valid (llr_bf_count_valid),
      .llr_bf_count       (llr_bf_count),
      .code_slot_cfg      (code_slot_cfg),
      .bf_code_load_valid (bf_code_load_valid),
      .bf_code_load_req   (bf_code_load_req),
      .code_bf_load_list  (code_bf_load_list),
      .bf_code_dec_valid  (bf_code_dec_valid),
      .bf_code_dec_req    (bf_code_dec_req),
      .code_bf_dec_list   (code_bf_dec_list),
      .bf_verify_dec_valid(bf_verify_dec_valid),
      .bf_verify_dec      (bf_verify_dec),
      .verify_bf_dec_ready(verify_bf_dec_ready)
  );

  tb_bf_code u_code (
      .clk               (clk),
      .code_slot_cfg     (code_slot_cfg),
      .bf_code_load_valid(bf_code_load_valid),
      .bf_code_load_req  (bf_code_load_req),
      .code_bf_load_list (code_bf_load_list),
      .bf_code_dec_valid (bf_code_dec_valid),
      .bf_code_dec_req   (bf_code_dec_req),
      .code_bf_dec_list  (code_bf_dec_list)
  );

  tb_bf_sbuf u_sbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .bf_sbuf_rd_valid  (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req    (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready  (sbuf_bf_rd_ready),
      .llr_bf_pair_valid (llr_bf_pair_valid),
      .llr_bf_pair       (llr_bf_pair),
      .llr_bf_count_valid(llr_bf_count_valid),
      .llr_bf_count      (llr_bf_count)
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
    if (fd == 0) $fatal(1, "tb_bf: no jobs.txt in %s", dir);
    if ($fscanf(fd, "%h %h", job_count, erased_threshold) != 2) $fatal(1, "tb_bf: bad jobs.txt");
    if (job_count > JOBS_MAX) $fatal(1, "tb_bf: %0d jobs, at most %0d", job_count, JOBS_MAX);
    for (int j = 0; j < job_count; j++) begin
      job_t job;
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              job.tag,
              job.slot,
              job.erase_check,
              job.abort_mode,
              job.gap,
              job.phase,
              job.converged,
              job.clean,
              job.erased,
              job.aborted,
              job.iterations,
              job.corrected,
              job.weight,
              job.ones,
              job.stop_slot,
              job.drains,
              job.member,
              job.crc_zero_page
          ) != 18) begin
        $fatal(1, "tb_bf: bad jobs.txt line %0d", j + 1);
      end
      if (job.tag != j) $fatal(1, "tb_bf: job %0d has tag %0d", j, job.tag);
      jobs[j] = job;
    end
    $fclose(fd);
    $readmemh({dir, "/words.hex"}, words);
  endtask

  // cycle count and coverage of both engines busy
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (u_dut.dec_idle == '0)) begin
      both_busy_cycles <= both_busy_cycles + 1;
      if ((bf_verify_dec_valid & ~verify_bf_dec_ready) != '0) begin
        both_busy_stalled <= both_busy_stalled + 1;
      end
    end
    if (cycle > WATCHDOG) begin
      for (int j = 0; j < job_count; j++) begin
        if (!job_done(j)) begin
          $display("tb_bf: job %0d open, %0d results, %0d drains", j, results_seen[j],
                   drains_seen[j]);
        end
      end
      $fatal(1, "tb_bf: FAIL watchdog at cycle %0d", cycle);
    end
  end

  // ready on the result and drain sides
  always @(posedge clk) begin
    seq_bf_result_ready <= ($urandom % 100) < RESULT_READY_PCT;
    for (int s = 0; s < BF_ENGINES; s++) begin
      verify_bf_dec_ready[s] <= ($urandom % 100) < VERIFY_READY_PCT;
    end
  end

  always @(posedge clk) begin
    if (rst_n && llr_bf_count_valid) begin
      count_cycle[llr_bf_count.tag] <= cycle;
    end
  end

  function automatic pair_stripe_t stripe_of(int unsigned j);
    return '{member: jobs[j].member, crc_zero_page: jobs[j].crc_zero_page};
  endfunction

  // results against the model
  task automatic check_result(dec_result_t result);
    int unsigned j;
    job_t job;
    j   = int'(result.tag);
    job = jobs[j];
    checks++;
    if (j >= job_count) begin
      fail($sformatf("result for unknown tag %0d", j));
      return;
    end
    if (results_seen[j] != 0) fail($sformatf("second result for tag %0d", j));
    results_seen[j]++;
    result_cycle[j] = cycle;
    if (result.aborted != job.aborted || result.converged != job.converged ||
        result.erased != job.erased || result.clean != job.clean ||
        result.syndrome_weight != SYN_WEIGHT_W'(job.weight) ||
        result.ones != BIT_COUNT_W'(job.ones)) begin
      fail($sformatf(
           "tag %0d: conv %0d clean %0d erased %0d aborted %0d weight %0d ones %0d, model %0d %0d %0d %0d %0d %0d",
           j,
           result.converged,
           result.clean,
           result.erased,
           result.aborted,
           result.syndrome_weight,
           result.ones,
           job.converged,
           job.clean,
           job.erased,
           job.aborted,
           job.weight,
           job.ones
           ));
    end
    // an aborted result carries nothing else
    if (!job.aborted && (result.iterations != ITER_W'(job.iterations) ||
                         result.corrected_bits != BIT_COUNT_W'(job.corrected))) begin
      fail($sformatf(
           "tag %0d: iterations %0d corrected %0d, model %0d %0d",
           j,
           result.iterations,
           result.corrected_bits,
           job.iterations,
           job.corrected
           ));
    end
  endtask

  // abort bits rise at the cycle a job asks for and fall with its result
  always @(posedge clk) begin
    if (!rst_n) begin
      intake_abort_vec <= '0;
    end else begin
      for (int j = 0; j < JOBS_MAX; j++) begin
        if (abort_cycle[j] != 0 && cycle >= abort_cycle[j] && results_seen[j] == 0) begin
          intake_abort_vec[j] <= 1'b1;
        end
      end
      if (bf_seq_result_valid && seq_bf_result_ready) begin
        intake_abort_vec[bf_seq_result.tag] <= 1'b0;
        check_result(bf_seq_result);
      end
    end
  end

  // drained codewords against the model's decisions
  for (genvar s = 0; s < BF_ENGINES; s++) begin : g_verify
    always @(posedge clk) begin
      if (rst_n && bf_verify_dec_valid[s] && verify_bf_dec_ready[s]) begin
        dec_pair_t   beat;
        int unsigned j;
        int unsigned cols;
        beat = bf_verify_dec[s];
        j = int'(beat.tag);
        cols = int'(code_slot_cfg[beat.slot].cols);
        for (int h = 0; h < 2; h++) begin
          int unsigned col;
          col = 2 * int'(beat.pair) + h;
          if (beat.cols_valid[h] != (col < cols))
            fail($sformatf("tag %0d column %0d valid", j, col));
          if (col < COLS_MAX) drain_cols[s][col] = beat.data[h];
        end
        if (beat.age != AGE_W'(j)) fail($sformatf("tag %0d drained with age %0d", j, beat.age));
        if (j < job_count && beat.stripe != stripe_of(j)) begin
          fail($sformatf("tag %0d drained with stripe flags %b", j, beat.stripe));
        end
        if (beat.last) begin
          checks++;
          if (j >= job_count || jobs[j].drains == 0) begin
            fail($sformatf("drain of tag %0d that owes none", j));
          end else begin
            if (results_seen[j] == 0) fail($sformatf("drain of tag %0d before its result", j));
            if (drains_seen[j] != 0) fail($sformatf("second drain of tag %0d", j));
            for (int c = 0; c < cols; c++) begin
              if (drain_cols[s][c] !== words[j*COLS_MAX+c]) begin
                fail($sformatf("tag %0d column %0d decoded word differs from the model", j, c));
              end
            end
            if (!beat.converged) fail($sformatf("tag %0d drained without its converged bit", j));
          end
          drains_seen[j]++;
        end
      end
    end
  end

  function automatic bit job_done(int unsigned j);
    return results_seen[j] != 0 && drains_seen[j] == jobs[j].drains;
  endfunction

  task automatic wait_done(int unsigned j);
    while (!job_done(j)) @(negedge clk);
  endtask

  // requests change at the falling edge and see their transfer at the next one
  always @(posedge clk) begin
    req_taken <= seq_bf_req_valid && bf_seq_req_ready;
  end

  task automatic issue(int unsigned j);
    job_t job;
    job = jobs[j];
    if (job.abort_mode == 1) abort_cycle[j] = cycle;
    seq_bf_req_valid = 1'b1;
    seq_bf_req.tag = TAG_W'(j);
    seq_bf_req.chan = CHAN_W'(j);
    seq_bf_req.slot = SLOT_W'(job.slot);
    seq_bf_req.age = AGE_W'(j);
    seq_bf_req.erase_check = job.erase_check;
    seq_bf_req.stripe = stripe_of(j);
    do @(negedge clk); while (!req_taken);
    seq_bf_req_valid = 1'b0;
    if (job.abort_mode == 2) abort_cycle[j] = cycle + longint'(ABORT_DELAY);
  endtask

  // a decode that stops in mid-pass reports well before the end of its pass
  task automatic check_stop_time(int unsigned j);
    job_t job;
    longint unsigned taken;
    job = jobs[j];
    if (job.aborted || job.erased || job.clean || !job.converged) return;
    taken = result_cycle[j] - count_cycle[j];
    checks++;
    $display("tb_bf: tag %0d result %0d cycles after its page count, stop slot %0d", j, taken,
             job.stop_slot);
    if (taken > longint'(job.stop_slot) + longint'(STOP_SLACK)) begin
      fail($sformatf(
           "tag %0d: result %0d cycles after its page, stop slot %0d", j, taken, job.stop_slot));
    end
    if (job.stop_slot % ((int'(code_slot_cfg[job.slot].cols) + 1) / 2) != 0) midpass_jobs++;
  endtask

  initial begin
    if (!$value$plusargs("data=%s", dir)) $fatal(1, "tb_bf: FAIL no +data=<folder>");
    read_jobs();
    u_code.load(dir);
    u_sbuf.load(dir, erased_threshold);

    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    both_busy_cycles = 0;
    both_busy_stalled = 0;
    limit_jobs = 0;
    midpass_jobs = 0;
    member_limits = 0;
    iteration_sum = 0;
    iteration_jobs = 0;
    reset_results = 0;
    seq_bf_req_valid = 1'b0;
    seq_bf_req = '0;
    for (int j = 0; j < JOBS_MAX; j++) begin
      results_seen[j] = 0;
      drains_seen[j]  = 0;
      abort_cycle[j]  = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // directed jobs one at a time, so their timing can be checked
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase != 0) continue;
      issue(j);
      wait_done(j);
      check_stop_time(j);
    end

    // random jobs back to back
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase != 1) continue;
      repeat (jobs[j].gap) @(negedge clk);
      issue(j);
    end
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase != 2) wait_done(j);
    end

    // reset with jobs loading, decoding and draining, then the same jobs from the first cycle
    reset_cycle = cycle + longint'(RESET_DELAY);
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == 2 && cycle < reset_cycle) issue(j);
    end
    while (cycle < reset_cycle) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == 2) begin
        reset_results += results_seen[j];
        results_seen[j] = 0;
        drains_seen[j]  = 0;
      end
    end

    // the first request is present in the first cycle out of reset
    rst_n = 1'b1;
    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].phase == 2) issue(j);
    end
    for (int j = 0; j < job_count; j++) wait_done(j);
    repeat (20) @(negedge clk);

    for (int j = 0; j < job_count; j++) begin
      if (jobs[j].converged && !jobs[j].clean) begin
        iteration_sum += jobs[j].iterations;
        iteration_jobs++;
      end
      if (!jobs[j].converged && !jobs[j].aborted && !jobs[j].erased) begin
        limit_jobs++;
        if (jobs[j].member) member_limits++;
      end
    end
    if (both_busy_stalled == 0) fail("both engines never busy under drain backpressure");
    if (midpass_jobs == 0) fail("no decode stopped in mid-pass");
    if (limit_jobs == 0) fail("no decode ran to the iteration limit");
    if (member_limits == 0) fail("no member decode ran to the iteration limit");
    $display("tb_bf: %0d jobs, %0d checks, %0d decodes averaging %0d.%0d iterations", job_count,
             checks, iteration_jobs, iteration_sum / iteration_jobs,
             (10 * iteration_sum / iteration_jobs) % 10);
    $display("tb_bf: %0d mid-pass stops checked, %0d at the limit, %0d cycles both engines busy",
             midpass_jobs, limit_jobs, both_busy_cycles);
    $display("tb_bf: %0d results before the reset in mid-traffic", reset_results);
    $display("tb_bf: %0d members at the limit, none drained", member_limits);
    if (errors != 0) begin
      $display("tb_bf: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_bf: PASS");
    $finish;
  end

endmodule
