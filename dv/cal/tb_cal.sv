module tb_cal;
  import ugr_pkg::*;

  localparam int unsigned LINES_MAX = 16384;
  localparam int unsigned WORDS = LINE_W / 32;
  localparam int unsigned INIT_CYCLES = 200;
  localparam int unsigned INIT_ROWS = CAL_ROWS;
  localparam int unsigned INIT_LATE = 2;
  localparam int unsigned STORM_LEAD = 4;
  localparam int unsigned BIN_READ_CYCLES = 40;
  localparam int unsigned APPLY_CYCLES = 400;
  localparam int unsigned CLEAR_CYCLES = 40;
  localparam int unsigned BUSY_DELAY = 2;
  localparam int unsigned FLAG_WINDOW = 8;
  localparam logic [31:0] RANDOM = 32'hFFFF_FFFF;

  typedef struct {
    tag_t tag;
    int   cycle;
  } flag_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                             init_done;
  cal_cfg_t                         cfg = '0;
  logic                             apply_valid = 1'b0;
  logic            [NUM_PTYPES-1:0] apply_mask = '0;
  logic                             clear_valid = 1'b0;
  logic            [NUM_PTYPES-1:0] clear_mask = '0;
  logic                             samples_clear = 1'b0;
  soft_cfg_t       [NUM_PTYPES-1:0] shadow_cfg = '0;
  epoch_t                           epoch_active = '0;
  soft_cfg_vec_t                    seq_cfg = '0;
  cal_status_t                      status;
  cal_record_vec_t                  records;
  logic                             bin_rd_valid = 1'b0;
  cal_bin_rd_t                      bin_rd = '0;
  logic                             bin_rd_ready;
  logic                             bin_rvalid;
  logic            [ CAL_BIN_W-1:0] bin_rdata;
  logic                             llr_wr_valid;
  cal_llr_wr_t                      llr_wr;
  logic                             ms_req_valid = 1'b0;
  logic                             ms_req_ready = 1'b0;
  ms_req_t                          ms_req = '0;
  logic                             col_valid = 1'b0;
  cal_col_t                         col = '0;
  logic                             pair_valid = 1'b0;
  dec_pair_t                        pair = '0;
  logic                             verdict_valid = 1'b0;
  verdict_t                         verdict = '0;
  logic                             out_cmd_valid = 1'b0;
  logic                             out_cmd_ready = 1'b0;
  out_cmd_t                         out_cmd = '0;
  logic                             calibrated_valid;
  tag_t                             calibrated_tag;

  ugr_cal u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cal_init_done           (init_done),
      .regs_cal_cfg            (cfg),
      .regs_cal_apply_valid    (apply_valid),
      .regs_cal_apply_mask     (apply_mask),
      .regs_cal_clear_valid    (clear_valid),
      .regs_cal_clear_mask     (clear_mask),
      .regs_cal_samples_clear  (samples_clear),
      .regs_cal_shadow_soft_cfg(shadow_cfg),
      .regs_epoch_active       (epoch_active),
      .regs_seq_soft_cfg       (seq_cfg),
      .cal_regs_status         (status),
      .cal_regs_record         (records),
      .regs_cal_bin_rd_valid   (bin_rd_valid),
      .regs_cal_bin_rd         (bin_rd),
      .cal_regs_bin_rd_ready   (bin_rd_ready),
      .cal_regs_bin_rvalid     (bin_rvalid),
      .cal_regs_bin_rdata      (bin_rdata),
      .cal_regs_llr_wr_valid   (llr_wr_valid),
      .cal_regs_llr_wr         (llr_wr),
      .seq_ms_req_valid        (ms_req_valid),
      .ms_seq_req_ready        (ms_req_ready),
      .seq_ms_req              (ms_req),
      .llr_cal_col_valid       (col_valid),
      .llr_cal_col             (col),
      .verify_cal_pair_valid   (pair_valid),
      .verify_cal_pair         (pair),
      .verify_seq_verdict_valid(verdict_valid),
      .verify_seq_verdict      (verdict),
      .seq_out_cmd_valid       (out_cmd_valid),
      .out_seq_cmd_ready       (out_cmd_ready),
      .seq_out_cmd             (out_cmd),
      .cal_seq_calibrated_valid(calibrated_valid),
      .cal_seq_calibrated_tag  (calibrated_tag)
  );

  // stimulus files
  logic        [3*LINE_W-1:0] col_mem               [LINES_MAX];
  line_t                      word_mem              [LINES_MAX];

  int                         cycle = 0;
  int                         errors = 0;
  int                         seed = 0;
  int                         phase = 0;
  int                         line_number = 0;
  string                      op_line;

  flag_t                      flags                 [        $];
  cal_llr_wr_t                llr_seen              [        $];
  logic                       apply_window = 1'b0;
  logic                       init_done_seen = 1'b0;

  // counts reported at the end
  int                         n_samples = 0;
  int                         n_flags = 0;
  int                         n_bins = 0;
  int                         n_rows = 0;
  int                         n_applies = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // outputs seen
  always @(posedge clk) begin
    if (rst_n && init_done_seen && init_done !== 1'b1) fail("cal_init_done fell after reset");
    init_done_seen <= rst_n && (init_done_seen || init_done === 1'b1);
    if (rst_n && calibrated_valid) flags.push_back('{calibrated_tag, cycle});
    if (rst_n && llr_wr_valid) begin
      if (!apply_window)
        fail($sformatf(
             "LLR row write of ptype %0d bucket %0d with no apply", llr_wr.ptype, llr_wr.bucket));
      llr_seen.push_back(llr_wr);
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 30)
      $display(
          "tb_cal ERROR seed %0d phase %0d op %0d (%s) cycle %0d: %s",
          seed,
          phase,
          line_number,
          op_line,
          cycle,
          what
      );
    if ($test$plusargs("stop_on_error")) begin
      $display("tb_cal FAIL stopped at the first error");
      $finish;
    end
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < WORDS; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  // drivers
  task automatic load(tag_t tag, int slot, int ptype, int bucket);
    ms_req_t request;
    request = ms_req_t'({$urandom, $urandom});
    request.tag = tag;
    request.slot = slot_t'(slot);
    request.ptype = PTYPE_W'(ptype);
    request.bucket = BUCKET_W'(bucket);
    ms_req_valid <= 1'b1;
    ms_req <= request;
    ms_req_ready <= $urandom_range(0, 2) != 0;
    forever begin
      step();
      if (ms_req_ready) break;
      ms_req_ready <= ($urandom_range(0, 1) == 0) ? 1'b0 : 1'b1;
    end
    ms_req_valid <= 1'b0;
    ms_req_ready <= 1'($urandom_range(0, 1));
    ms_req <= ms_req_t'({$urandom, $urandom});
  endtask

  task automatic columns(tag_t tag, int count, logic [31:0] first);
    logic gaps = 1'($urandom_range(0, 1));
    for (int c = 0; c < count; c++) begin
      cal_col_t column;
      if (gaps) begin
        col_valid <= 1'b0;
        step($urandom_range(0, 2));
      end
      column.tag  = tag;
      column.col  = COL_W'(c);
      column.last = (c == count - 1);
      if (first == RANDOM) begin
        column.hard = random_line();
        column.diff = {random_line(), random_line()};
      end else begin
        column.hard = col_mem[first+c][LINE_W-1:0];
        column.diff = col_mem[first+c][3*LINE_W-1:LINE_W];
      end
      col_valid <= 1'b1;
      col <= column;
      step();
    end
    col_valid <= 1'b0;
    col <= cal_col_t'({random_line(), random_line(), random_line(), 32'($urandom)});
  endtask

  function automatic dec_pair_t make_pair(tag_t tag, int index, int count, logic [31:0] first);
    dec_pair_t value;
    value = dec_pair_t'({random_line(), random_line(), 32'($urandom), 32'($urandom)});
    value.tag = tag;
    value.pair = pair_t'(index);
    value.cols_valid = {2 * index + 1 < count, 1'b1};
    value.last = (index == (count + 1) / 2 - 1);
    if (first != RANDOM) begin
      value.data[0] = word_mem[first+2*index];
      if (2 * index + 1 < count) value.data[1] = word_mem[first+2*index+1];
    end
    return value;
  endfunction

  // pairs of one tag, or of two tags mixed at random
  task automatic drain(tag_t tag, int count, logic [31:0] first, logic two = 1'b0,
                       tag_t other_tag = '0, int other_count = 0, logic [31:0] other_first = 0);
    int   pairs = (count + 1) / 2;
    int   other_pairs = two ? (other_count + 1) / 2 : 0;
    int   sent = 0;
    int   other_sent = 0;
    logic gaps = 1'($urandom_range(0, 1));
    while (sent < pairs || other_sent < other_pairs) begin
      logic pick_other;
      if (gaps && $urandom_range(0, 3) == 0) begin
        pair_valid <= 1'b0;
        step();
        continue;
      end
      pick_other = other_sent < other_pairs && (sent == pairs || $urandom_range(0, 1) == 1);
      pair_valid <= 1'b1;
      if (pick_other) begin
        pair <= make_pair(other_tag, other_sent, other_count, other_first);
        other_sent++;
      end else begin
        pair <= make_pair(tag, sent, count, first);
        sent++;
      end
      step();
    end
    pair_valid <= 1'b0;
    pair <= make_pair(tag, 0, 2, RANDOM);
  endtask

  // verdict of ugr_verify from the converged, syndrome and CRC bits of the model
  function automatic verdict_t make_verdict(tag_t tag, logic [2:0] checks);
    verdict_t value;
    value = verdict_t'({$urandom, $urandom});
    value.tag = tag;
    value.syndrome_ok = checks[1];
    value.crc_ok = checks[0];
    value.success = &checks;
    return value;
  endfunction

  task automatic give_verdict(tag_t tag, logic success, logic flag, logic [2:0] checks);
    verdict_t value;
    int verdict_cycle;
    value = make_verdict(tag, checks);
    if (value.success !== success)
      $fatal(
          1, "tb_cal: verdict line %0d with success %0d and checks %b", line_number, success, checks
      );
    verdict_valid <= 1'b1;
    verdict <= value;
    step();
    verdict_cycle = cycle;
    verdict_valid <= 1'b0;
    verdict <= verdict_t'({$urandom, $urandom});
    step(FLAG_WINDOW);
    if (flag) begin
      n_samples++;
      if (flags.size() == 0) fail($sformatf("no calibrated flag for tag %0d", tag));
      else begin
        flag_t seen = flags.pop_front();
        if (seen.tag != tag || seen.cycle != verdict_cycle + 1)
          fail($sformatf(
               "calibrated flag expected tag %0d one cycle after the verdict, seen tag %0d %0d cycles after",
               tag,
               seen.tag,
               seen.cycle - verdict_cycle
               ));
        else n_flags++;
      end
    end
    while (flags.size() != 0) begin
      flag_t seen = flags.pop_front();
      fail($sformatf(
           "calibrated flag of tag %0d not expected (verdict of tag %0d, success %0d)",
           seen.tag,
           tag,
           success
           ));
    end
  endtask

  task automatic complete(tag_t tag, logic [2:0] cpl_status);
    out_cmd_t value;
    value = out_cmd_t'({random_line(), random_line()});
    value.cpl.tag = tag;
    value.cpl.status = cpl_status_e'(cpl_status);
    out_cmd_valid <= 1'b1;
    out_cmd <= value;
    out_cmd_ready <= 1'($urandom_range(0, 1));
    forever begin
      step();
      if (out_cmd_ready) break;
      out_cmd_ready <= 1'b1;
    end
    out_cmd_valid <= 1'b0;
    out_cmd_ready <= 1'($urandom_range(0, 1));
  endtask

  task automatic read_bin(int ptype, int bucket, int index, output logic [CAL_BIN_W-1:0] value);
    int waited = 0;
    bin_rd_valid <= 1'b1;
    bin_rd <= '{ptype: PTYPE_W'(ptype), bucket: BUCKET_W'(bucket), bin: CAL_BIN_INDEX_W'(index)};
    forever begin
      step();
      waited++;
      if (bin_rd_ready) break;
      if (waited > BIN_READ_CYCLES) begin
        fail($sformatf("bin read of row %0d/%0d bin %0d not accepted", ptype, bucket, index));
        break;
      end
    end
    bin_rd_valid <= 1'b0;
    bin_rd <= cal_bin_rd_t'($urandom);
    value = 'x;
    while (waited <= BIN_READ_CYCLES) begin
      if (bin_rvalid) begin
        value = bin_rdata;
        break;
      end
      step();
      waited++;
    end
    if (waited > BIN_READ_CYCLES)
      fail($sformatf(
           "bin read of row %0d/%0d bin %0d without data in %0d cycles",
           ptype,
           bucket,
           index,
           BIN_READ_CYCLES
           ));
    step();
  endtask

  task automatic check_bins(int ptype, int bucket, logic [CAL_BIN_W-1:0] expected[CAL_BINS]);
    for (int index = 0; index < CAL_BINS; index++) begin
      logic [CAL_BIN_W-1:0] value;
      read_bin(ptype, bucket, index, value);
      n_bins++;
      if (value !== expected[index])
        fail($sformatf(
             "row ptype %0d bucket %0d bin %0d (b %0d, r %0d) expected %0d seen %0d",
             ptype,
             bucket,
             index,
             index / 8,
             index % 8,
             expected[index],
             value
             ));
    end
    n_rows++;
  endtask

  task automatic wait_busy(string name, int limit, logic clear);
    int waited = 0;
    step(BUSY_DELAY);
    if ((clear ? status.clear_busy : status.busy) !== 1'b1)
      fail($sformatf("%s not busy %0d cycles after its start", name, BUSY_DELAY));
    while ((clear ? status.clear_busy : status.busy) !== 1'b0 && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s still busy after %0d cycles", name, limit));
  endtask

  task automatic read_llr(int fd, int rows, ref cal_llr_wr_t expected[$]);
    for (int index = 0; index < rows; index++) begin
      string text;
      int ptype, bucket;
      logic [LLR_W*NUM_REGIONS-1:0] row;
      void'($fgets(text, fd));
      line_number++;
      if ($sscanf(text, "llr %h %h %h", ptype, bucket, row) != 3)
        $fatal(1, "tb_cal: bad llr line %0d", line_number);
      expected.push_back('{ptype: PTYPE_W'(ptype), bucket: BUCKET_W'(bucket), row: row});
    end
  endtask

  task automatic apply(int fd, int mask, int written, int skipped, int ptypes, int rows,
                       int scale_after, int minimum_after);
    cal_llr_wr_t expected[$];
    read_llr(fd, rows, expected);
    run_apply(mask, expected, written, skipped, ptypes, scale_after, minimum_after);
  endtask

  task automatic run_apply(int mask, cal_llr_wr_t expected[$], int written, int skipped, int ptypes,
                           int scale_after, int minimum_after);
    n_applies++;
    llr_seen.delete();
    apply_window = 1'b1;
    apply_valid <= 1'b1;
    apply_mask  <= NUM_PTYPES'(mask);
    step();
    apply_valid <= 1'b0;
    apply_mask  <= NUM_PTYPES'($urandom);
    step();

    // the scale and minimum are latched at the start
    // The minimum is set through its bits of cal_cfg_t because Verible parses the name min as a
    // keyword.
    cfg.scale <= CAL_SCALE_W'(scale_after);
    cfg[CAL_MIN_W-1:0] <= CAL_MIN_W'(minimum_after);
    wait_busy("apply", APPLY_CYCLES, 1'b0);
    step(2);
    apply_window = 1'b0;
    if (llr_seen.size() != expected.size())
      fail($sformatf(
           "apply of mask %h wrote %0d rows, expected %0d", mask, llr_seen.size(), expected.size()
           ));
    for (int index = 0; index < expected.size() && index < llr_seen.size(); index++) begin
      if (llr_seen[index] != expected[index]) begin
        string want = row_text(expected[index].row);
        string seen = row_text(llr_seen[index].row);
        fail($sformatf(
             "apply row write %0d expected ptype %0d bucket %0d row%s, seen %0d %0d row%s",
             index,
             expected[index].ptype,
             expected[index].bucket,
             want,
             llr_seen[index].ptype,
             llr_seen[index].bucket,
             seen
             ));
      end
    end
    if (int'(status.rows_written) != written || int'(status.rows_skipped) != skipped ||
        int'(status.ptypes_skipped) != ptypes)
      fail($sformatf(
           "apply of mask %h status written %0d skipped %0d ptypes %b, expected %0d %0d %b",
           mask,
           status.rows_written,
           status.rows_skipped,
           status.ptypes_skipped,
           written,
           skipped,
           NUM_PTYPES'(ptypes)
           ));
  endtask

  function automatic string row_text(llr_row_t row);
    string text;
    text = "";
    for (int r = 0; r < NUM_REGIONS; r++) begin
      llr_t entry;
      entry = row[r];
      text  = {text, $sformatf(" %0d", int'(entry))};
    end
    return text;
  endfunction

  task automatic clear(int mask);
    clear_valid <= 1'b1;
    clear_mask  <= NUM_PTYPES'(mask);
    step();
    clear_valid <= 1'b0;
    clear_mask  <= NUM_PTYPES'($urandom);
    wait_busy("clear", CLEAR_CYCLES, 1'b1);
    step(2);
  endtask

  // many short samples back to back, for the saturation of the sample counters
  task automatic burst(int count, tag_t tag, int slot, int ptype, int bucket, int cols,
                       logic [31:0] first_col, logic [31:0] first_word, logic success, int gap,
                       logic [2:0] checks);
    for (int index = 0; index < count; index++) begin
      verdict_t value;
      load(tag, slot, ptype, bucket);
      for (int c = 0; c < cols; c++) begin
        col_valid <= 1'b1;
        col <= '{
            tag: tag,
            col: COL_W'(c),
            last: c == cols - 1,
            hard: col_mem[first_col+c][LINE_W-1:0],
            diff: col_mem[first_col+c][3*LINE_W-1:LINE_W]
        };
        step();
      end
      col_valid <= 1'b0;
      for (int p = 0; p < (cols + 1) / 2; p++) begin
        pair_valid <= 1'b1;
        pair <= make_pair(tag, p, cols, first_word);
        step();
      end
      pair_valid <= 1'b0;
      value = make_verdict(tag, checks);
      if (value.success !== success)
        $fatal(
            1, "tb_cal: burst line %0d with success %0d and checks %b", line_number, success, checks
        );
      verdict_valid <= 1'b1;
      verdict <= value;
      step();
      verdict_valid <= 1'b0;
      step(gap);
    end
    step(FLAG_WINDOW);
    if (flags.size() != (success ? count : 0))
      fail($sformatf(
           "%0d calibrated flags after %0d samples, expected %0d",
           flags.size(),
           count,
           success ? count : 0
           ));
    flags.delete();
  endtask

  // samples, a clear, an apply and bin reads at once on rows that none of the others touches
  // The clear comes first, while the first sample loads, because dense two-column samples could
  // hold it past its bound, which the system's samples, a decode apart, never do.
  task automatic storm(int fd, logic [31:0] f[18]);
    cal_llr_wr_t                 expected    [       $];
    logic        [CAL_BIN_W-1:0] row_expected[CAL_BINS];
    logic                        done = 1'b0;
    string                       text;
    int                          read_ptype;
    int                          read_bucket;
    read_llr(fd, f[16], expected);
    void'($fgets(text, fd));
    line_number++;
    if ($sscanf(
            text,
            "bins %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            read_ptype,
            read_bucket,
            row_expected[0],
            row_expected[1],
            row_expected[2],
            row_expected[3],
            row_expected[4],
            row_expected[5],
            row_expected[6],
            row_expected[7],
            row_expected[8],
            row_expected[9],
            row_expected[10],
            row_expected[11],
            row_expected[12],
            row_expected[13],
            row_expected[14],
            row_expected[15]
        ) != 18)
      $fatal(1, "tb_cal: bad bins line %0d after storm", line_number);
    fork
      begin
        step(STORM_LEAD);
        burst(f[0], TAG_W'(f[1]), f[2], f[3], f[4], f[5], f[6], f[7], 1'b1, f[8], 3'b111);
      end
      begin
        while (!done) begin
          logic [CAL_BIN_W-1:0] value;
          int index = $urandom_range(0, CAL_BINS - 1);
          read_bin(read_ptype, read_bucket, index, value);
          n_bins++;
          if (value !== row_expected[index])
            fail($sformatf(
                 "bin read during the apply, ptype %0d bucket %0d bin %0d expected %0d seen %0d",
                 read_ptype,
                 read_bucket,
                 index,
                 row_expected[index],
                 value
                 ));
          step($urandom_range(0, 2));
        end
      end
      begin
        clear(f[9]);
        run_apply(f[12], expected, f[13], f[14], f[15], int'(cfg.scale), int'(cfg[CAL_MIN_W-1:0]));
        done = 1'b1;
      end
    join
  endtask

  // rows are cleared one per cycle after reset, so init done comes no earlier than the last row
  task automatic reset_dut();
    int waited;
    rst_n <= 1'b0;
    step(5);
    if (init_done !== 1'b0) fail("cal_init_done high in reset");
    rst_n <= 1'b1;
    step();
    for (waited = 0; init_done !== 1'b1; waited++) begin
      if (waited > INIT_CYCLES) begin
        fail($sformatf("cal_init_done low %0d cycles after reset", INIT_CYCLES));
        break;
      end
      if (waited < INIT_ROWS && status.clear_busy !== 1'b1)
        fail($sformatf("clear_busy low %0d cycles after reset", waited + 1));
      step();
    end
    if (waited < INIT_ROWS || waited > INIT_ROWS + INIT_LATE)
      fail($sformatf(
           "cal_init_done %0d cycles after reset, expected %0d to %0d",
           waited + 1,
           INIT_ROWS + 1,
           INIT_ROWS + INIT_LATE + 1
           ));
    if (status.clear_busy !== 1'b0) fail("clear_busy high at cal_init_done");
    flags.delete();
    step(2);
  endtask

  // interpreter of ops.txt
  task automatic run(string dir);
    int fd;
    string name;
    logic [31:0] f[18];
    fd = $fopen({dir, "/ops.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_cal: FAIL no %s/ops.txt", dir);
    $readmemh({dir, "/cols.hex"}, col_mem);
    $readmemh({dir, "/words.hex"}, word_mem);
    while (!$feof(
        fd
    )) begin
      int fields;
      if ($fgets(op_line, fd) == 0) break;
      line_number++;
      if (op_line.len() > 0 && op_line[op_line.len()-1] == "\n")
        op_line = op_line.substr(0, op_line.len() - 2);
      if (op_line.len() == 0) continue;
      fields = $sscanf(
          op_line,
          "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          name,
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15],
          f[16],
          f[17]
      );
      // scanning stops with -1 at the end of a short line, after the fields it found
      if (fields == 0) $fatal(1, "tb_cal: unparsed line %0d", line_number);
      case (name)
        "phase": phase = f[0];
        "cfg": begin
          cfg.enable <= f[0][0];
          cfg.k <= CAL_K_W'(f[1]);
          cfg.age <= CAL_AGE_W'(f[2]);
          cfg.scale <= CAL_SCALE_W'(f[3]);
          cfg[CAL_MIN_W-1:0] <= CAL_MIN_W'(f[4]);
          step();
        end
        "shadow": begin
          shadow_cfg[f[0]] <= '{pairs: SOFT_PAIRS_W'(f[1]), step: STROBE_STEP_W'(f[2])};
          step();
        end
        "seqcfg": begin
          seq_cfg[f[0]][f[1]] <= '{pairs: SOFT_PAIRS_W'(f[2]), step: STROBE_STEP_W'(f[3])};
          step();
        end
        "active": begin
          epoch_active <= '{slot: SLOT_W'(f[0]), number: epoch_active.number + 1'b1};
          step();
        end
        "load": load(TAG_W'(f[0]), f[1], f[2], f[3]);
        "cols": columns(TAG_W'(f[0]), f[1], f[2]);
        "drain": drain(TAG_W'(f[0]), f[1], f[2]);
        "drain2": drain(TAG_W'(f[0]), f[1], f[2], 1'b1, TAG_W'(f[3]), f[4], f[5]);
        "verdict": give_verdict(TAG_W'(f[0]), f[1][0], f[2][0], f[3][2:0]);
        "out": complete(TAG_W'(f[0]), f[1][2:0]);
        "wait": step(f[0]);
        "bins": begin
          logic [CAL_BIN_W-1:0] expected[CAL_BINS];
          for (int index = 0; index < CAL_BINS; index++) expected[index] = f[2+index];
          check_bins(f[0], f[1], expected);
        end
        "status": begin
          if (int'(status.added) != f[0] || int'(status.dropped) != f[1])
            fail($sformatf(
                 "samples added %0d dropped %0d, expected %0d %0d",
                 status.added,
                 status.dropped,
                 f[0],
                 f[1]
                 ));
          if (status.busy !== 1'b0 || status.clear_busy !== 1'b0)
            fail("status busy with no apply or clear");
        end
        "record": begin
          cal_record_t seen = records[f[0]];
          if (seen.valid !== f[1][0] || (f[1][0] && (int'(seen.pairs) != f[2] ||
                                                      int'(seen.step) != f[3])))
            fail($sformatf(
                 "record of ptype %0d valid %0d P %0d step %0d, expected %0d %0d %0d",
                 f[0],
                 seen.valid,
                 seen.pairs,
                 seen.step,
                 f[1],
                 f[2],
                 f[3]
                 ));
        end
        "apply": apply(fd, f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
        "clear": clear(f[0]);
        "sclear": begin
          samples_clear <= 1'b1;
          step();
          samples_clear <= 1'b0;
          step();
        end
        "reset": reset_dut();
        "storm": storm(fd, f);
        "burst":
        burst(f[0], TAG_W'(f[1]), f[2], f[3], f[4], f[5], f[6], f[7], f[8][0], f[9], f[10][2:0]);
        "end": break;
        default: $fatal(1, "tb_cal: unknown operation %s at line %0d", name, line_number);
      endcase
    end
    $fclose(fd);
    if (name != "end") fail("ops.txt ends without its end line");
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("data=%s", dir)) $fatal(1, "tb_cal: FAIL no +data=<folder>");
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    dir = $sformatf("%s/%0d", dir, seed);
    reset_dut();
    run(dir);
    step(FLAG_WINDOW);
    if (flags.size() != 0) fail("calibrated flags left at the end");
    $display("tb_cal: %0d samples flagged of %0d expected, %0d rows and %0d bins read, %0d applies",
             n_flags, n_samples, n_rows, n_bins, n_applies);
    if (errors != 0) $display("tb_cal FAIL, %0d errors", errors);
    else $display("tb_cal PASS");
    $finish;
  end

endmodule
