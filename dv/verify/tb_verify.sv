module tb_verify;
  import ugr_pkg::*;

  // fewer codewords than tags keeps every tag and age unique
  localparam int unsigned CODEWORDS = 60;
  localparam int unsigned CRC_BYTES = 4124;
  localparam int unsigned PARITY_START = INFO_COLS;
  localparam logic [31:0] CRC_POLY = 32'h82F6_3B78;
  localparam logic [31:0] CRC_CHECK = 32'hE306_9283;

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
  logic          [BF_ENGINES-1:0] dec_valid = '0;
  dec_pair_t     [BF_ENGINES-1:0] dec_pair = '0;
  logic          [BF_ENGINES-1:0] dec_ready;
  code_cfg_vec_t                  slot_cfg;
  logic                           code_valid;
  code_col_req_t                  code_req;
  pair_list_t                     code_list;
  logic          [ OUT_SLOTS-1:0] slot_free = '1;
  logic                           alloc_valid;
  out_slot_t                      alloc_slot;
  logic                           wr_valid;
  out_wr_t                        wr;
  logic                           verdict_valid;
  verdict_t                       verdict;
  logic                           verdict_ready = 1'b0;

  ugr_verify u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bf_verify_dec_valid     (dec_valid),
      .bf_verify_dec           (dec_pair),
      .verify_bf_dec_ready     (dec_ready),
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
      .seq_verify_verdict_ready(verdict_ready)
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

  function automatic bit crc_good(word_t word);
    return word_crc(word) == word[INFO_COLS-1][LIFT-1-:32];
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
    bit    syndrome_ok;
    bit    crc_ok;
    word_t word;
  } codeword_t;

  codeword_t   codewords      [CODEWORDS];
  int          by_tag         [ NUM_TAGS];
  int unsigned errors = 0;
  int unsigned verdicts = 0;
  int unsigned kind_seen      [    KINDS];
  int unsigned pair_check = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_verify error: %s", message);
  endfunction

  task automatic make_codeword(int index);
    codeword_t cw;
    int flip_col;
    int flip_lane;
    cw.slot = $urandom_range(0, NUM_SLOTS - 1);
    cw.engine = $urandom_range(0, BF_ENGINES - 1);
    cw.age = AGE_W'(index);
    cw.tag = TAG_W'(index);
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
    cw.word[INFO_COLS-1][LIFT-1-:32] = word_crc(cw.word);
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
    cw.crc_ok = crc_good(cw.word);
    codewords[index] = cw;
    kind_seen[cw.kind]++;
  endtask

  // decoder drains, one per engine, pairs with random gaps
  int unsigned sent[BF_ENGINES];

  for (genvar engine = 0; engine < BF_ENGINES; engine++) begin : g_engine
    initial begin
      sent[engine] = 0;
      wait (rst_n);
      for (int index = 0; index < CODEWORDS; index++) begin
        int pairs;
        if (codewords[index].engine != engine) continue;
        repeat ($urandom_range(0, 40)) @(negedge clk);
        pairs = (rows_of[codewords[index].slot] + INFO_COLS + 1) / 2;
        for (int pair = 0; pair < pairs; pair++) begin
          dec_pair_t beat;
          automatic int cols = rows_of[codewords[index].slot] + INFO_COLS;
          beat.tag = codewords[index].tag;
          beat.slot = SLOT_W'(codewords[index].slot);
          beat.age = codewords[index].age;
          beat.pair = PAIR_W'(pair);
          beat.cols_valid = {2 * pair + 1 < cols, 1'b1};
          beat.last = pair == pairs - 1;
          beat.data[0] = codewords[index].word[2*pair];
          beat.data[1] = (2 * pair + 1 < COLS_MAX) ? codewords[index].word[2*pair+1] : '0;
          if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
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

  task automatic release_later(out_slot_t slot);
    fork
      begin
        repeat ($urandom_range(1, 120)) @(negedge clk);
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
        by_tag[int'(verdict.tag)] = -1;
        if (verdict.syndrome_ok != cw.syndrome_ok || verdict.crc_ok != cw.crc_ok) begin
          fail($sformatf(
               "tag %0d kind %0d: verdict syndrome %0d crc %0d, expected %0d %0d",
               verdict.tag,
               cw.kind,
               verdict.syndrome_ok,
               verdict.crc_ok,
               cw.syndrome_ok,
               cw.crc_ok
               ));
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
        release_later(verdict.out_slot);
      end
    end
  end

  initial begin
    byte unsigned check[$];
    string text;
    text = "123456789";
    for (int i = 0; i < text.len(); i++) check.push_back(text[i]);
    if (crc_bytes(check) != CRC_CHECK) fail("reference crc misses the check value");
    foreach (kind_seen[kind]) kind_seen[kind] = 0;
    foreach (by_tag[tag]) by_tag[tag] = -1;
    make_code(0, 16);
    make_code(1, 20);
    make_code(2, $urandom_range(17, 19));
    for (int index = 0; index < CODEWORDS; index++) begin
      make_codeword(index);
      by_tag[int'(codewords[index].tag)] = index;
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
    $display("tb_verify: %0d verdicts, %0d columns compared", verdicts, pair_check);
    if (errors != 0) $display("tb_verify FAIL, %0d errors", errors);
    else $display("tb_verify PASS");
    $finish;
  end

endmodule
