module ugr_tb_scoreboard
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
(
    input logic clk,
    input logic block_rst_n,

    input  logic [NUM_CHANS-1:0] cpl_valid,
    output logic [NUM_CHANS-1:0] cpl_ready,
    input  cpl_t [NUM_CHANS-1:0] cpl_data
);

  // settings
  int cpl_ready_pct = 100;

  // expected results
  cpl_expect_t expects[NUM_CHANS][int][$];
  fail_plan_t fail_plan[$];
  logic [STAT_W-1:0] stats_expected[NUM_DIES][STAT_COUNTERS];
  bit stats_known = 0;
  offsets_t model_reads[NUM_CHANS][longint][$];
  logic [AXI_DATA_W-1:0] images[int];

  logic [NUM_CHANS-1:0] ready_random;
  logic [NUM_CHANS-1:0] valid_before;
  logic [NUM_CHANS-1:0] taken_before;
  cpl_t held[NUM_CHANS];
  longint valid_since[NUM_CHANS] = '{default: 0};

  // results
  int completions = 0;
  int status_count[8] = '{default: 0};
  int mismatches = 0;
  int hard_latency_count = 0;
  longint hard_latency_sum = 0;
  longint hard_latency_max = 0;
  longint latency_of_tag[NUM_TAGS] = '{default: 0};
  int chan_completions[NUM_CHANS] = '{default: 0};
  longint last_cpl_cycle[NUM_CHANS] = '{default: 0};
  int epoch_completions[int];
  int stripe_errors = 0;
  int parity_assists = 0;
  int calibrated_count = 0;
  // set by a test that enables calibration, so that a calibrated flag is not an error of itself
  bit cal_enabled = 0;
  // set where the sampled decodes depend on timing, so the flag is checked by its rules only
  bit cal_flags_unknown = 0;
  longint presented_at[NUM_CHANS][int];
  typedef struct {
    int          epoch;
    cpl_status_e status;
    longint      cycle;
    tag_t        tag;
    int          chan;
    int          index;
    cpl_flags_t  flags;
  } cpl_record_t;
  cpl_record_t cpl_log[$];

  assign cpl_ready = ready_random & ~cpl_hold_mask();

  function automatic logic [NUM_CHANS-1:0] cpl_hold_mask();
    logic [NUM_CHANS-1:0] mask;
    for (int c = 0; c < NUM_CHANS; c++) mask[c] = cpl_valid[c] && cpl_hold[cpl_data[c].tag];
    return mask;
  endfunction

  task automatic load(string dir);
    string path;
    int fd;
    int code;
    int line;
    hex_field_t f[$];
    cpl_expect_t item;

    path = $sformatf("%s/cpl.txt", dir);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    line = 0;
    forever begin
      code = read_hex_row(fd, f);
      if (code == -1) break;
      line++;
      if (code != 15 || f[3] > 64'h7 || f[12] > 64'h1f) begin
        tb_error($sformatf(
                 "%s line %0d: %0d fields, status %h, flags %h", path, line, code, f[3], f[12]));
        break;
      end
      item.chan = f[0][1:0];
      item.index = int'(f[1]);
      item.tag = tag_t'(f[2]);
      item.status = cpl_status_e'(f[3][2:0]);
      item.corrected_bits = int'(f[4]);
      item.iterations = int'(f[5]);
      item.steps = int'(f[6]);
      item.offsets = {f[10][7:0], f[9][7:0], f[8][7:0], f[7][7:0]};
      item.epoch = int'(f[11]);
      item.flags = cpl_flags_t'(f[12][4:0]);
      item.image = 32'(f[13]);
      item.care = f[14][7:0];
      expects[item.chan][item.index].push_back(item);
    end
    $fclose(fd);

    load_reads(dir);
    load_fails(dir);
    load_stats(dir);

    path = $sformatf("%s/dram.hex", dir);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    $fclose(fd);
    images.delete();
    $readmemh(path, images);
  endtask

  function automatic longint read_key(int index, int epoch);
    return (longint'(index) << 20) | longint'(epoch);
  endfunction

  // reads.txt: chan index epoch read offsets, the model's reads of each job and epoch
  task automatic load_reads(string dir);
    string path;
    int fd;
    int code;
    int line;
    hex_field_t f[$];
    offsets_t offsets;

    path = $sformatf("%s/reads.txt", dir);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    line = 0;
    forever begin
      code = read_hex_row(fd, f);
      if (code == -1) break;
      line++;
      if (code != 8) begin
        tb_error($sformatf("%s line %0d: %0d fields", path, line, code));
        break;
      end
      offsets = {f[7][7:0], f[6][7:0], f[5][7:0], f[4][7:0]};
      if (int'(f[3]) != model_reads[f[0][1:0]][read_key(int'(f[1]), int'(f[2]))].size())
        tb_error($sformatf("%s line %0d: read %0d out of order", path, line, f[3]));
      model_reads[f[0][1:0]][read_key(int'(f[1]), int'(f[2]))].push_back(offsets);
    end
    $fclose(fd);
  endtask

  // fail.txt: chan index read, reads of a job that the test makes fail
  task automatic load_fails(string dir);
    string path;
    int fd;
    int code;
    hex_field_t f[$];
    fail_plan_t item;

    fail_plan.delete();
    path = $sformatf("%s/fail.txt", dir);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = read_hex_row(fd, f);
      if (code == -1) break;
      if (code != 3) begin
        tb_error($sformatf("%s line %0d: %0d fields", path, fail_plan.size() + 1, code));
        break;
      end
      item.chan  = int'(f[0][1:0]);
      item.index = int'(f[1]);
      item.read  = int'(f[2]);
      item.kind  = INJ_NONE;
      item.arg   = 0;
      item.done  = 0;
      fail_plan.push_back(item);
    end
    $fclose(fd);
  endtask

  // stats.txt: die and its 16 counters, when the model knows every job's outcome
  task automatic load_stats(string dir);
    string path;
    int fd;
    int code;
    hex_field_t f[$];
    int dies;

    stats_known = 0;
    path = $sformatf("%s/stats.txt", dir);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    dies = 0;
    forever begin
      code = read_hex_row(fd, f);
      if (code == -1) break;
      if (code != STAT_COUNTERS + 1 || f[0] >= 64'(NUM_DIES)) begin
        tb_error($sformatf("%s line %0d: %0d fields", path, dies + 1, code));
        break;
      end
      for (int k = 0; k < STAT_COUNTERS; k++) stats_expected[int'(f[0])][k] = STAT_W'(f[k+1]);
      dies++;
    end
    $fclose(fd);
    stats_known = (dies == NUM_DIES);
  endtask

  // The reads of a job must be those of the model for the epoch it reports, and an aborted
  // job's reads a prefix of them. This is what finds a job that mixed the tables of two epochs.
  function automatic void check_reads(string job, int c, int index, int t, int epoch, bit aborted,
                                      bit no_read);
    longint key = read_key(index, epoch);
    int expected;
    // An epoch the model ran no job in, such as epoch 0 before the first commit, has no reads,
    // and neither has a rebuilt or refused target.
    if (!model_reads[c].exists(key)) begin
      if (!aborted && !no_read)
        tb_error($sformatf("%s: reads.txt has no reads for epoch %0d", job, epoch));
      else if (job_reads[t].size() != 0)
        field_mismatch(job, "reads issued", $sformatf("%0d", job_reads[t].size()), $sformatf(
                       "none in epoch %0d", epoch));
      return;
    end
    expected = model_reads[c][key].size();
    if (aborted ? job_reads[t].size() > expected : job_reads[t].size() != expected)
      field_mismatch(job, "reads issued", $sformatf("%0d", job_reads[t].size()), $sformatf(
                     "%s%0d for epoch %0d", aborted ? "at most " : "", expected, epoch));
    foreach (job_reads[t][i]) begin
      if (i >= expected) break;
      if (job_reads[t][i] != model_reads[c][key][i])
        field_mismatch(job, $sformatf("offsets of read %0d", i), offsets_text(job_reads[t][i]),
                       $sformatf("%s (epoch %0d)", offsets_text(model_reads[c][key][i]), epoch));
    end
  endfunction

  // The epoch must be one that was active between acceptance and the first read, since
  // admission falls there, or until the completion for a job that issued no read. An epoch
  // two later than the job's may swap in only after the job has stopped being live.
  function automatic void check_epoch(string job, int t, int epoch);
    longint last = (job_first_read[t] >= 0) ? job_first_read[t] : cycle;
    swap_t  swap;
    if (!epoch_possible(epoch, job_accept_cycle[t], last))
      field_mismatch(job, "epoch", $sformatf("%0d", epoch), $sformatf(
                     "an epoch active between cycles %0d and %0d", job_accept_cycle[t], last));
    if (find_swap(epoch + 2, swap) && swap.hi < job_last_event[t])
      tb_error($sformatf(
               "%s: epoch %0d swapped in by cycle %0d while this job of epoch %0d was live until %0d",
               job,
               epoch + 2,
               swap.hi,
               epoch,
               job_last_event[t]
               ));
  endfunction

  function automatic void retag(int c, int index, tag_t tag);
    foreach (expects[c][index][i]) expects[c][index][i].tag = tag;
  endfunction

  function automatic string describe(int c, int index);
    return $sformatf(
        "channel %0d line %0d (tag %0d, die %0d block %0d page %0d)",
        c,
        index + 1,
        req_lines[c][index].tag,
        req_lines[c][index].req.die,
        req_lines[c][index].req.block,
        req_lines[c][index].req.page
    );
  endfunction

  function automatic void field_mismatch(string job, string field, string seen, string expected);
    mismatches++;
    tb_error($sformatf("%s: %s is %s, expected %s", job, field, seen, expected));
  endfunction

  function automatic void check_data(string job, int t, cpl_expect_t exp);
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] seen;
    logic [AXI_DATA_W-1:0] expected;
    int bad = 0;

    if (exp.image == NO_IMAGE) begin
      if (words_written[t] != '0) field_mismatch(job, "DRAM writes", "present", "none");
      return;
    end
    if (words_written[t] != '1)
      field_mismatch(job, "DRAM words written", $sformatf("%0d", $countones(words_written[t])),
                     $sformatf("%0d", IMAGE_WORDS));
    if (word_rewrites[t] != 0)
      field_mismatch(job, "DRAM words written twice", $sformatf("%0d", word_rewrites[t]), "0");
    for (int w = 0; w < IMAGE_WORDS; w++) begin
      if (w < USER_WORDS)
        addr = {data_base[AXI_ADDR_W-1:12], 12'h0} + AXI_ADDR_W'(t * DATA_STRIDE + w * 32);
      else addr = {meta_base[AXI_ADDR_W-1:5], 5'h0} + AXI_ADDR_W'(t * META_STRIDE);
      seen = dram_mem.exists(addr >> WORD_SHIFT) ? dram_mem[addr>>WORD_SHIFT] : 'x;
      expected = images.exists(int'(exp.image) * IMAGE_WORDS + w) ?
          images[int'(exp.image)*IMAGE_WORDS+w] : 'x;
      if (seen !== expected) begin
        if (bad < 4)
          tb_error($sformatf(
                   "%s: DRAM word %0d at %h is %h, image %0d has %h",
                   job,
                   w,
                   addr,
                   seen,
                   exp.image,
                   expected
                   ));
        bad++;
      end
    end
    if (bad > 0) field_mismatch(job, "DRAM words differing", $sformatf("%0d", bad), "0");
  endfunction

  // every field the model cares about, on the first cycle the completion is presented
  function automatic void check(int c, cpl_t cpl);
    int t = int'(cpl.tag);
    int index;
    string job;
    cpl_expect_t exp;
    int choice = -1;
    cpl_flags_t flags_expected;
    stripe_t stripe;

    if (!tag_live[t]) begin
      tb_error($sformatf("channel %0d: completion of tag %0d, which is not in flight", c, t));
      return;
    end
    if (job_chan[t] != c) begin
      tb_error($sformatf(
               "channel %0d: completion of tag %0d, whose job is on channel %0d", c, t, job_chan[t]
               ));
      return;
    end
    index = job_index[t];
    job   = describe(c, index);
    if (!expects[c].exists(index) || expects[c][index].size() == 0) begin
      tb_error($sformatf("%s: no expected completion", job));
      return;
    end
    // the line of the reported epoch, and of the reported status where the model gives two
    foreach (expects[c][index][i]) begin
      if (expects[c][index].size() == 1 || expects[c][index][i].epoch == int'(cpl.epoch)) begin
        if (choice < 0 || expects[c][index][i].status == cpl.status) choice = i;
      end
    end
    if (choice < 0) begin
      field_mismatch(job, "epoch", $sformatf("%0d", cpl.epoch), "one of the expected lines");
      return;
    end
    exp = expects[c][index][choice];

    if (exp.tag != cpl.tag) tb_error($sformatf("%s: cpl.txt names tag %0d", job, exp.tag));
    if (exp.care[CARE_STATUS] && cpl.status != exp.status)
      field_mismatch(job, "status", status_name(cpl.status), status_name(exp.status));
    if (exp.care[CARE_CORRECTED] && int'(cpl.corrected_bits) != exp.corrected_bits)
      field_mismatch(job, "corrected_bits", $sformatf("%0d", cpl.corrected_bits), $sformatf(
                     "%0d", exp.corrected_bits));
    if (exp.care[CARE_ITERATIONS] && int'(cpl.iterations) != exp.iterations)
      field_mismatch(job, "iterations", $sformatf("%0d", cpl.iterations), $sformatf(
                     "%0d", exp.iterations));
    if (exp.care[CARE_STEPS] && int'(cpl.steps) != exp.steps)
      field_mismatch(job, "steps", $sformatf("%0d", cpl.steps), $sformatf("%0d", exp.steps));
    if (exp.care[CARE_OFFSETS] && cpl.final_offsets != exp.offsets)
      field_mismatch(job, "final_offsets", offsets_text(cpl.final_offsets), offsets_text(exp.offsets
                     ));
    if (exp.care[CARE_EPOCH] && int'(cpl.epoch) != exp.epoch)
      field_mismatch(job, "epoch", $sformatf("%0d", cpl.epoch), $sformatf("%0d", exp.epoch));
    flags_expected = exp.flags;
    if (xfer_error_sent[t]) flags_expected.xfer_error = 1'b1;
    if (cal_flags_unknown) flags_expected.calibrated = cpl.flags.calibrated;
    if ((exp.care[CARE_FLAGS] || xfer_error_sent[t]) && cpl.flags != flags_expected)
      field_mismatch(job, "flags", flags_text(cpl.flags), flags_text(flags_expected));
    // a sample is added only after a good verdict, and only while calibration runs
    if (cpl.flags.calibrated && (!cal_enabled || cpl.status != CPL_SOFT))
      field_mismatch(job, "calibrated flag", $sformatf(
                     "set on %s, calibration %s",
                     status_name(
                         cpl.status
                     ),
                     cal_enabled ? "enabled" : "never enabled"
                     ), "set on SOFT completions only");
    stripe = req_lines[c][index].req.stripe;
    check_stripe(job, t, cpl, stripe, exp);

    // the job's writes and reads have all ended before its completion
    if (bursts_open[t] != 0)
      tb_error($sformatf(
               "%s: completion presented with %0d write bursts unanswered", job, bursts_open[t]));
    if (read_busy[t])
      tb_error($sformatf(
               "%s: completion presented while read %0d.%0d is owed on channel %0d",
               job,
               read_busy_id[t].gen,
               t,
               read_busy_chan[t]
               ));
    if (exp.care[CARE_DATA]) check_data(job, t, exp);
    check_reads(job, c, index, t, int'(cpl.epoch), cpl.status == CPL_ABORTED,
                stripe.role == ROLE_TARGET && (exp.status == CPL_PARITY || exp.flags.stripe_error));
    check_epoch(job, t, epoch_count_of(int'(cpl.epoch)));
    check_abort(job, t, cpl);

    // latency of codewords decided by their stage-H read
    if ((cpl.status == CPL_CLEAN || cpl.status == CPL_HARD) && reads_done[t] == 1) begin
      latency_of_tag[t] = valid_since[c] - first_read_end[t];
      hard_latency_count++;
      hard_latency_sum += latency_of_tag[t];
      if (latency_of_tag[t] > hard_latency_max) hard_latency_max = latency_of_tag[t];
    end
  endfunction

  // Rules of the stripe roles that hold whatever the model expects. A rebuilt target reads
  // nothing, reports zero counts and offsets and must have its image in DRAM.
  function automatic void check_stripe(string job, int t, cpl_t cpl, stripe_t stripe,
                                       cpl_expect_t exp);
    if (stripe.role == ROLE_NONE && (cpl.flags.stripe_error || cpl.flags.parity_assist))
      field_mismatch(job, "flags of a job without a stripe role", flags_text(cpl.flags),
                     "neither stripe_error nor parity_assist");
    if (stripe.role != ROLE_TARGET && (cpl.status == CPL_PARITY || cpl.flags.parity_assist))
      field_mismatch(job, "result of a job that is not a target", $sformatf(
                     "%s with %s", status_name(cpl.status), flags_text(cpl.flags)),
                     "no PARITY status and no parity_assist");
    if (cpl.status != CPL_PARITY) return;
    if (cpl.corrected_bits != '0 || cpl.iterations != '0 || cpl.steps != '0 ||
        cpl.final_offsets != '0)
      field_mismatch(job, "counts of a PARITY completion", $sformatf(
                     "corrected %0d iterations %0d steps %0d offsets %s",
                     cpl.corrected_bits,
                     cpl.iterations,
                     cpl.steps,
                     offsets_text(
                         cpl.final_offsets
                     )
                     ), "all zero");
    if (job_reads[t].size() != 0)
      field_mismatch(job, "reads of a rebuilt target", $sformatf("%0d", job_reads[t].size()),
                     "none");
    if (!exp.care[CARE_DATA] || exp.image == NO_IMAGE)
      tb_error($sformatf("%s: completed PARITY and cpl.txt gives no image to check", job));
  endfunction

  // An aborted job reports the steps taken and the offsets of its last read issued. Whether a
  // job may end ABORTED at all follows from where the test found it at the abort.
  function automatic void check_abort(string job, int t, cpl_t cpl);
    offsets_t last_offsets = '0;
    int steps = (job_reads[t].size() > 0) ? job_reads[t].size() - 1 : 0;
    if (cpl.status == CPL_ABORTED) begin
      if (job_reads[t].size() > 0) last_offsets = job_reads[t][$];
      if (int'(cpl.steps) != steps)
        field_mismatch(job, "steps of an aborted job", $sformatf("%0d", cpl.steps), $sformatf(
                       "%0d", steps));
      if (cpl.final_offsets != last_offsets)
        field_mismatch(job, "offsets of an aborted job", offsets_text(cpl.final_offsets),
                       offsets_text(last_offsets));
      if (abort_class[t] == ABORT_NOT_IN_FLIGHT)
        field_mismatch(job, "status", "ABORTED", "a real result, no abort found the job in flight");
      if (abort_class[t] == ABORT_PAST_VERDICT)
        field_mismatch(job, "status", "ABORTED", "its real result, it was past its verdict");
    end else if (abort_class[t] == ABORT_MUST) begin
      field_mismatch(job, "status", status_name(cpl.status),
                     "ABORTED, it was before its verdict at the abort");
    end
  endfunction

  function automatic void retire(int c, cpl_t cpl);
    int t = int'(cpl.tag);
    completions++;
    chan_completions[c]++;
    last_cpl_cycle[c] = cycle;
    if (!epoch_completions.exists(int'(cpl.epoch))) epoch_completions[int'(cpl.epoch)] = 0;
    epoch_completions[int'(cpl.epoch)]++;
    cpl_log.push_back('{epoch: int'(cpl.epoch), status: cpl_status_e'(cpl.status), cycle: cycle,
                      tag: cpl.tag, chan: c, index: job_index[t], flags: cpl.flags});
    cpl_count++;
    status_count[cpl.status]++;
    if (cpl.flags.stripe_error) stripe_errors++;
    if (cpl.flags.parity_assist) parity_assists++;
    if (cpl.flags.calibrated) calibrated_count++;
    if (!tag_live[t] || job_chan[t] != c) return;
    line_state[c][job_index[t]] = LINE_DONE;
    tag_done_cycle[t] = cycle;
    tag_live[t] = 0;
    tag_claimed[t] = 0;
    in_flight--;
  endfunction

  // every line presented and every job completed exactly once
  function automatic void final_check();
    for (int c = 0; c < NUM_CHANS; c++) begin
      foreach (line_state[c][i]) begin
        case (line_state[c][i])
          LINE_DONE: ;
          LINE_DROPPED: ;
          LINE_LIVE: tb_error($sformatf("%s: accepted and never completed", describe(c, i)));
          default: tb_error($sformatf("%s: never accepted", describe(c, i)));
        endcase
      end
    end
  endfunction

  function automatic longint last_completion();
    longint last = 0;
    foreach (last_cpl_cycle[c]) if (last_cpl_cycle[c] > last) last = last_cpl_cycle[c];
    return last;
  endfunction

  function automatic int completions_after(int epoch, cpl_status_e status, longint after);
    int count = 0;
    foreach (cpl_log[i])
    if (cpl_log[i].epoch == epoch && cpl_log[i].status == status && cpl_log[i].cycle > after)
      count++;
    return count;
  endfunction

  function automatic longint average_latency();
    return (hard_latency_count > 0) ? hard_latency_sum / longint'(hard_latency_count) : 0;
  endfunction

  function automatic string latency_report();
    return $sformatf(
        "hard latency: codewords %0d average %0d maximum %0d cycles",
        hard_latency_count,
        average_latency(),
        hard_latency_max
    );
  endfunction

  initial begin
    logic taken;
    ready_random = '0;
    valid_before = '0;
    taken_before = '0;

    forever begin
      @(posedge clk);
      if (!block_rst_n) begin
        valid_before = '0;
        taken_before = '0;
        ready_random <= '0;
        continue;
      end
      for (int c = 0; c < NUM_CHANS; c++) begin
        if (valid_before[c] && !taken_before[c] && (!cpl_valid[c] || cpl_data[c] != held[c]))
          tb_error($sformatf(
                   "channel %0d: completion %h changed to %h%s before it was taken",
                   c,
                   held[c],
                   cpl_data[c],
                   cpl_valid[c] ? "" : " and valid fell"
                   ));
        held[c] = cpl_data[c];
        if (cpl_valid[c] && (!valid_before[c] || taken_before[c])) begin
          valid_since[c] = cycle;
          if (tag_live[cpl_data[c].tag] && job_chan[cpl_data[c].tag] == c)
            presented_at[c][job_index[cpl_data[c].tag]] = cycle;
          check(c, cpl_data[c]);
        end
        taken = cpl_valid[c] && cpl_ready[c];
        if (taken) retire(c, cpl_data[c]);
        valid_before[c] = cpl_valid[c];
        taken_before[c] = taken;
        ready_random[c] <= ($urandom_range(99) < cpl_ready_pct);
      end
    end
  end

endmodule
