module ugr_track_est
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_open,

    input est_cfg_vec_t  est_cfg,
    input code_cfg_vec_t slot_cfg,

    // an accepted history lookup starts a new job on its tag
    input logic lookup_accept,
    input tag_t lookup_tag,

    input logic         observe_valid,
    input est_observe_t observe,

    input  logic     est_valid,
    output logic     est_ready,
    input  est_req_t est,

    output logic     est_rsp_valid,
    output est_rsp_t est_rsp
);

  localparam int unsigned DIFF_W = OFFSET_W + 1;
  localparam int unsigned EXCESS_W = BIT_COUNT_W + 1;
  localparam int unsigned HALF_PAGE_SHIFT = $clog2(LIFT) - 1;
  localparam int unsigned ONES_PRODUCT_W = BIT_COUNT_W + EST_GAIN_W;
  localparam int unsigned ONES_SHIFT = 8;
  localparam int unsigned ONES_MOVE_W = ONES_PRODUCT_W - ONES_SHIFT;
  localparam int unsigned SYN_PRODUCT_W = DIFF_W + EST_GAIN_W + 1;
  localparam int unsigned SYN_SHIFT = 3;
  localparam int unsigned SYN_MOVE_W = SYN_PRODUCT_W - SYN_SHIFT;
  localparam int unsigned MOVE_W = ONES_MOVE_W + 2;
  localparam int unsigned LEVEL_W = OFFSET_W + 2;
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'(127);
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = -LEVEL_W'(128);

  typedef struct packed {
    offsets_t                best_offsets;
    logic [BIT_COUNT_W-1:0]  best_ones;
    logic [SYN_WEIGHT_W-1:0] best_syn;
    logic                    second_valid;
    offsets_t                second_offsets;
    logic [SYN_WEIGHT_W-1:0] second_syn;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  typedef struct packed {
    tag_t                    tag;
    logic                    fresh;
    offsets_t                offsets;
    logic [BIT_COUNT_W-1:0]  ones;
    logic [SYN_WEIGHT_W-1:0] syn;
  } obs_t;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [SYN_MOVE_W-1:0] syn_move_t;
  typedef logic signed [MOVE_W-1:0] move_t;

  // tags that hold an observation of the current job
  tag_vec_t                         live;
  logic                             fresh;

  // record reads, shared by observations and estimates
  logic                             est_accept;
  logic                             rd_en;
  tag_t                             rd_tag;
  logic                             forward_o3_r2;
  logic                             forward_o4_r2;
  logic        [      RECORD_W-1:0] rd_data;
  record_t                          base;

  // observation pipeline
  logic                             valid_o1;
  obs_t                             obs_o1;
  logic                             valid_o2;
  obs_t                             obs_o2;
  record_t                          merged;
  logic                             valid_o3;
  tag_t                             tag_o3;
  record_t                          record_o3;
  record_t                          record_o4;

  // estimate pipeline
  logic                             valid_e2;
  tag_t                             tag_e2;
  logic                             live_e2;
  est_cfg_t                         cfg_e2;
  logic        [         COL_W-1:0] cols_e2;
  logic signed [      EXCESS_W-1:0] excess;
  logic                             valid_e3;
  tag_t                             tag_e3;
  logic                             live_e3;
  est_cfg_t                         cfg_e3;
  offsets_t                         best_e3;
  diff_t       [    NUM_LEVELS-1:0] diff_e3;
  logic        [   BIT_COUNT_W-1:0] excess_abs_e3;
  logic                             excess_neg_e3;
  logic                             excess_pos_e3;
  logic        [ONES_PRODUCT_W-1:0] ones_product;
  logic        [ SYN_PRODUCT_W-1:0] syn_product   [NUM_LEVELS];
  logic                             valid_e4;
  tag_t                             tag_e4;
  logic                             live_e4;
  logic        [      OFFSET_W-1:0] limit_e4;
  offsets_t                         best_e4;
  logic        [   ONES_MOVE_W-1:0] ones_move_e4;
  logic                             excess_neg_e4;
  logic                             excess_pos_e4;
  syn_move_t   [    NUM_LEVELS-1:0] syn_move_e4;
  move_t                            move          [NUM_LEVELS];
  logic                             valid_e5;
  tag_t                             tag_e5;
  logic                             live_e5;
  offsets_t                         best_e5;
  move_t       [    NUM_LEVELS-1:0] move_e5;
  logic signed [       LEVEL_W-1:0] level         [NUM_LEVELS];

  // job state per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (lookup_accept || observe_valid) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (observe_valid && observe.tag == tag_t'(t)) begin
          live[t] <= 1'b1;
        end else if (lookup_accept && lookup_tag == tag_t'(t)) begin
          live[t] <= 1'b0;
        end
      end
    end
  end

  // a lookup in the same cycle counts as earlier than the observation
  assign fresh = observe.first || !live[observe.tag] || (lookup_accept && lookup_tag == observe.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o1 <= 1'b0;
    end else if (observe_valid || valid_o1) begin
      valid_o1 <= observe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (observe_valid) begin
      obs_o1 <= '{
          tag: observe.tag,
          fresh: fresh,
          offsets: observe.offsets,
          ones: observe.ones,
          syn: observe.syndrome_weight
      };
    end
  end

  // record read: the observation of the last cycle goes first
  assign est_ready = ports_open && !valid_o1;
  assign est_accept = est_valid && est_ready;
  assign rd_en = valid_o1 || est_accept;
  assign rd_tag = valid_o1 ? obs_o1.tag : est.tag;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      forward_o3_r2 <= valid_o2 && obs_o2.tag == rd_tag;
      forward_o4_r2 <= valid_o3 && tag_o3 == rd_tag;
    end
  end

  // A record written in this or the last cycle is not in the read data, so it is taken from the
  // write stages.
  assign base = forward_o3_r2 ? record_o3 : forward_o4_r2 ? record_o4 : record_t'(rd_data);

  // observation merge
  always_comb begin
    merged = base;
    if (obs_o2.fresh) begin
      merged = '0;
      merged.best_offsets = obs_o2.offsets;
      merged.best_ones = obs_o2.ones;
      merged.best_syn = obs_o2.syn;
    end else if (obs_o2.syn < base.best_syn) begin
      merged.second_valid = 1'b1;
      merged.second_offsets = base.best_offsets;
      merged.second_syn = base.best_syn;
      merged.best_offsets = obs_o2.offsets;
      merged.best_ones = obs_o2.ones;
      merged.best_syn = obs_o2.syn;
    end else if (!base.second_valid || obs_o2.syn < base.second_syn) begin
      merged.second_valid = 1'b1;
      merged.second_offsets = obs_o2.offsets;
      merged.second_syn = obs_o2.syn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o2 <= 1'b0;
      valid_o3 <= 1'b0;
    end else if (valid_o1 || valid_o2 || valid_o3) begin
      valid_o2 <= valid_o1;
      valid_o3 <= valid_o2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_o1) begin
      obs_o2 <= obs_o1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_o2) begin
      tag_o3 <= obs_o2.tag;
      record_o3 <= merged;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_o3) begin
      record_o4 <= record_o3;
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(NUM_TAGS)
  ) u_records (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_tag),
      .rd_data(rd_data),
      .wr_en  (valid_o3),
      .wr_addr(tag_o3),
      .wr_data(record_o3)
  );

  // estimate stage 1: settings of the job's slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
      valid_e3 <= 1'b0;
      valid_e4 <= 1'b0;
      valid_e5 <= 1'b0;
      est_rsp_valid <= 1'b0;
    end else if (est_accept || valid_e2 || valid_e3 || valid_e4 || valid_e5 || est_rsp_valid) begin
      valid_e2 <= est_accept;
      valid_e3 <= valid_e2;
      valid_e4 <= valid_e3;
      valid_e5 <= valid_e4;
      est_rsp_valid <= valid_e5;
    end
  end

  always_ff @(posedge clk) begin
    if (est_accept) begin
      tag_e2  <= est.tag;
      live_e2 <= live[est.tag];
      cfg_e2  <= est_cfg[est.slot][est.ptype];
      cols_e2 <= slot_cfg[est.slot].cols;
    end
  end

  // estimate stage 2: offset spread and ones excess
  assign excess = $signed(
      {1'b0, base.best_ones}
  ) - $signed(
      EXCESS_W'({cols_e2, HALF_PAGE_SHIFT'(0)})
  );

  always_ff @(posedge clk) begin
    if (valid_e2) begin
      tag_e3  <= tag_e2;
      live_e3 <= live_e2;
      cfg_e3  <= cfg_e2;
      best_e3 <= base.best_offsets;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        diff_e3[k] <= base.second_valid ?
            diff_t'(base.best_offsets[k]) - diff_t'(base.second_offsets[k]) : '0;
      end
      excess_abs_e3 <= BIT_COUNT_W'(excess < 0 ? -excess : excess);
      excess_neg_e3 <= excess < 0;
      excess_pos_e3 <= excess > 0;
    end
  end

  // estimate stage 3: gains
  assign ones_product = excess_abs_e3 * cfg_e3.gain_ones;

  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      syn_product[k] = SYN_PRODUCT_W'($signed(diff_e3[k]) * $signed({1'b0, cfg_e3.gain_syn}));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e3) begin
      tag_e4 <= tag_e3;
      live_e4 <= live_e3;
      limit_e4 <= cfg_e3.limit;
      best_e4 <= best_e3;
      ones_move_e4 <= ONES_MOVE_W'(ones_product >> ONES_SHIFT);
      excess_neg_e4 <= excess_neg_e3;
      excess_pos_e4 <= excess_pos_e3;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        syn_move_e4[k] <= syn_move_t'($signed(syn_product[k]) >>> SYN_SHIFT);
      end
    end
  end

  // estimate stage 4: sum and limit, even levels move against the ones excess
  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      logic  down;
      logic  up;
      move_t sum;
      down = k % 2 == 0 ? excess_pos_e4 : excess_neg_e4;
      up   = k % 2 == 0 ? excess_neg_e4 : excess_pos_e4;
      sum  = move_t'(syn_move_e4[k]);
      if (down) begin
        sum = sum - move_t'({1'b0, ones_move_e4});
      end else if (up) begin
        sum = sum + move_t'({1'b0, ones_move_e4});
      end
      if (sum > move_t'({1'b0, limit_e4})) begin
        move[k] = move_t'({1'b0, limit_e4});
      end else if (sum < -move_t'({1'b0, limit_e4})) begin
        move[k] = -move_t'({1'b0, limit_e4});
      end else begin
        move[k] = sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e4) begin
      tag_e5  <= tag_e4;
      live_e5 <= live_e4;
      best_e5 <= best_e4;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        move_e5[k] <= move[k];
      end
    end
  end

  // estimate stage 5: add to the best read and clamp
  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      level[k] = LEVEL_W'($signed(best_e5[k])) + LEVEL_W'(move_e5[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e5) begin
      est_rsp.tag <= tag_e5;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        if (!live_e5) begin
          est_rsp.offsets[k] <= '0;
        end else if (level[k] > LEVEL_MAX) begin
          est_rsp.offsets[k] <= offset_t'(LEVEL_MAX);
        end else if (level[k] < LEVEL_MIN) begin
          est_rsp.offsets[k] <= offset_t'(LEVEL_MIN);
        end else begin
          est_rsp.offsets[k] <= offset_t'(level[k]);
        end
      end
    end
  end

  logic unused_slot_cfg;
  assign unused_slot_cfg = ^slot_cfg;

endmodule
