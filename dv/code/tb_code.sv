module tb_code;
  import ugr_pkg::*;

  localparam int unsigned READERS = BF_ENGINES + 2;
  localparam int unsigned INIT_CYCLES_MAX = 4096;
  localparam int unsigned RANDOM_CODES = 30;
  localparam int EMPTY = -1;

  // register values from the interface chapter, typed in rather than taken from the package
  localparam logic [31:0] DIM_RESET = 32'd16;
  localparam logic [31:0] BF_RESET = 32'h0000_010A;
  localparam logic [31:0] BF_THRESH_RESET = {8'd0, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd4, 3'd5};
  localparam logic [31:0] MS_RESET = 32'h0000_010A;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                              code_init_done;
  logic                              shadow_valid = 1'b0;
  code_shadow_req_t                  shadow_req = '0;
  logic                              shadow_ready;
  logic                              shadow_rvalid;
  logic             [APB_DATA_W-1:0] shadow_rdata;
  logic                              compile_valid = 1'b0;
  slot_t                             compile_slot = '0;
  logic                              compile_done;
  code_err_e                         compile_error;
  code_cfg_vec_t                     slot_cfg;
  logic             [   READERS-1:0] list_valid = '0;
  code_col_req_t    [   READERS-1:0] list_req = '0;
  pair_list_t       [   READERS-1:0] list_data;
  logic             [BF_ENGINES-1:0] dec_valid;
  code_col_req_t    [BF_ENGINES-1:0] dec_req;
  pair_list_t       [BF_ENGINES-1:0] dec_list;
  logic                              layer_valid = 1'b0;
  code_layer_req_t                   layer_req = '0;
  layer_slot_t                       layer_data;

  for (genvar engine = 0; engine < BF_ENGINES; engine++) begin : g_dec
    assign dec_valid[engine]   = list_valid[engine+1];
    assign dec_req[engine]     = list_req[engine+1];
    assign list_data[engine+1] = dec_list[engine];
  end

  ugr_code u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .code_init_done         (code_init_done),
      .regs_code_shadow_valid (shadow_valid),
      .regs_code_shadow_req   (shadow_req),
      .code_regs_shadow_ready (shadow_ready),
      .code_regs_shadow_rvalid(shadow_rvalid),
      .code_regs_shadow_rdata (shadow_rdata),
      .regs_code_compile_valid(compile_valid),
      .regs_code_compile_slot (compile_slot),
      .code_regs_compile_done (compile_done),
      .code_regs_compile_error(compile_error),
      .code_slot_cfg          (slot_cfg),
      .bf_code_load_valid     (list_valid[0]),
      .bf_code_load_req       (list_req[0]),
      .code_bf_load_list      (list_data[0]),
      .bf_code_dec_valid      (dec_valid),
      .bf_code_dec_req        (dec_req),
      .code_bf_dec_list       (dec_list),
      .verify_code_valid      (list_valid[READERS-1]),
      .verify_code_req        (list_req[READERS-1]),
      .code_verify_list       (list_data[READERS-1]),
      .ms_code_layer_valid    (layer_valid),
      .ms_code_layer_req      (layer_req),
      .code_ms_layer          (layer_data)
  );

  // reference state: what the shadow holds and what each slot should hold
  int          shadow_shift            [     ROWS_MAX] [COLS_MAX];
  int          default_shift           [     ROWS_MAX] [COLS_MAX];
  int          shadow_rows;
  int          bf_iter;
  int          bf_weight;
  int          bf_thresh               [BF_THRESHOLDS];
  int          ms_iter;
  int          ms_offset;
  int          ms_fixed;

  int          slot_shift              [    NUM_SLOTS] [ROWS_MAX] [COLS_MAX];
  int          slot_rows               [    NUM_SLOTS];
  bit          slot_valid              [    NUM_SLOTS];
  code_cfg_t   slot_cfg_exp            [    NUM_SLOTS];

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned compiles = 0;
  int unsigned cause_seen              [            8];
  int unsigned compile_cycles_max = 0;
  int unsigned compile_cycles_last = 0;
  int unsigned layer_checks = 0;
  int unsigned live_reads = 0;
  bit          compiling = 0;
  int          compiling_slot = -1;
  layer_slot_t slot_layers             [    NUM_SLOTS] [       $];
  string       cases_dir;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_code error: %s", message);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endfunction

  // Reference of the compile skip. A slot holds the result of the last compile that ended without
  // error until any shadow write is accepted, and a compile request for a slot that holds it is
  // skipped. Both are taken at the clock edge, the write first.
  localparam int unsigned SKIP_CYCLES_MAX = 4;

  bit          slot_holds    [NUM_SLOTS];
  bit          skip_expected;
  int          holds_slot;
  int unsigned skips = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_holds[slot]) slot_holds[slot] = 0;
    end else begin
      if (shadow_valid && shadow_ready && shadow_req.write) begin
        foreach (slot_holds[slot]) slot_holds[slot] = 0;
      end
      if (compile_valid) begin
        skip_expected = slot_holds[compile_slot];
        holds_slot = int'(compile_slot);
      end
      if (compile_done) slot_holds[holds_slot] = compile_error == CODE_ERR_NONE;
    end
  end

  // shadow port
  task automatic shadow_access(input code_shadow_req_t req, output logic [31:0] rdata);
    @(negedge clk);
    shadow_valid = 1'b1;
    shadow_req   = req;
    while (!shadow_ready) @(negedge clk);
    @(negedge clk);
    shadow_valid = 1'b0;
    rdata        = '0;
    if (!req.write) begin
      while (!shadow_rvalid) @(negedge clk);
      rdata = shadow_rdata;
    end
  endtask

  task automatic write_entry(int row, int col, int shift);
    code_shadow_req_t req;
    logic [31:0] unused;
    req = '{
        write: 1'b1,
        sel: CODE_SHADOW_MATRIX,
        bf_thresh: 1'b0,
        row: ROW_W'(row),
        col: COL_W'(col),
        wdata: '0
    };
    if (shift != EMPTY) req.wdata = (32'(1) << UGR_CODE_ENTRY_VALID_LSB) | 32'(shift);
    shadow_shift[row][col] = shift;
    shadow_access(req, unused);
  endtask

  task automatic read_entry(int row, int col, output int shift);
    code_shadow_req_t req;
    logic [31:0] word;
    req = '{
        write: 1'b0,
        sel: CODE_SHADOW_MATRIX,
        bf_thresh: 1'b0,
        row: ROW_W'(row),
        col: COL_W'(col),
        wdata: '0
    };
    shadow_access(req, word);
    if (word[UGR_CODE_ENTRY_VALID_LSB]) shift = int'(word[SHIFT_W-1:0]);
    else shift = EMPTY;
    if ((word & ~32'h1FF) != 0) fail($sformatf("entry (%0d, %0d) reads 0x%08x", row, col, word));
  endtask

  task automatic setting_access(bit write, code_shadow_sel_e sel, bit thresh,
                                input logic [31:0] wdata, output logic [31:0] rdata);
    code_shadow_req_t req;
    req = '{write: write, sel: sel, bf_thresh: thresh, row: '0, col: '0, wdata: wdata};
    shadow_access(req, rdata);
  endtask

  function automatic logic [31:0] bf_word();
    return 32'(bf_iter) | (32'(bf_weight) << 8);
  endfunction

  function automatic logic [31:0] thresh_word();
    logic [31:0] word = '0;
    for (int k = 0; k < BF_THRESHOLDS; k++) word |= 32'(bf_thresh[k]) << (3 * k);
    return word;
  endfunction

  function automatic logic [31:0] ms_word();
    return 32'(ms_iter) | (32'(ms_offset) << 8) | (32'(ms_fixed) << 16);
  endfunction

  task automatic write_settings();
    logic [31:0] unused;
    setting_access(1'b1, CODE_SHADOW_DIM, 1'b0, 32'(shadow_rows), unused);
    setting_access(1'b1, CODE_SHADOW_BF, 1'b0, bf_word(), unused);
    setting_access(1'b1, CODE_SHADOW_BF, 1'b1, thresh_word(), unused);
    setting_access(1'b1, CODE_SHADOW_MS, 1'b0, ms_word(), unused);
  endtask

  task automatic check_settings(logic [31:0] dim, logic [31:0] bf, logic [31:0] thresh,
                                logic [31:0] ms);
    logic [31:0] word;
    setting_access(1'b0, CODE_SHADOW_DIM, 1'b0, '0, word);
    if (word != dim) fail($sformatf("CODE_DIM reads 0x%08x, expected 0x%08x", word, dim));
    setting_access(1'b0, CODE_SHADOW_BF, 1'b0, '0, word);
    if (word != bf) fail($sformatf("CODE_BF reads 0x%08x, expected 0x%08x", word, bf));
    setting_access(1'b0, CODE_SHADOW_BF, 1'b1, '0, word);
    if (word != thresh)
      fail($sformatf("CODE_BF_THRESH reads 0x%08x, expected 0x%08x", word, thresh));
    setting_access(1'b0, CODE_SHADOW_MS, 1'b0, '0, word);
    if (word != ms) fail($sformatf("CODE_MS reads 0x%08x, expected 0x%08x", word, ms));
    checks += 4;
  endtask

  // the code a compile sees: rows below R and columns below C only
  function automatic bit in_code(int rows, int row, int col);
    return row < rows && col < rows + INFO_COLS;
  endfunction

  function automatic code_err_e expected_cause();
    int total = 0;
    bit col_over = 0;
    bit layer_over = 0;
    bit thresh_bad = 0;
    int layer[ROWS_MAX];
    if (shadow_rows < ROWS_MIN || shadow_rows > ROWS_MAX) return CODE_ERR_ROWS;
    foreach (layer[row]) layer[row] = 0;
    for (int col = 0; col < COLS_MAX; col++) begin
      int weight = 0;
      for (int row = 0; row < ROWS_MAX; row++) begin
        if (in_code(shadow_rows, row, col) && shadow_shift[row][col] != EMPTY) begin
          weight++;
          layer[row]++;
          total++;
        end
      end
      if (weight > 5) col_over = 1;
    end
    foreach (layer[row]) if (layer[row] > 48) layer_over = 1;
    for (int k = 0; k < BF_THRESHOLDS; k++) if (bf_thresh[k] <= bf_weight) thresh_bad = 1;
    if (total > 768) return CODE_ERR_CIRCS;
    if (col_over) return CODE_ERR_COL_WEIGHT;
    if (layer_over) return CODE_ERR_LAYER_WEIGHT;
    if (thresh_bad) return CODE_ERR_THRESH;
    if (ms_iter == 0) return CODE_ERR_MS_LIMIT;
    return CODE_ERR_NONE;
  endfunction

  function automatic int column_weight(int col);
    int weight = 0;
    for (int row = 0; row < ROWS_MAX; row++) begin
      if (in_code(shadow_rows, row, col) && shadow_shift[row][col] != EMPTY) weight++;
    end
    return weight;
  endfunction

  function automatic int circulants();
    int total = 0;
    for (int row = 0; row < ROWS_MAX; row++)
    for (int col = 0; col < COLS_MAX; col++)
    if (in_code(shadow_rows, row, col) && shadow_shift[row][col] != EMPTY) total++;
    return total;
  endfunction

  // column list of the reference: circulants in row order, then empty entries
  function automatic col_list_t expected_list(int slot, int col);
    col_list_t list = '0;
    int entry = 0;
    if (col >= COLS_MAX) return list;
    for (int row = 0; row < ROWS_MAX; row++) begin
      if (in_code(slot_rows[slot], row, col) && slot_shift[slot][row][col] != EMPTY) begin
        if (entry < COL_WEIGHT_MAX) begin
          list[entry] = '{
              valid: 1'b1,
              row: ROW_W'(row),
              shift: SHIFT_W'(slot_shift[slot][row][col])
          };
        end
        entry++;
      end
    end
    return list;
  endfunction

  function automatic pair_list_t expected_pair(int slot, int pair);
    pair_list_t lists;
    lists[0] = expected_list(slot, 2 * pair);
    lists[1] = expected_list(slot, 2 * pair + 1);
    return lists;
  endfunction

  // layer list: group of a circulant from its neighbours in the rows above and below, with
  // layer 0 after layer R - 1
  function automatic int layer_group(int slot, int row, int col);
    int rows = slot_rows[slot];
    int prev = row == 0 ? rows - 1 : row - 1;
    int next = row == rows - 1 ? 0 : row + 1;
    bit shared_prev = slot_shift[slot][prev][col] != EMPTY;
    bit shared_next = slot_shift[slot][next][col] != EMPTY;
    if (shared_next && !shared_prev) return 0;
    if (!shared_next && !shared_prev) return 1;
    if (shared_next) return 2;
    return 3;
  endfunction

  // one entry per even and odd pair at best, so a layer takes the larger of its two counts
  function automatic int layer_entries(int rows, int row);
    int count[2] = '{0, 0};
    for (int col = 0; col < rows + INFO_COLS; col++) begin
      if (shadow_shift[row][col] != EMPTY) count[col%2]++;
    end
    return count[0] > count[1] ? count[0] : count[1];
  endfunction

  function automatic int expected_ms_slots();
    int total = 0;
    for (int row = 0; row < shadow_rows; row++) total += layer_entries(shadow_rows, row);
    return total;
  endfunction

  task automatic read_layers(int slot, int count, output layer_slot_t entries[$]);
    entries.delete();
    for (int cycle = 0; cycle < count + 2; cycle++) begin
      @(negedge clk);
      if (cycle >= 2) entries.push_back(layer_data);
      layer_valid = cycle < count;
      layer_req   = '{slot: SLOT_W'(slot), index: CIRC_W'(cycle < count ? cycle : 0)};
    end
    layer_valid = 1'b0;
  endtask

  // every circulant once with its shift, layers in order with their flags, even and odd
  // halves, streams packed from the front, and each stream ordered by group then column
  task automatic check_layers(int slot);
    layer_slot_t entries                               [       $];
    bit          seen                                  [ROWS_MAX] [COLS_MAX];
    int          rows = slot_rows[slot];
    int          count = int'(slot_cfg[slot].ms_slots);
    int          layer_prev = -1;
    int          key_prev                              [       2];
    bit          stream_ended                          [       2];
    read_layers(slot, count, entries);
    slot_layers[slot] = entries;
    layer_checks++;
    foreach (seen[row, col]) seen[row][col] = 0;
    foreach (entries[index]) begin
      layer_slot_t entry = entries[index];
      int layer = int'(entry.layer);
      bit new_layer = index == 0 || entries[index-1].layer != entry.layer;
      bit end_layer = index == count - 1 || entries[index+1].layer != entry.layer;
      string where = $sformatf("slot %0d entry %0d", slot, index);
      checks++;
      if (new_layer) begin
        if (layer <= layer_prev || layer >= rows)
          fail($sformatf("%s: layer %0d after %0d", where, layer, layer_prev));
        layer_prev = layer;
        key_prev = '{-1, -1};
        stream_ended = '{0, 0};
      end
      if (entry.layer_first != new_layer || entry.layer_last != end_layer) begin
        fail($sformatf(
             "%s: flags first %0d last %0d, expected %0d %0d",
             where,
             entry.layer_first,
             entry.layer_last,
             new_layer,
             end_layer
             ));
      end
      if (!entry.circ[0].valid && !entry.circ[1].valid)
        fail($sformatf("%s: no valid circulant", where));
      for (int half = 0; half < 2; half++) begin
        int col = int'(entry.circ[half].col);
        int key;
        if (!entry.circ[half].valid) begin
          stream_ended[half] = 1;
          continue;
        end
        if (stream_ended[half])
          fail($sformatf("%s: half %0d valid after an empty one", where, half));
        if (col % 2 != half || col >= rows + INFO_COLS || layer >= rows) begin
          fail($sformatf("%s: column %0d in half %0d", where, col, half));
          continue;
        end
        if (slot_shift[slot][layer][col] != int'(entry.circ[half].shift)) begin
          fail($sformatf(
               "%s: circulant (%0d, %0d) with shift %0d, expected %0d",
               where,
               layer,
               col,
               entry.circ[half].shift,
               slot_shift[slot][layer][col]
               ));
        end
        if (seen[layer][col]) fail($sformatf("%s: circulant (%0d, %0d) twice", where, layer, col));
        seen[layer][col] = 1;
        key = layer_group(slot, layer, col) * COLS_MAX + col;
        if (key <= key_prev[half]) begin
          fail($sformatf(
               "%s: column %0d of group %0d out of order in half %0d",
               where,
               col,
               layer_group(
                   slot, layer, col
               ),
               half
               ));
        end
        key_prev[half] = key;
      end
    end
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < rows + INFO_COLS; col++) begin
        if (slot_shift[slot][row][col] != EMPTY && !seen[row][col]) begin
          fail($sformatf(
               "slot %0d: circulant (%0d, %0d) missing from the layer list", slot, row, col));
        end
      end
    end
  endtask

  // reads of the lists of the other live slots while a compile runs
  task automatic read_live_slots();
    bit          pending [3];
    layer_slot_t expect_q[3];
    string       where   [3];
    int          live    [$];
    foreach (slot_valid[slot]) begin
      if (slot_valid[slot] && slot != compiling_slot && slot_layers[slot].size() != 0)
        live.push_back(slot);
    end
    if (live.size() == 0) return;
    while (compiling || pending[1] || pending[2]) begin
      @(negedge clk);
      if (pending[2]) begin
        live_reads++;
        if (layer_data != expect_q[2]) fail($sformatf("%s changed during a compile", where[2]));
      end
      pending[2] = pending[1];
      expect_q[2] = expect_q[1];
      where[2] = where[1];
      pending[1] = 0;
      layer_valid = 1'b0;
      if (compiling) begin
        int slot = live[$urandom_range(0, live.size()-1)];
        int index = $urandom_range(0, slot_layers[slot].size() - 1);
        layer_valid = 1'b1;
        layer_req = '{slot: SLOT_W'(slot), index: CIRC_W'(index)};
        pending[1] = 1;
        expect_q[1] = slot_layers[slot][index];
        where[1] = $sformatf("slot %0d layer entry %0d", slot, index);
      end
    end
    layer_valid = 1'b0;
  endtask

  task automatic compile(int slot);
    code_err_e cause;
    code_err_e cause_got;
    bit finished = 0;
    int unsigned cycles = 0;
    code_cfg_vec_t cfg_before;
    cause = expected_cause();
    cfg_before = slot_cfg;
    compiling_slot = slot;
    compiling = 1;
    fork
      read_live_slots();
      begin
        @(negedge clk);
        compile_valid = 1'b1;
        compile_slot  = SLOT_W'(slot);
        @(negedge clk);
        compile_valid = 1'b0;
        cycles = 1;
        while (!compile_done && cycles < 2 * CODE_COMPILE_CYCLES_MAX) begin
          @(negedge clk);
          cycles++;
        end
        finished  = compile_done;
        cause_got = compile_error;
        compiling = 0;
      end
    join
    compiles++;
    checks++;
    compile_cycles_last = cycles;
    if (cycles > compile_cycles_max) compile_cycles_max = cycles;
    if (!finished) begin
      fail($sformatf("compile into slot %0d did not finish", slot));
      return;
    end
    if (cycles > CODE_COMPILE_CYCLES_MAX) fail($sformatf("compile took %0d cycles", cycles));
    if (skip_expected) begin
      skips++;
      if (cycles > SKIP_CYCLES_MAX) begin
        fail($sformatf("compile into slot %0d took %0d cycles, expected a skip", slot, cycles));
      end
    end else if (cause != CODE_ERR_ROWS && cycles <= COLS_MAX) begin
      fail($sformatf("compile into slot %0d took %0d cycles, too few for a walk", slot, cycles));
    end
    if (cause_got != cause) begin
      fail($sformatf(
           "compile into slot %0d ended with cause %0d, expected %0d", slot, cause_got, cause));
    end
    cause_seen[cause]++;
    if (cause == CODE_ERR_NONE) begin
      slot_valid[slot] = 1;
      slot_rows[slot] = shadow_rows;
      slot_shift[slot] = shadow_shift;
      slot_cfg_exp[slot] = '{
          rows: ROW_W'(shadow_rows),
          cols: COL_W'(shadow_rows + INFO_COLS),
          circs: CIRC_W'(circulants()),
          bf_thresh: thresh_word() [BF_THRESHOLDS*BF_THRESH_W-1:0],
          bf_weight: BF_WEIGHT_W'(bf_weight),
          bf_iter_limit: BF_ITER_W'(bf_iter),
          ms_offset: MS_OFFSET_W'(ms_offset),
          ms_iter_limit: MS_ITER_W'(ms_iter),
          ms_fixed: ms_fixed[0],
          ms_slots: CIRC_W'(expected_ms_slots())
      };
    end else begin
      slot_valid[slot] = 0;
      slot_layers[slot].delete();
      if (slot_cfg[slot] != cfg_before[slot]) fail("a failed compile changed the slot settings");
    end
    for (int other = 0; other < NUM_SLOTS; other++) begin
      if ((other != slot || cause == CODE_ERR_NONE) && slot_cfg_exp[other] != slot_cfg[other]) begin
        fail($sformatf("settings of slot %0d differ from the reference", other));
      end
    end
    if (cause == CODE_ERR_NONE) check_layers(slot);
  endtask

  // every reader at once, random slots and pairs, compared two cycles later
  // every reader at once: a sweep of every pair of every valid slot back to back, then random
  // slots and pairs; each read is compared two cycles later
  task automatic check_lists(int cycles);
    int         slots   [$];
    int         sweep;
    bit         pending [3] [READERS];
    pair_list_t expect_q[3] [READERS];
    int         where   [3] [READERS];
    foreach (slot_valid[slot]) if (slot_valid[slot]) slots.push_back(slot);
    if (slots.size() == 0) return;
    sweep = PAIRS_MAX * slots.size();
    for (int cycle = 0; cycle < sweep + cycles + 2; cycle++) begin
      @(negedge clk);
      for (int reader = 0; reader < READERS; reader++) begin
        int slot;
        int pair;
        if (pending[2][reader]) begin
          checks++;
          if (list_data[reader] != expect_q[2][reader]) begin
            fail($sformatf(
                 "reader %0d slot %0d pair %0d: list differs",
                 reader,
                 where[2][reader] / PAIRS_MAX,
                 where[2][reader] % PAIRS_MAX
                 ));
          end
        end
        pending[2][reader] = pending[1][reader];
        expect_q[2][reader] = expect_q[1][reader];
        where[2][reader] = where[1][reader];
        pending[1][reader] = 0;
        list_valid[reader] = 1'b0;
        if (cycle < sweep) begin
          slot = slots[cycle/PAIRS_MAX];
          pair = (cycle + 19 * reader) % PAIRS_MAX;
        end else if (cycle < sweep + cycles && $urandom_range(0, 99) < 80) begin
          slot = slots[$urandom_range(0, slots.size()-1)];
          pair = $urandom_range(0, PAIRS_MAX - 1);
        end else begin
          continue;
        end
        list_valid[reader] = 1'b1;
        list_req[reader] = '{slot: SLOT_W'(slot), pair: PAIR_W'(pair)};
        pending[1][reader] = 1;
        expect_q[1][reader] = expected_pair(slot, pair);
        where[1][reader] = slot * PAIRS_MAX + pair;
      end
    end
    list_valid = '0;
  endtask

  // matrices written by the reference model
  // dimensions line of a code file, after its generator comment lines
  function automatic int read_matrix_size(int fd, output int rows, output int cols);
    string text;
    rows = 0;
    cols = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      if (text.len() > 0 && text[0] == "#") continue;
      return $sscanf(text, "%h %h", rows, cols);
    end
    return 0;
  endfunction

  task automatic load_matrix_file(string name, output int rows);
    int fd;
    int cols;
    int word;
    fd   = $fopen({cases_dir, "/", name}, "r");
    rows = 0;
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s", cases_dir, name));
      return;
    end
    if (read_matrix_size(fd, rows, cols) != 2 || cols != rows + INFO_COLS) begin
      fail($sformatf("bad header in %s", name));
      rows = 0;
      return;
    end
    for (int row = 0; row < ROWS_MAX; row++) begin
      for (int col = 0; col < COLS_MAX; col++) begin
        int shift = EMPTY;
        if (row < rows && col < cols) begin
          if ($fscanf(fd, "%h", word) != 1) fail($sformatf("short matrix in %s", name));
          if (word[UGR_CODE_ENTRY_VALID_LSB]) shift = word & 'hFF;
        end
        if (shadow_shift[row][col] != shift) write_entry(row, col, shift);
      end
    end
    $fclose(fd);
  endtask

  // random legal code, with stray entries outside R x C that the compile must ignore
  task automatic random_code(int rows);
    int layer[ROWS_MAX];
    foreach (layer[row]) layer[row] = 0;
    for (int col = 0; col < COLS_MAX; col++) begin
      int want = $urandom_range(0, 5);
      int placed = 0;
      bit used[ROWS_MAX];
      foreach (used[row]) used[row] = 0;
      for (int tries = 0; tries < 40 && placed < want && col < rows + INFO_COLS; tries++) begin
        int row = $urandom_range(0, rows - 1);
        if (!used[row] && layer[row] < 48) begin
          used[row] = 1;
          layer[row]++;
          placed++;
        end
      end
      for (int row = 0; row < ROWS_MAX; row++) begin
        int shift = EMPTY;
        if (used[row]) shift = $urandom_range(0, 255);
        else if (!in_code(rows, row, col) && $urandom_range(0, 99) < 10)
          shift = $urandom_range(0, 255);
        if (shadow_shift[row][col] != shift) write_entry(row, col, shift);
      end
    end
    shadow_rows = rows;
  endtask

  task automatic random_settings(bit legal);
    bf_iter   = $urandom_range(1, 63);
    bf_weight = $urandom_range(0, 3);
    for (int k = 0; k < BF_THRESHOLDS; k++) bf_thresh[k] = $urandom_range(bf_weight + 1, 7);
    if (bf_weight == 3) bf_weight = $urandom_range(0, 2);
    if (!legal) bf_thresh[$urandom_range(0, 7)] = $urandom_range(0, bf_weight);
    ms_iter   = $urandom_range(1, 63);
    ms_offset = $urandom_range(0, 7);
    ms_fixed  = $urandom_range(0, 1);
  endtask

  task automatic random_readback(int count);
    for (int i = 0; i < count; i++) begin
      int row = $urandom_range(0, ROWS_MAX - 1);
      int col = $urandom_range(0, COLS_MAX - 1);
      int shift;
      read_entry(row, col, shift);
      checks++;
      if (shift != shadow_shift[row][col]) begin
        fail($sformatf(
             "entry (%0d, %0d) reads %0d, expected %0d", row, col, shift, shadow_shift[row][col]));
      end
    end
  endtask

  initial begin
    automatic int unsigned init_cycles = 0;
    int rows;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    foreach (slot_valid[slot]) begin
      slot_valid[slot]   = 0;
      slot_cfg_exp[slot] = '0;
    end
    foreach (cause_seen[cause]) cause_seen[cause] = 0;

    // reset and the default code walk
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!code_init_done && init_cycles < 2 * INIT_CYCLES_MAX) begin
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles > INIT_CYCLES_MAX) fail($sformatf("init took %0d cycles", init_cycles));
    $display("tb_code: init took %0d cycles", init_cycles);
    foreach (slot_cfg_exp[slot])
    if (slot_cfg[slot] != '0) fail("slot settings not clear after reset");

    // the shadow holds the default code and the default settings
    check_settings(DIM_RESET, BF_RESET, BF_THRESH_RESET, MS_RESET);
    shadow_rows = 16;
    bf_iter = 10;
    bf_weight = 1;
    bf_thresh = '{5, 4, 3, 3, 3, 3, 3, 3};
    ms_iter = 10;
    ms_offset = 1;
    ms_fixed = 0;
    begin
      int fd;
      int cols;
      int word;
      fd = $fopen({cases_dir, "/code_r16.txt"}, "r");
      if (fd == 0) fail($sformatf("cannot open %s/code_r16.txt", cases_dir));
      else begin
        if (read_matrix_size(fd, rows, cols) != 2 || rows != 16 || cols != 145)
          fail("default matrix file has a bad size line");
        for (int row = 0; row < ROWS_MAX; row++) begin
          for (int col = 0; col < COLS_MAX; col++) begin
            automatic int shift = EMPTY;
            int got;
            if (row < rows && col < cols) begin
              void'($fscanf(fd, "%h", word));
              if (word[UGR_CODE_ENTRY_VALID_LSB]) shift = word & 'hFF;
            end
            shadow_shift[row][col]  = shift;
            default_shift[row][col] = shift;
            read_entry(row, col, got);
            checks++;
            if (got != shift) begin
              fail($sformatf(
                   "default entry (%0d, %0d) reads %0d, expected %0d", row, col, got, shift));
            end
          end
        end
        $fclose(fd);
      end
    end

    // default code into slot 0, the R = 20 code of the model into slot 1
    compile(0);
    check_lists(400);
    load_matrix_file("code_r20.txt", rows);
    shadow_rows = rows;
    write_settings();
    compile(1);
    check_lists(600);

    // every R, each compiled while the other slots are read
    for (int rows = ROWS_MIN; rows <= ROWS_MAX; rows++) begin
      random_code(rows);
      // rows without circulants, one of them next to the wrap, at R = 18
      if (rows == 18) begin
        for (int col = 0; col < rows + INFO_COLS; col++) begin
          if (shadow_shift[0][col] != EMPTY) write_entry(0, col, EMPTY);
          if (shadow_shift[9][col] != EMPTY) write_entry(9, col, EMPTY);
        end
      end
      random_settings(1'b1);
      write_settings();
      compile(rows % NUM_SLOTS);
      check_lists(100);
    end

    // random legal codes and settings
    for (int code = 0; code < RANDOM_CODES; code++) begin
      random_code($urandom_range(ROWS_MIN, ROWS_MAX));
      random_settings(1'b1);
      write_settings();
      check_settings(32'(shadow_rows), bf_word(), thresh_word(), ms_word());
      random_readback(40);
      compile($urandom_range(0, NUM_SLOTS - 1));
      check_lists(300);
    end

    // compile skip: every slot compiles once, then holds the result until a shadow write
    begin
      automatic logic [31:0] unused;
      random_code($urandom_range(ROWS_MIN, ROWS_MAX));
      random_settings(1'b1);
      write_settings();
      for (int slot = 0; slot < NUM_SLOTS; slot++) compile(slot);
      for (int slot = 0; slot < NUM_SLOTS; slot++) compile(slot);
      check_lists(200);
      setting_access(1'b1, CODE_SHADOW_MS, 1'b0, ms_word(), unused);
      compile(1);
      compile(1);
      compile(2);
      write_entry(0, 0, shadow_shift[0][0]);
      compile(2);
      compile(2);
      ms_iter = 0;
      write_settings();
      compile(0);
      compile(0);
      random_settings(1'b1);
      write_settings();
      compile(0);
      compile(0);
      check_lists(200);
    end

    // one broken limit at a time, then several
    for (int round = 0; round < 2; round++) begin
      // rows out of range
      random_code(ROWS_MIN);
      shadow_rows = $urandom_range(0, 1) != 0 ? $urandom_range(0, ROWS_MIN - 1) :
          $urandom_range(ROWS_MAX + 1, 31);
      random_settings(1'b1);
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
      check_lists(200);

      // a column over weight 5
      random_code($urandom_range(ROWS_MIN, ROWS_MAX));
      begin
        automatic int col = $urandom_range(0, shadow_rows + INFO_COLS - 1);
        automatic int weight = $urandom_range(6, shadow_rows);
        for (int row = 0; row < weight; row++) write_entry(row, col, $urandom_range(0, 255));
      end
      random_settings(1'b1);
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));

      // a layer over weight 48
      random_code(ROWS_MIN);
      begin
        automatic int row = $urandom_range(0, ROWS_MIN - 1);
        automatic int col = 0;
        while (col < ROWS_MIN + INFO_COLS) begin
          if (shadow_shift[row][col] == EMPTY) begin
            automatic int weight = 0;
            for (int r = 0; r < ROWS_MIN; r++) if (shadow_shift[r][col] != EMPTY) weight++;
            if (weight < 5) write_entry(row, col, $urandom_range(0, 255));
          end
          col++;
        end
      end
      random_settings(1'b1);
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
      check_lists(200);

      // more than 768 circulants, which also breaks the column weight
      shadow_rows = ROWS_MAX;
      for (int col = 0; col < COLS_MAX; col++) begin
        for (int row = 0; row < ROWS_MAX; row++) begin
          automatic int shift = ((row + col) % ROWS_MAX < 6) ? (row * 7 + col) % 256 : EMPTY;
          if (shadow_shift[row][col] != shift) write_entry(row, col, shift);
        end
      end
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));

      // thresholds not above the weight
      random_code($urandom_range(ROWS_MIN, ROWS_MAX));
      random_settings(1'b0);
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
      check_lists(200);

      // a min-sum limit of 0 alone, then behind the thresholds and behind the rows
      random_code($urandom_range(ROWS_MIN, ROWS_MAX));
      random_settings(1'b1);
      ms_iter = 0;
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
      check_lists(200);
      random_settings(1'b0);
      ms_iter = 0;
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
      shadow_rows = ROWS_MAX + 1;
      write_settings();
      compile($urandom_range(0, NUM_SLOTS - 1));
    end

    // limits at their edges: a layer of exactly 48 and 49, and exactly 768 and 769 circulants
    random_code(ROWS_MIN);
    random_settings(1'b1);
    write_settings();
    begin
      automatic int row = $urandom_range(0, ROWS_MIN - 1);
      automatic int layer = 0;
      automatic int col = 0;
      for (int c = 0; c < ROWS_MIN + INFO_COLS; c++) if (shadow_shift[row][c] != EMPTY) layer++;
      while (layer < 48 && col < ROWS_MIN + INFO_COLS) begin
        if (shadow_shift[row][col] == EMPTY && column_weight(col) < 5) begin
          write_entry(row, col, $urandom_range(0, 255));
          layer++;
        end
        col++;
      end
      compile($urandom_range(0, NUM_SLOTS - 1));
      while (col < ROWS_MIN + INFO_COLS && layer == 48) begin
        if (shadow_shift[row][col] == EMPTY && column_weight(col) < 5) begin
          write_entry(row, col, $urandom_range(0, 255));
          layer++;
        end
        col++;
      end
      compile($urandom_range(0, NUM_SLOTS - 1));
    end
    shadow_rows = ROWS_MAX;
    for (int col = 0; col < COLS_MAX; col++) begin
      for (int row = 0; row < ROWS_MAX; row++) begin
        automatic
        int
        shift = (col < 128 && (row + col) % ROWS_MAX < 6) ? $urandom_range(
            0, 255
        ) : EMPTY;
        if (shadow_shift[row][col] != shift) write_entry(row, col, shift);
      end
    end
    write_settings();
    compile($urandom_range(0, NUM_SLOTS - 1));
    write_entry(0, 128, 5);
    compile($urandom_range(0, NUM_SLOTS - 1));

    // largest legal code: R = 20 and every column of weight 5, 745 circulants
    shadow_rows = ROWS_MAX;
    for (int col = 0; col < COLS_MAX; col++) begin
      for (int row = 0; row < ROWS_MAX; row++) begin
        automatic int shift = (row - col % 4 + ROWS_MAX) % 4 == 0 ? $urandom_range(0, 255) : EMPTY;
        if (shadow_shift[row][col] != shift) write_entry(row, col, shift);
      end
    end
    random_settings(1'b1);
    write_settings();
    compile($urandom_range(0, NUM_SLOTS - 1));
    $display("tb_code: largest code, R = 20 with %0d circulants, compiled in %0d cycles",
             circulants(), compile_cycles_last);
    if (circulants() != 745 || compile_cycles_last > CODE_COMPILE_CYCLES_MAX) begin
      fail("largest code not built or over the compile budget");
    end
    check_lists(100);

    // a compile request raced against a shadow write
    random_code(ROWS_MAX);
    random_settings(1'b1);
    write_settings();
    fork
      write_entry(0, 0, 17);
      begin
        @(negedge clk);
        compile(2);
      end
    join
    check_lists(300);
    random_readback(100);

    // reset in the middle of a compile, then a shadow read as soon as the walk ends
    random_code(ROWS_MAX);
    write_settings();
    @(negedge clk);
    compile_valid = 1'b1;
    compile_slot  = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    @(negedge clk);
    compile_valid = 1'b0;
    repeat ($urandom_range(1, 3000)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!code_init_done && init_cycles < 2 * INIT_CYCLES_MAX) begin
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles > INIT_CYCLES_MAX)
      fail($sformatf("init after reset took %0d cycles", init_cycles));
    shadow_shift = default_shift;
    shadow_rows = 16;
    bf_iter = 10;
    bf_weight = 1;
    bf_thresh = '{5, 4, 3, 3, 3, 3, 3, 3};
    ms_iter = 10;
    ms_offset = 1;
    ms_fixed = 0;
    random_readback(1);
    foreach (slot_valid[slot]) begin
      if (slot_cfg[slot] != '0) fail("slot settings not clear after a reset in mid-compile");
      slot_valid[slot]   = 0;
      slot_cfg_exp[slot] = '0;
      slot_layers[slot].delete();
    end
    check_settings(DIM_RESET, BF_RESET, BF_THRESH_RESET, MS_RESET);
    random_readback(200);
    compile($urandom_range(0, NUM_SLOTS - 1));
    check_lists(100);

    for (int cause = 0; cause <= CODE_ERR_MS_LIMIT; cause++) begin
      if (cause_seen[cause] == 0) fail($sformatf("cause %0d never produced", cause));
    end
    $display("tb_code: %0d compiles, longest %0d cycles, %0d checks", compiles, compile_cycles_max,
             checks);
    $display("tb_code: %0d layer lists checked, %0d live-slot reads during compiles", layer_checks,
             live_reads);
    if (layer_checks == 0 || live_reads == 0) fail("layer lists not exercised");
    $display("tb_code: %0d compiles skipped", skips);
    if (skips == 0) fail("no compile skipped");
    if (errors != 0) $display("tb_code FAIL, %0d errors", errors);
    else $display("tb_code PASS");
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_code FAIL, time-out");
    $finish;
  end

endmodule
