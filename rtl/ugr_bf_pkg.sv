package ugr_bf_pkg;

  import ugr_pkg::*;
  import ugr_line_pkg::*;

  // codeword buffers
  localparam int unsigned BF_BUFFERS = 4;
  localparam int unsigned BUF_W = $clog2(BF_BUFFERS);
  localparam int unsigned SYN_ROWS_PER_HALF = ROWS_MAX / 2;
  localparam int unsigned SYN_BASE = PAIRS_MAX;
  localparam int unsigned Y_DEPTH = PAIRS_MAX + SYN_ROWS_PER_HALF;
  localparam int unsigned Y_ADDR_W = $clog2(Y_DEPTH);
  localparam int unsigned D_DEPTH = PAIRS_MAX;
  localparam int unsigned D_ADDR_W = $clog2(D_DEPTH);
  localparam int unsigned SYN_CNT_W = $clog2(SYN_ROWS_PER_HALF + 1);

  // datapath
  localparam int unsigned PAIR_CIRCS = 2 * COL_WEIGHT_MAX;
  localparam int unsigned UNSAT_W = $clog2(COL_WEIGHT_MAX + 1);
  localparam int unsigned ENERGY_W = UNSAT_W + 1;
  localparam int unsigned PAIR_COUNT_W = $clog2(2 * LIFT + 1);

  // rotator split between pipeline stages
  localparam logic [SHIFT_W-1:0] SHIFT_HIGH = 8'hE0;
  localparam logic [SHIFT_W-1:0] SHIFT_LOW = 8'h1F;

  typedef logic [ROWS_MAX-1:0] row_hot_t;
  typedef logic [UNSAT_W-1:0] unsat_t;

  // decision word: x XOR y of a column and its number of ones
  typedef struct packed {
    lane_count_t count;
    line_t       diff;
  } diff_word_t;

  typedef diff_word_t [1:0] diff_pair_t;

  typedef enum logic [2:0] {
    BUF_FREE       = 3'd0,
    BUF_LOAD       = 3'd1,
    BUF_WAIT       = 3'd2,
    BUF_DEC        = 3'd3,
    BUF_RESULT     = 3'd4,
    BUF_DRAIN_WAIT = 3'd5,
    BUF_DRAIN      = 3'd6
  } buf_state_e;

  // out[i] = value[(i + shift) mod LIFT]
  function automatic line_t rotate_down(line_t value, logic [SHIFT_W-1:0] shift);
    line_t result;
    result = value;
    for (int unsigned b = 0; b < SHIFT_W; b++) begin
      if (shift[b]) begin
        result = (result >> (1 << b)) | (result << (LIFT - (1 << b)));
      end
    end
    return result;
  endfunction

  function automatic row_hot_t row_hot(logic valid, logic [ROW_W-1:0] row);
    row_hot_t hot;
    hot = '0;
    for (int unsigned r = 0; r < ROWS_MAX; r++) begin
      hot[r] = valid && (row == ROW_W'(r));
    end
    return hot;
  endfunction

endpackage
