module tb_verify;
  import ugr_pkg::*;

  localparam int unsigned CODEWORDS = 84;
  localparam int unsigned CRC_BYTES = 4124;
  localparam int unsigned PARITY_START = INFO_COLS;
  localparam logic [31:0] CRC_POLY = 32'h82F6_3B78;
  localparam logic [31:0] CRC_CHECK = 32'hE306_9283;
  localparam int unsigned STREAMS = BF_ENGINES + 2;
  localparam int unsigned STREAM_XOR = BF_ENGINES + 1;
  // codewords from this index on are sent back to back once the earlier ones have their verdicts
  localparam int unsigned BURST_START = 40;
  localparam int unsigned BURST_REBUILDS = 5;
  // Codewords from this index on are four rebuilds queued together and hard codewords in pairs, one
  // pair every PAIR_SPACING cycles, which is the rated hard rate. Their tags reuse those of the
  // first codewords, whose verdicts have all been taken by then.
  localparam int unsigned QUEUED_START = 60;
  localparam int unsigned QUEUED_REBUILDS = 4;
  localparam int unsigned PAIR_SPACING = 436;
  localparam int unsigned REBUILDS_AT = 300;
  localparam int unsigned AXI_BEATS = 129;
  localparam int unsigned STAT_EVENTS = 20000;
  localparam int unsigned SATURATE_EVENTS = 66000;

  typedef enum int {
    KIND_GOOD,
    KIND_BAD_CRC_FIELD,
    KIND_INFO_FLIP,
    KIND_PARITY_FLIP,
    KIND_CRC_FLIP,
    KIND_LAST_BYTE_FLIP,
    KINDS
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic          [  STREAMS-1:0] dec_valid = '0;
  dec_pair_t     [  STREAMS-1:0] dec_pair = '0;
  logic          [  STREAMS-1:0] dec_ready;
  code_cfg_vec_t                 slot_cfg;
  logic                          code_valid;
  code_col_req_t                 code_req;
  pair_list_t                    code_list;
  logic          [OUT_SLOTS-1:0] slot_free = '1;
  logic                          alloc_valid;
  out_slot_t                     alloc_slot;
  logic                          wr_valid;
  out_wr_t                       wr;
  logic                          verdict_valid;
  verdict_t                      verdict;
  logic                          verdict_ready = 1'b0;
  logic                          stat_valid = 1'b0;
  stat_event_t                   stat_event = '0;
  logic                          stat_req_valid = 1'b0;
  stat_req_t                     stat_req = '0;
  logic          [   STAT_W-1:0] stat_rdata;
  logic                          xor_pair_valid;
  dec_pair_t                     xor_pair;
  logic                          cal_pair_valid;
  dec_pair_t                     cal_pair;

  ugr_verify u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bf_verify_dec_valid     (dec_valid[BF_ENGINES-1:0]),
      .bf_verify_dec           (dec_pair[BF_ENGINES-1:0]),
      .verify_bf_dec_ready     (dec_ready[BF_ENGINES-1:0]),
      .ms_verify_dec_valid     (dec_valid[BF_ENGINES]),
      .ms_verify_dec           (dec_pair[BF_ENGINES]),
      .verify_ms_dec_ready     (dec_ready[BF_ENGINES]),
      .xor_verify_dec_valid    (dec_valid[STREAM_XOR]),
      .xor_verify_dec          (dec_pair[STREAM_XOR]),
      .verify_xor_dec_ready    (dec_ready[STREAM_XOR]),
      .verify_xor_pair_valid   (xor_pair_valid),
      .verify_xor_pair         (xor_pair),
      .verify_cal_pair_valid   (cal_pair_valid),
      .verify_cal_pair         (cal_pair),
      .code_slot_cfg           (slot_cfg),
      .verify_code_valid       (code_valid),
      .verify_code_req         (code_req),
      .code_verify_list        (code_list),
      .out_verify_slot_free    (slot_free),
      .verify_out_alloc_valid  (alloc_valid),
      .verify_out_alloc_slot   (alloc_slot),
      .verify_out_wr_valid     (wr_valid),
      .verify_out_wr           (wr),
      .verify_seq_verdict_valid(verdict_valid),
      .verify_seq_verdict      (verdict),
      .seq_verify_verdict_ready(verdict_ready),
      .seq_verify_stat_valid   (stat_valid),
      .seq_verify_stat         (stat_event),
      .regs_verify_stat_valid  (stat_req_valid),
      .regs_verify_stat_req    (stat_req),
      .verify_regs_stat_rdata  (stat_rdata)
  );

  // codes: random information circulants and an identity per parity column, so a
  // codeword is encoded by copying the information syndrome into the parity columns
  int shifts [NUM_SLOTS] [ROWS_MAX][COLS_MAX];
  int rows_of[NUM_SLOTS];

  task automatic make_code(int slot, int rows);
    rows_of[slot] = rows;
    for (int row = 0; row < ROWS_MAX; row++)
      for (int col = 0; col < COLS_MAX; col++) shifts[slot][row][col] = -1;
    for (int col = 0; col < INFO_COLS; col++) begin
      int weight = $urandom_range(1, COL_WEIGHT_MAX);
      for (int k = 0; k < weight; k++)
      shifts[slot][$urandom_range(0, rows-1)][col] = $urandom_range(0, LIFT - 1);
    end
    for (int row = 0; row < rows; row++) shifts[slot][row][PARITY_START+row] = 0;
    slot_cfg[slot] = '0;
    slot_cfg[slot].rows = ROW_W'(rows);
    slot_cfg[slot].cols = COL_W'(rows + INFO_COLS);
  endtask

  function automatic col_list_t list_of(int slot, int col);
    col_list_t list = '0;
    int entry = 0;
    if (col >= rows_of[slot] + INFO_COLS) return list;
    for (int row = 0; row < rows_of[slot]; row++) begin
      if (shifts[slot][row][col] >= 0) begin
        list[entry] = '{valid: 1'b1, row: ROW_W'(row), shift: SHIFT_W'(shifts[slot][row][col])};
        entry++;
      end
    end
    return list;
  endfunction

  // column list port with its latency of two cycles
  pair_list_t list_s1;

  always @(posedge clk) begin
    if (code_valid) begin
      list_s1[0] <= list_of(int'(code_req.slot), 2 * int'(code_req.pair));
      list_s1[1] <= list_of(int'(code_req.slot), 2 * int'(code_req.pair) + 1);
    end
    code_list <= list_s1;
  end

  // reference syndrome and crc, bit by bit
  typedef line_t word_t[COLS_MAX];

  function automatic bit syndrome_zero(int slot, word_t word);
    line_t syndrome[ROWS_MAX];
    foreach (syndrome[row]) syndrome[row] = '0;
    for (int col = 0; col < rows_of[slot] + INFO_COLS; col++) begin
      for (int row = 0; row < rows_of[slot]; row++) begin
        int shift = shifts[slot][row][col];
        if (shift < 0) continue;
        for (int lane = 0; lane < LIFT; lane++) begin
          syndrome[row][lane] ^= word[col][(lane+shift)%LIFT];
        end
      end
    end
    foreach (syndrome[row]) if (syndrome[row] != '0) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] crc_bytes(byte unsigned data[$]);
    logic [31:0] crc = '1;
    foreach (data[i]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = (crc >> 1) ^ (((crc[0] ^ data[i][bit_index]) != 0) ? CRC_POLY : 32'h0);
      end
    end
    return ~crc;
  endfunction

  function automatic byte unsigned word_byte(word_t word, int index);
    return word[index/32][(index%32)*8+:8];
  endfunction

  function automatic logic [31:0] word_crc(word_t word);
    byte unsigned data[$];
    for (int index = 0; index < CRC_BYTES; index++) data.push_back(word_byte(word, index));
    return crc_bytes(data);
  endfunction

  // CRC of a page of zeros, the term a parity page of an even member count carries
  logic [31:0] zero_page_crc;

  function automatic logic [31:0] crc_expected(word_t word, bit zero_page);
    return word_crc(word) ^ (zero_page ? zero_page_crc : 32'h0);
  endfunction

  function automatic bit crc_good(word_t word, bit zero_page);
    return crc_expected(word, zero_page) == word[INFO_COLS-1][LIFT-1-:32];
  endfunction

  function automatic word_t encode(int slot, word_t word);
    for (int row = 0; row < ROWS_MAX; row++) word[PARITY_START+row] = '0;
    for (int col = 0; col < INFO_COLS; col++) begin
      for (int row = 0; row < rows_of[slot]; row++) begin
        int shift = shifts[slot][row][col];
        if (shift < 0) continue;
        for (int lane = 0; lane < LIFT; lane++) begin
          word[PARITY_START+row][lane] ^= word[col][(lane+shift)%LIFT];
        end
      end
    end
    return word;
  endfunction

  // codewords and what the verdict must say
  typedef struct {
    int    slot;
    int    engine;
    age_t  age;
    tag_t  tag;
    kind_e kind;
    pair_stripe_t stripe;
    bit    converged;
    bit    syndrome_ok;
    bit    crc_ok;
    word_t word;
  } codeword_t;

  codeword_t   codewords                [CODEWORDS];
  int          by_tag                   [ NUM_TAGS];
  int unsigned errors = 0;
  int unsigned verdicts = 0;
  int unsigned kind_seen                [    KINDS];
  int unsigned pair_check = 0;
  int unsigned zero_page_good = 0;
  int unsigned zero_page_bad = 0;
  int unsigned unconverged_verdicts = 0;
  int unsigned unconverged_pass = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_verify error: %s", message);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endfunction

  // queued case: hard codewords numbered from zero, each pair sent together within 40 cycles
  int queued_start = -1;
  int cycle = 0;
  int arrival[CODEWORDS];

  function automatic int queued_hard(int index);
    return index - QUEUED_START - QUEUED_REBUILDS;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (queued_start < 0 && verdicts >= QUEUED_START) begin
      queued_start = cycle;
      for (int index = NUM_TAGS; index < CODEWORDS; index++) begin
        by_tag[int'(codewords[index].tag)] = index;
      end
    end
  end

  task automatic make_codeword(int index);
    codeword_t cw;
    int flip_col;
    int flip_lane;
    cw.slot = $urandom_range(0, NUM_SLOTS - 1);
    if (index < BURST_START) cw.engine = $urandom_range(0, STREAMS - 1);
    else if (index < BURST_START + BURST_REBUILDS) cw.engine = STREAM_XOR;
    else if (index < QUEUED_START) cw.engine = index % (STREAMS - 1);
    else if (index < QUEUED_START + QUEUED_REBUILDS) cw.engine = STREAM_XOR;
    else if (queued_hard(index) % 8 == 7) cw.engine = BF_ENGINES;
    else cw.engine = queued_hard(index) % 2;
    cw.stripe = '0;
    cw.converged = cw.engine == STREAM_XOR || index % 7 != 3;
    if (cw.engine != STREAM_XOR) begin
      cw.stripe.member = 1'($urandom_range(0, 1));
      cw.stripe.crc_zero_page = $urandom_range(0, 2) == 0;
    end
    cw.age  = AGE_W'(index);
    cw.tag  = TAG_W'(index % NUM_TAGS);
    cw.kind = kind_e'($urandom_range(0, KINDS - 1));
    foreach (cw.word[col]) begin
      for (int part = 0; part < LIFT / 32; part++) cw.word[col][part*32+:32] = $urandom;
    end
    if ($urandom_range(0, 3) == 0) begin
      // the check string of the crc at the start of the user data
      string check = "123456789";
      foreach (cw.word[col]) if (col < INFO_COLS) cw.word[col] = '0;
      for (int i = 0; i < check.len(); i++) cw.word[0][i*8+:8] = check[i];
    end
    // one zero-page codeword in four keeps the plain CRC, which must then fail
    cw.word[INFO_COLS-1][LIFT-1-:32] =
        crc_expected(cw.word, cw.stripe.crc_zero_page && $urandom_range(0, 3) != 0);
    if (cw.kind == KIND_BAD_CRC_FIELD) begin
      flip_lane = $urandom_range(0, 31);
      cw.word[INFO_COLS-1][LIFT-1-:32] ^= 32'(1) << flip_lane;
    end
    cw.word = encode(cw.slot, cw.word);
    for (int col = rows_of[cw.slot] + INFO_COLS; col < COLS_MAX; col++)
      cw.word[col] = {8{$urandom}};
    flip_col  = -1;
    flip_lane = $urandom_range(0, LIFT - 1);
    case (cw.kind)
      KIND_INFO_FLIP: flip_col = $urandom_range(0, INFO_COLS - 2);
      KIND_PARITY_FLIP: flip_col = $urandom_range(PARITY_START, rows_of[cw.slot] + INFO_COLS - 1);
      KIND_CRC_FLIP: begin
        flip_col  = INFO_COLS - 1;
        flip_lane = $urandom_range(LIFT - 32, LIFT - 1);
      end
      KIND_LAST_BYTE_FLIP: begin
        flip_col  = INFO_COLS - 1;
        flip_lane = $urandom_range(LIFT - 40, LIFT - 33);
      end
      default: ;
    endcase
    if (flip_col >= 0) cw.word[flip_col][flip_lane] ^= 1'b1;
    cw.syndrome_ok = syndrome_zero(cw.slot, cw.word);
    cw.crc_ok = crc_good(cw.word, cw.stripe.crc_zero_page);
    if (cw.stripe.crc_zero_page) begin
      if (cw.crc_ok) zero_page_good++;
      else zero_page_bad++;
    end
    codewords[index] = cw;
    kind_seen[cw.kind]++;
  endtask

  // decoder drains, one per bf engine, one for ugr_ms and the ugr_xor rebuild, pairs with random gaps
  int unsigned sent[STREAMS];

  for (genvar engine = 0; engine < STREAMS; engine++) begin : g_engine
    initial begin
      sent[engine] = 0;
      wait (rst_n);
      for (int index = 0; index < CODEWORDS; index++) begin
        int pairs;
        if (codewords[index].engine != engine) continue;
        if (index < BURST_START) repeat ($urandom_range(0, 40)) @(negedge clk);
        else if (index < QUEUED_START) wait (verdicts >= BURST_START);
        else begin
          wait (queued_start >= 0);
          while (cycle < queued_start + arrival[index]) @(negedge clk);
        end
        pairs = (rows_of[codewords[index].slot] + INFO_COLS + 1) / 2;
        for (int pair = 0; pair < pairs; pair++) begin
          dec_pair_t beat;
          automatic int cols = rows_of[codewords[index].slot] + INFO_COLS;
          beat.tag = codewords[index].tag;
          beat.slot = SLOT_W'(codewords[index].slot);
          beat.age = codewords[index].age;
          beat.stripe = codewords[index].stripe;
          beat.converged = codewords[index].converged;
          beat.pair = PAIR_W'(pair);
          beat.cols_valid = {2 * pair + 1 < cols, 1'b1};
          beat.last = pair == pairs - 1;
          beat.data[0] = codewords[index].word[2*pair];
          beat.data[1] = (2 * pair + 1 < COLS_MAX) ? codewords[index].word[2*pair+1] : '0;
          if (index < BURST_START && $urandom_range(0, 9) == 0) begin
            repeat ($urandom_range(1, 3)) @(negedge clk);
          end
          dec_valid[engine] = 1'b1;
          dec_pair[engine]  = beat;
          while (!dec_ready[engine]) @(negedge clk);
          @(negedge clk);
          dec_valid[engine] = 1'b0;
        end
        sent[engine]++;
      end
    end
  end

  // The oldest waiting first pair of a decoder wins at a claim, the lower stream on equal ages. A
  // rebuild wins when no decoder waits or once it has waited REBUILD_WAIT_MAX cycles, and only
  // while no earlier rebuild holds an output slot.
  int expected_stream = -1;
  int unsigned order_checks = 0;
  int unsigned rebuild_wait = 0;
  bit rebuild_holding = 0;
  out_slot_t rebuild_slot;
  int unsigned rebuild_idle_starts = 0;
  int unsigned rebuild_overdue_starts = 0;
  int unsigned rebuild_held_cycles = 0;
  int unsigned member_pairs = 0;
  int unsigned cal_pairs = 0;
  bit slot_rebuild[OUT_SLOTS];
  out_slot_t claimed_slot;
  int unsigned first_wait[STREAM_XOR];
  int unsigned queued_hard_max_wait = 0;
  int unsigned queued_overtakes = 0;
  int unsigned queued_held_cycles = 0;
  int unsigned queued_rebuild_verdicts = 0;

  function automatic bit older(age_t a, age_t b);
    age_t distance = b - a;
    return distance != 0 && distance < AGE_W'(NUM_TAGS);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rebuild_wait = 0;
      rebuild_holding = 0;
      expected_stream = -1;
      foreach (slot_rebuild[slot]) slot_rebuild[slot] = 0;
      foreach (first_wait[stream]) first_wait[stream] = 0;
    end else begin
      int rebuild_slots;

      bit decoder_waiting;
      bit rebuild_claimed;
      bit rebuild_waiting;
      bit taken;
      bit decoder_taken;
      dec_pair_t beat;

      for (int stream = 0; stream < STREAMS; stream++) begin
        if (dec_valid[stream] && dec_ready[stream] && dec_pair[stream].pair == '0) begin
          order_checks++;
          if (stream != expected_stream) begin
            fail($sformatf(
                 "tag %0d taken from stream %0d, expected stream %0d",
                 dec_pair[stream].tag,
                 stream,
                 expected_stream
                 ));
          end
        end
      end

      decoder_waiting = 1'b0;
      for (int stream = 0; stream < STREAM_XOR; stream++) decoder_waiting |= dec_valid[stream];
      if (dec_valid[STREAM_XOR] && rebuild_holding) begin
        rebuild_held_cycles++;
        if (queued_start >= 0) queued_held_cycles++;
      end

      // output slots held by rebuilds, from the stream that takes each claim
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (dec_valid[stream] && dec_ready[stream] && dec_pair[stream].pair == '0) begin
          slot_rebuild[claimed_slot] = stream == STREAM_XOR;
        end
      end
      rebuild_slots = 0;
      foreach (slot_rebuild[slot]) rebuild_slots += slot_rebuild[slot] && !slot_free[slot];
      if (rebuild_slots > 1) fail($sformatf("%0d output slots held by rebuilds", rebuild_slots));
      if (alloc_valid) begin
        claimed_slot = alloc_slot;
        slot_rebuild[alloc_slot] = 0;
      end

      // In the queued case a hard first pair waits at most for the other codeword of its pair and
      // one rebuild, since the pairs come far enough apart to find an output slot free.
      for (int stream = 0; stream < STREAM_XOR; stream++) begin
        if (dec_valid[stream] && dec_pair[stream].pair == '0 && queued_start >= 0) begin
          if (dec_ready[stream]) begin
            if (first_wait[stream] > queued_hard_max_wait)
              queued_hard_max_wait = first_wait[stream];
            if (first_wait[stream] > REBUILD_WAIT_MAX) begin
              fail($sformatf(
                   "tag %0d waited %0d cycles to start", dec_pair[stream].tag, first_wait[stream]));
            end
            first_wait[stream] = 0;
          end else begin
            first_wait[stream]++;
          end
        end
      end
      if (alloc_valid) begin
        expected_stream = -1;
        if (dec_valid[STREAM_XOR] && !rebuild_holding &&
            (!decoder_waiting || rebuild_wait >= REBUILD_WAIT_MAX)) begin
          expected_stream = STREAM_XOR;
          if (decoder_waiting) rebuild_overdue_starts++;
          else rebuild_idle_starts++;
          if (decoder_waiting && queued_start >= 0) queued_overtakes++;
        end else begin
          for (int stream = 0; stream < STREAM_XOR; stream++) begin
            if (dec_valid[stream] && (expected_stream < 0 || older(
                    dec_pair[stream].age, dec_pair[expected_stream].age
                ))) begin
              expected_stream = stream;
            end
          end
        end
        if (expected_stream < 0) fail("output slot claimed with no codeword allowed to start");
      end

      // the wait and the hold for the next cycle
      rebuild_claimed = alloc_valid && expected_stream == STREAM_XOR;
      rebuild_waiting = dec_valid[STREAM_XOR] && dec_pair[STREAM_XOR].pair == '0 &&
          !dec_ready[STREAM_XOR] && !rebuild_claimed;
      if (!rebuild_waiting) rebuild_wait = 0;
      else if (rebuild_wait < REBUILD_WAIT_MAX) rebuild_wait++;
      if (rebuild_holding && slot_free[rebuild_slot]) rebuild_holding = 0;
      if (rebuild_claimed) begin
        rebuild_holding = 1;
        rebuild_slot = alloc_slot;
      end

      // member pairs go to ugr_xor in the cycle they are taken, decoder pairs to ugr_cal
      taken = 1'b0;
      beat = '0;
      decoder_taken = 1'b0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (dec_valid[stream] && dec_ready[stream]) begin
          taken = 1'b1;
          beat = dec_pair[stream];
          decoder_taken = stream != STREAM_XOR;
        end
      end
      if (cal_pair_valid != decoder_taken) begin
        fail($sformatf(
             "calibration forward %0d for tag %0d pair %0d", cal_pair_valid, beat.tag, beat.pair));
      end else if (cal_pair_valid) begin
        cal_pairs++;
        if (cal_pair != beat)
          fail($sformatf(
               "tag %0d pair %0d to the calibration with other fields", beat.tag, beat.pair));
      end
      if (xor_pair_valid != (taken && beat.stripe.member)) begin
        fail($sformatf(
             "member forward %0d for tag %0d pair %0d, stripe flags %b",
             xor_pair_valid,
             beat.tag,
             beat.pair,
             beat.stripe
             ));
      end else if (xor_pair_valid) begin
        member_pairs++;
        if (xor_pair != beat)
          fail($sformatf("tag %0d pair %0d forwarded with other fields", beat.tag, beat.pair));
      end
    end
  end

  // output slots as ugr_out holds them: claimed, filled, released after the verdict
  line_t slot_data[OUT_SLOTS][INFO_COLS];
  bit    slot_written[OUT_SLOTS][INFO_COLS];

  always @(posedge clk) begin
    if (alloc_valid) begin
      slot_free[alloc_slot] <= 1'b0;
      foreach (slot_written[int'(alloc_slot)][col]) slot_written[int'(alloc_slot)][col] = 0;
    end
    if (wr_valid) begin
      for (int half = 0; half < 2; half++) begin
        if (wr.cols_valid[half]) begin
          automatic int col = 2 * int'(wr.pair) + half;
          if (col >= INFO_COLS) fail($sformatf("write of column %0d", col));
          else begin
            slot_data[int'(wr.slot)][col] = wr.data[half];
            slot_written[int'(wr.slot)][col] = 1;
          end
        end
      end
    end
  end

  task automatic release_later(out_slot_t slot, int index);
    fork
      begin
        if (index < QUEUED_START) begin
          repeat ($urandom_range(1, 120)) @(negedge clk);
        end else if (codewords[index].engine != STREAM_XOR) begin
          repeat (AXI_BEATS + $urandom_range(0, 70)) @(negedge clk);
        end else begin
          // a rebuild slot is freed while one hard codeword streams and another waits, so the
          // next rebuild, overdue by then, meets a waiting hard codeword
          repeat (2 * AXI_BEATS) @(negedge clk);
          for (int wait_cycle = 0; wait_cycle < 2 * PAIR_SPACING; wait_cycle++) begin
            if (|(dec_ready[STREAM_XOR-1:0] & dec_valid[STREAM_XOR-1:0]) &&
                |(~dec_ready[STREAM_XOR-1:0] & dec_valid[STREAM_XOR-1:0])) begin
              break;
            end
            @(negedge clk);
          end
        end
        slot_free[slot] = 1'b1;
      end
    join_none
  endtask

  // verdicts against the reference
  always @(negedge clk) begin
    if (rst_n) verdict_ready = $urandom_range(0, 3) != 0;
  end

  always @(posedge clk) begin
    if (rst_n && verdict_valid && verdict_ready) begin
      automatic int index = by_tag[int'(verdict.tag)];
      verdicts++;
      if (index < 0) fail($sformatf("verdict for tag %0d that is not in flight", verdict.tag));
      else begin
        automatic codeword_t cw = codewords[index];
        automatic bit success = cw.converged && cw.syndrome_ok && cw.crc_ok;
        by_tag[int'(verdict.tag)] = -1;
        if (verdict.syndrome_ok != cw.syndrome_ok || verdict.crc_ok != cw.crc_ok ||
            verdict.success != success) begin
          fail($sformatf(
               "tag %0d kind %0d converged %0d: verdict syndrome %0d crc %0d success %0d, expected %0d %0d %0d",
               verdict.tag,
               cw.kind,
               cw.converged,
               verdict.syndrome_ok,
               verdict.crc_ok,
               verdict.success,
               cw.syndrome_ok,
               cw.crc_ok,
               success
               ));
        end
        if (!cw.converged) begin
          unconverged_verdicts++;
          if (cw.syndrome_ok && cw.crc_ok) unconverged_pass++;
        end
        for (int col = 0; col < INFO_COLS; col++) begin
          pair_check++;
          if (!slot_written[int'(verdict.out_slot)][col] ||
              slot_data[int'(verdict.out_slot)][col] != cw.word[col]) begin
            fail(
                $sformatf(
                "tag %0d: column %0d of output slot %0d differs", verdict.tag, col, verdict.out_slot
                ));
            break;
          end
        end
        if (index >= QUEUED_START && cw.engine == STREAM_XOR) queued_rebuild_verdicts++;
        release_later(verdict.out_slot, index);
      end
    end
  end

  // per-die statistics: reference counters, updated at each clock edge in the order the
  // interface gives (a read sees the state before the edge, then a clear, then the update)
  typedef logic [STAT_W-1:0] stat_counters_t[STAT_COUNTERS];

  stat_counters_t        stat_ref          [NUM_DIES];
  bit                    stat_read_due     [       2];
  logic           [31:0] stat_read_expect  [       2];
  string                 stat_read_where   [       2];
  int unsigned           stat_reads = 0;
  int unsigned           stat_events = 0;
  int unsigned           stat_clears = 0;
  int unsigned           stat_same_die = 0;
  bit                    stats_done = 0;

  function automatic logic [31:0] sat_add(logic [31:0] value, logic [31:0] amount);
    logic [32:0] sum = {1'b0, value} + {1'b0, amount};
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic void stat_apply(stat_event_t event_in);
    int die = int'(event_in.die);
    int iterations = int'(event_in.iterations);
    int bin;
    stat_ref[die][0] = sat_add(stat_ref[die][0], 1);
    if (event_in.status inside {CPL_CLEAN, CPL_HARD, CPL_RETRY, CPL_SOFT, CPL_UNCORRECTABLE}) begin
      stat_ref[die][1] = sat_add(stat_ref[die][1], 32'(event_in.corrected_bits));
      if (32'(event_in.corrected_bits) > stat_ref[die][2])
        stat_ref[die][2] = 32'(event_in.corrected_bits);
      stat_ref[die][3] = sat_add(stat_ref[die][3], 32'(iterations));
      if (iterations == 0) bin = 4;
      else if (iterations <= 3) bin = 5;
      else if (iterations <= 7) bin = 6;
      else if (iterations <= 15) bin = 7;
      else bin = 8;
      stat_ref[die][bin] = sat_add(stat_ref[die][bin], 1);
    end
    if (event_in.status == CPL_PARITY)
      stat_ref[die][UGR_STAT_PARITY] = sat_add(stat_ref[die][UGR_STAT_PARITY], 1);
    else
      stat_ref[die][9+int'(event_in.status)] = sat_add(stat_ref[die][9+int'(event_in.status)], 1);
  endfunction

  function automatic void stat_clear_all();
    foreach (stat_ref[die, counter]) stat_ref[die][counter] = '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_clear_all();
      stat_read_due = '{0, 0};
    end else begin
      if (stat_read_due[1]) begin
        stat_reads++;
        if (stat_rdata != stat_read_expect[1]) begin
          fail($sformatf(
               "statistics %s reads 0x%08x, expected 0x%08x",
               stat_read_where[1],
               stat_rdata,
               stat_read_expect[1]
               ));
        end
      end
      stat_read_due[1] = stat_read_due[0];
      stat_read_expect[1] = stat_read_expect[0];
      stat_read_where[1] = stat_read_where[0];
      stat_read_due[0] = stat_req_valid && !stat_req.clear;
      if (stat_read_due[0]) begin
        stat_read_expect[0] = stat_ref[int'(stat_req.die)][int'(stat_req.counter)];
        stat_read_where[0]  = $sformatf("die %0d counter %0d", stat_req.die, stat_req.counter);
      end
      if (stat_req_valid && stat_req.clear) begin
        stat_clears++;
        if (stat_valid && stat_event.die == stat_req.die) stat_same_die++;
        foreach (stat_ref[int'(stat_req.die)][counter]) stat_ref[int'(stat_req.die)][counter] = '0;
      end
      if (stat_valid) begin
        stat_events++;
        stat_apply(stat_event);
      end
    end
  end

  function automatic stat_event_t random_stat_event(int die);
    stat_event_t event_out;
    event_out.die = DIE_W'(die);
    event_out.status = cpl_status_e'($urandom_range(0, 7));
    case ($urandom_range(
        0, 3
    ))
      0: event_out.corrected_bits = '0;
      1: event_out.corrected_bits = BIT_COUNT_W'($urandom_range(0, 300));
      2: event_out.corrected_bits = BIT_COUNT_W'($urandom);
      default: event_out.corrected_bits = '1;
    endcase
    case ($urandom_range(
        0, 5
    ))
      0: event_out.iterations = '0;
      1: event_out.iterations = ITER_W'($urandom_range(1, 3));
      2: event_out.iterations = ITER_W'($urandom_range(4, 7));
      3: event_out.iterations = ITER_W'($urandom_range(8, 15));
      4: event_out.iterations = ITER_W'($urandom_range(16, 63));
      default: event_out.iterations = ITER_W'($urandom_range(0, 255));
    endcase
    return event_out;
  endfunction

  // random events, often back to back on one die, with reads and clears between them
  task automatic stat_traffic(int cycles, int event_percent, int request_percent,
                              int reset_at = -1);
    int die = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle == reset_at) rst_n = 1'b0;
      if (cycle == reset_at + 3) rst_n = 1'b1;
      if ($urandom_range(0, 1) == 0) die = $urandom_range(0, NUM_DIES - 1);
      stat_valid = $urandom_range(0, 99) < event_percent;
      stat_event = random_stat_event(die);
      stat_req_valid = $urandom_range(0, 99) < request_percent;
      stat_req = '{
          clear: $urandom_range(0, 9) < 2,
          die: $urandom_range(0, 3) == 0 ? DIE_W'(die) : DIE_W'($urandom_range(0, NUM_DIES - 1)),
          counter: STAT_COUNTER_W'($urandom_range(0, STAT_COUNTERS - 1))
      };
      if (cycle == reset_at + 3) stat_req = '{clear: 1'b0, die: DIE_W'(die), counter: '0};
      if (cycle == reset_at + 3) stat_req_valid = 1'b1;
    end
    @(negedge clk);
    stat_valid = 1'b0;
    stat_req_valid = 1'b0;
  endtask

  task automatic stat_read_all();
    for (int die = 0; die < NUM_DIES; die++) begin
      for (int counter = 0; counter < STAT_COUNTERS; counter++) begin
        @(negedge clk);
        stat_req_valid = 1'b1;
        stat_req = '{clear: 1'b0, die: DIE_W'(die), counter: STAT_COUNTER_W'(counter)};
      end
    end
    @(negedge clk);
    stat_req_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    stat_clear_all();
    wait (rst_n);
    stat_traffic(STAT_EVENTS, 70, 30);
    stat_read_all();

    // corrected bits at their largest until CORR_SUM of die 5 saturates
    for (int event_index = 0; event_index < SATURATE_EVENTS; event_index++) begin
      @(negedge clk);
      stat_valid = 1'b1;
      stat_event = '{die: 3'd5, status: CPL_SOFT, corrected_bits: '1, iterations: '1};
      stat_req_valid = event_index % 1000 == 0;
      stat_req = '{clear: 1'b0, die: 3'd5, counter: STAT_COUNTER_W'(UGR_STAT_CORR_SUM)};
    end
    @(negedge clk);
    stat_valid = 1'b0;
    stat_req_valid = 1'b0;
    if (stat_ref[5][1] != 32'hFFFF_FFFF) fail("CORR_SUM of die 5 did not saturate");
    stat_read_all();
    stats_done = 1;
  end

  initial begin
    byte unsigned check[$];
    string text;
    text = "123456789";
    for (int i = 0; i < text.len(); i++) check.push_back(text[i]);
    if (crc_bytes(check) != CRC_CHECK) fail("reference crc misses the check value");
    foreach (kind_seen[kind]) kind_seen[kind] = 0;
    begin
      byte unsigned zeros[$];
      for (int i = 0; i < CRC_BYTES; i++) zeros.push_back(8'h00);
      zero_page_crc = crc_bytes(zeros);
    end
    foreach (by_tag[tag]) by_tag[tag] = -1;
    make_code(0, 16);
    make_code(1, 20);
    make_code(2, $urandom_range(17, 19));
    for (int index = 0; index < CODEWORDS; index++) begin
      make_codeword(index);
      if (index < NUM_TAGS) by_tag[int'(codewords[index].tag)] = index;
      if (index < QUEUED_START + QUEUED_REBUILDS) arrival[index] = REBUILDS_AT;
      else begin
        automatic int hard = queued_hard(index);
        arrival[index] = (hard / 2) * PAIR_SPACING + (hard % 2 == 1 ? $urandom_range(0, 40) : 0);
      end
    end

    // the first decoded codeword that passes both checks drains without converging
    for (int index = 0; index < CODEWORDS; index++) begin
      if (codewords[index].engine != STREAM_XOR && codewords[index].syndrome_ok &&
          codewords[index].crc_ok) begin
        codewords[index].converged = 0;
        break;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      wait (verdicts == CODEWORDS);
      begin
        repeat (200000) @(negedge clk);
        fail("time-out waiting for verdicts");
      end
    join_any
    repeat (20) @(negedge clk);
    if (verdicts != CODEWORDS)
      fail($sformatf("%0d verdicts for %0d codewords", verdicts, CODEWORDS));
    foreach (kind_seen[kind]) if (kind_seen[kind] == 0) fail($sformatf("kind %0d not run", kind));
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (sent[stream] == 0) fail($sformatf("stream %0d sent no codeword", stream));
    end
    if (order_checks != CODEWORDS) fail($sformatf("%0d codeword starts checked", order_checks));
    if (rebuild_idle_starts == 0) fail("no rebuild started with the decoders idle");
    if (rebuild_overdue_starts == 0) fail("no rebuild started ahead of a waiting decoder");
    if (rebuild_held_cycles == 0) fail("no rebuild waited for the slot of another");
    if (member_pairs == 0) fail("no member pair forwarded");
    if (cal_pairs == 0) fail("no decoder pair forwarded to the calibration");
    if (zero_page_good == 0 || zero_page_bad == 0) fail("zero-page CRC not run both ways");
    if (unconverged_pass == 0) fail("no drain passed both checks without converging");
    if (queued_rebuild_verdicts != QUEUED_REBUILDS) begin
      fail($sformatf("%0d of %0d queued rebuilds served", queued_rebuild_verdicts, QUEUED_REBUILDS
           ));
    end
    if (queued_overtakes == 0) fail("no queued rebuild started ahead of a waiting hard codeword");
    if (queued_held_cycles == 0) fail("no queued rebuild waited for the slot of another");

    // statistics, then a reset in the middle of their traffic and a read in its first cycle
    wait (stats_done);
    stat_traffic(400, 80, 20, $urandom_range(50, 350));
    stat_read_all();
    if (stat_same_die == 0) fail("no clear met an update of its die");
    $display("tb_verify: %0d verdicts, %0d columns compared, %0d codeword starts checked",
             verdicts, pair_check, order_checks);
    $display("tb_verify: %0d statistics events, %0d clears, %0d reads compared", stat_events,
             stat_clears, stat_reads);
    $display("tb_verify: rebuilds %0d with the decoders idle, %0d overdue, %0d cycles held",
             rebuild_idle_starts, rebuild_overdue_starts, rebuild_held_cycles);
    $display("tb_verify: queued rebuilds %0d served, %0d ahead of a hard codeword, %0d cycles held",
             queued_rebuild_verdicts, queued_overtakes, queued_held_cycles);
    $display("tb_verify: longest wait of a queued-case hard first pair %0d cycles",
             queued_hard_max_wait);
    $display("tb_verify: %0d member pairs forwarded, zero-page CRC %0d good and %0d bad",
             member_pairs, zero_page_good, zero_page_bad);
    $display("tb_verify: %0d decoder pairs forwarded to the calibration", cal_pairs);
    $display(
        "tb_verify: %0d verdicts of drains that did not converge, %0d of them passed both checks",
        unconverged_verdicts, unconverged_pass);
    if (errors != 0) $display("tb_verify FAIL, %0d errors", errors);
    else $display("tb_verify PASS");
    $finish;
  end

endmodule
