package ugr_ms_pkg;

  import ugr_pkg::*;
  import ugr_line_pkg::*;

  // posterior sets and pipeline sizes
  localparam int unsigned MS_SETS = 2;
  localparam int unsigned SET_W = $clog2(MS_SETS);
  localparam int unsigned WINDOW = 6;
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned Q_DEPTH = 64;
  localparam int unsigned Q_ADDR_W = $clog2(Q_DEPTH);
  localparam int unsigned Q_COUNT_W = $clog2(Q_DEPTH + 1);
  localparam int unsigned OPEN_LAYERS_MAX = 3;
  localparam int unsigned OPEN_W = 2;
  localparam int unsigned SUMMARY_DEPTH = OPEN_LAYERS_MAX;
  localparam int unsigned BANK_DEPTH_MS = PAIRS_MAX;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH_MS);

  // lane formats
  localparam int unsigned POS_W = 6;
  localparam int unsigned CIRC_POS_W = POS_W + 1;
  localparam logic [CIRC_POS_W-1:0] CIRC_POS_NONE = '1;
  localparam int unsigned POST_MAX = (1 << (MS_POST_W - 1)) - 1;
  localparam int unsigned CHANNEL_MAX = (1 << (LLR_W - 1)) - 1;

  // Compared magnitudes stop at 7, so the five messages of a bit (6 each at offset 1) fit inside a
  // saturated posterior. A wider cap lets saturation drop part of a message and flip Q later.
  localparam int unsigned MAG_MAX = (1 << MS_MAG_W) - 1;
  localparam int unsigned POST_LANE_W = MS_POST_W + 1;

  typedef logic signed [MS_POST_W-1:0] post_t;
  typedef logic signed [MS_MAG_W:0] message_t;
  typedef logic [MS_MAG_W-1:0] mag_t;
  typedef logic [CIRC_POS_W-1:0] circ_pos_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [SET_W-1:0] set_t;

  typedef struct packed {
    logic  hard;
    post_t post;
  } post_lane_t;

  typedef post_lane_t [LIFT-1:0] post_word_t;

  typedef struct packed {
    logic  old_dec;
    logic  hard;
    post_t q;
  } q_lane_t;

  typedef q_lane_t [LIFT-1:0] q_word_t;

  typedef struct packed {
    mag_t      min1;
    mag_t      min2;
    circ_pos_t index;
    logic      sign;
  } check_lane_t;

  typedef check_lane_t [LIFT-1:0] check_word_t;

  localparam check_lane_t CHECK_INIT = '{
      min1: mag_t'(MAG_MAX),
      min2: mag_t'(MAG_MAX),
      index: CIRC_POS_NONE,
      sign: 1'b0
  };

  // one layer-list entry on its way to issue
  typedef struct packed {
    layer_circ_t [1:0]    circ;
    logic [ROW_W-1:0]     row;
    logic                 layer_first;
    logic                 layer_last;
    logic [CIRC_W-1:0]    index;
    logic [POS_W-1:0]     pos;
    logic [MS_ITER_W-1:0] iter;
    logic                 iter_last;
  } entry_t;

  // what phase 2 needs of an issued entry
  typedef struct packed {
    layer_circ_t [1:0]    circ;
    logic [POS_W-1:0]     pos;
    logic                 layer_start;
    logic                 layer_end;
    logic [MS_ITER_W-1:0] iter;
    logic                 iter_last;
  } meta_t;

  // issued entry in phase 1
  typedef struct packed {
    meta_t                   meta;
    logic [1:0][SHIFT_W-1:0] turn;
    logic [ROW_W-1:0]        row;
    logic [CIRC_W-1:0]       index;
  } token_t;

  typedef struct packed {
    meta_t         meta;
    q_word_t [1:0] q;
  } q_entry_t;

  typedef enum logic [2:0] {
    SET_FREE   = 3'd0,
    SET_LOAD   = 3'd1,
    SET_READY  = 3'd2,
    SET_DEC    = 3'd3,
    SET_RESULT = 3'd4,
    SET_WAIT   = 3'd5,
    SET_DRAIN  = 3'd6
  } set_state_e;

  // out[i] = value[(i + shift) mod LIFT] for lanes of POST_LANE_W bits
  function automatic logic [LIFT*POST_LANE_W-1:0] turn_lanes(logic [LIFT*POST_LANE_W-1:0] value,
                                                             logic [SHIFT_W-1:0] shift);
    logic [LIFT*POST_LANE_W-1:0] result;
    result = value;
    for (int unsigned b = 0; b < SHIFT_W; b++) begin
      if (shift[b]) begin
        result = (result >> (POST_LANE_W * (1 << b))) |
            (result << (POST_LANE_W * (LIFT - (1 << b))));
      end
    end
    return result;
  endfunction

  // check to circulant message
  function automatic message_t check_message(check_lane_t check, circ_pos_t me, logic sign,
                                             logic [MS_OFFSET_W-1:0] offset);
    mag_t k;
    mag_t magnitude;
    k = (check.index == me) ? check.min2 : check.min1;
    magnitude = (k > mag_t'(offset)) ? k - mag_t'(offset) : '0;
    return (check.sign ^ sign) ? -message_t'({1'b0, magnitude}) : message_t'({1'b0, magnitude});
  endfunction

  function automatic logic signed [MS_POST_W:0] widen_post(post_t value);
    return $signed({value[MS_POST_W-1], value});
  endfunction

  function automatic logic signed [MS_POST_W:0] widen_message(message_t value);
    return $signed({{(MS_POST_W - MS_MAG_W) {value[MS_MAG_W]}}, value});
  endfunction

  function automatic post_t saturate(logic signed [MS_POST_W:0] value);
    if (value > $signed((MS_POST_W + 1)'(POST_MAX))) return post_t'(POST_MAX);
    if (value < -$signed((MS_POST_W + 1)'(POST_MAX))) return -post_t'(POST_MAX);
    return post_t'(value);
  endfunction

  function automatic mag_t magnitude_of(post_t value);
    logic [MS_POST_W-1:0] absolute;
    absolute = value[MS_POST_W-1] ? -value : value;
    return (absolute > (MS_POST_W)'(MAG_MAX)) ? mag_t'(MAG_MAX) : mag_t'(absolute);
  endfunction

  // merge of least magnitudes
  function automatic check_lane_t merge_check(check_lane_t acc, logic [1:0] valid,
                                              mag_t [1:0] magnitude, logic [1:0] sign,
                                              circ_pos_t [1:0] position);
    check_lane_t result;
    mag_t low;
    mag_t high;
    circ_pos_t low_position;
    logic [1:0] taken;
    taken = valid;
    if (valid == 2'b11) begin
      if (magnitude[1] < magnitude[0]) begin
        low = magnitude[1];
        low_position = position[1];
        high = magnitude[0];
      end else begin
        low = magnitude[0];
        low_position = position[0];
        high = magnitude[1];
      end
    end else begin
      low = valid[1] ? magnitude[1] : magnitude[0];
      low_position = valid[1] ? position[1] : position[0];
      high = mag_t'(MAG_MAX);
    end
    result = acc;
    if (valid != 2'b00) begin
      if (low < acc.min1) begin
        result.min1  = low;
        result.index = low_position;
        result.min2  = (high < acc.min1) ? high : acc.min1;
      end else begin
        result.min2 = (low < acc.min2) ? low : acc.min2;
      end
    end
    result.sign = acc.sign ^ (taken[0] & sign[0]) ^ (taken[1] & sign[1]);
    return result;
  endfunction

  // group counts of a line
  function automatic line_groups_t line_groups(line_t value);
    line_groups_t groups;
    for (int unsigned g = 0; g < LINE_GROUPS; g++) begin
      groups[g] = group_ones(value[g*POP_GROUP+:POP_GROUP]);
    end
    return groups;
  endfunction

endpackage
