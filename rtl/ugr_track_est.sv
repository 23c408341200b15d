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
  localparam int unsigned OFFSET_MAX = 2 ** (OFFSET_W - 1) - 1;
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'(OFFSET_MAX);
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = -LEVEL_W'(OFFSET_MAX + 1);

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
  tag_vec_t                         live_q;
  logic                             obs_fresh;

  // record reads, shared by observations and estimates
  logic                             est_accept;
  logic                             record_rd_en;
  tag_t                             record_rd_tag;
  logic                             forward_s3_s2;
  logic                             forward_s4_s2;
  logic        [      RECORD_W-1:0] record_rd_data;
  record_t                          base;

  // observation pipeline
  logic                             obs_valid_s1;
  obs_t                             obs_s1;
  logic                             obs_valid_s2;
  obs_t                             obs_s2;
  record_t                          obs_merged;
  logic                             obs_valid_s3;
  tag_t                             obs_tag_s3;
  record_t                          obs_record_s3;
  record_t                          obs_record_s4;

  // estimate pipeline
  logic                             est_valid_s2;
  tag_t                             est_tag_s2;
  logic                             est_live_s2;
  est_cfg_t                         est_cfg_s2;
  logic        [         COL_W-1:0] est_cols_s2;
  logic signed [      EXCESS_W-1:0] est_excess;
  logic                             est_valid_s3;
  tag_t                             est_tag_s3;
  logic                             est_live_s3;
  est_cfg_t                         est_cfg_s3;
  offsets_t                         est_best_s3;
  diff_t       [    NUM_LEVELS-1:0] est_spread_s3;
  logic        [   BIT_COUNT_W-1:0] est_excess_magnitude_s3;
  logic                             est_excess_neg_s3;
  logic                             est_excess_pos_s3;
  logic        [ONES_PRODUCT_W-1:0] est_ones_product;
  logic        [ SYN_PRODUCT_W-1:0] est_syn_product         [NUM_LEVELS];
  logic                             est_valid_s4;
  tag_t                             est_tag_s4;
  logic                             est_live_s4;
  logic        [      OFFSET_W-1:0] est_limit_s4;
  offsets_t                         est_best_s4;
  logic        [   ONES_MOVE_W-1:0] est_ones_move_s4;
  logic                             est_excess_neg_s4;
  logic                             est_excess_pos_s4;
  syn_move_t   [    NUM_LEVELS-1:0] est_syn_move_s4;
  move_t                            est_move                [NUM_LEVELS];
  logic                             est_valid_s5;
  tag_t                             est_tag_s5;
  logic                             est_live_s5;
  offsets_t                         est_best_s5;
  move_t       [    NUM_LEVELS-1:0] est_move_s5;
  logic signed [       LEVEL_W-1:0] est_level               [NUM_LEVELS];

  // job state per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (lookup_accept || observe_valid) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (observe_valid && observe.tag == tag_t'(t)) begin
          live_q[t] <= 1'b1;
        end else if (lookup_accept && lookup_tag == tag_t'(t)) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  // a lookup in the same cycle counts as earlier than the observation
  assign obs_fresh = observe.first || !live_q[observe.tag] || (lookup_accept && lookup_tag == observe.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_valid_s1 <= 1'b0;
    end else if (observe_valid || obs_valid_s1) begin
      obs_valid_s1 <= observe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (observe_valid) begin
      obs_s1 <= '{
          tag: observe.tag,
          fresh: obs_fresh,
          offsets: observe.offsets,
          ones: observe.ones,
          syn: observe.syndrome_weight
      };
    end
  end

  // record read: the observation of the last cycle goes first
  assign est_ready = ports_open && !obs_valid_s1;
  assign est_accept = est_valid && est_ready;
  assign record_rd_en = obs_valid_s1 || est_accept;
  assign record_rd_tag = obs_valid_s1 ? obs_s1.tag : est.tag;

  always_ff @(posedge clk) begin
    if (record_rd_en) begin
      forward_s3_s2 <= obs_valid_s2 && obs_s2.tag == record_rd_tag;
      forward_s4_s2 <= obs_valid_s3 && obs_tag_s3 == record_rd_tag;
    end
  end

  // A record written in this or the last cycle is not in the read data, so it is taken from the
  // write stages.
  assign base = forward_s3_s2 ? obs_record_s3 : forward_s4_s2 ? obs_record_s4 : record_t'(record_rd_data);

  // observation merge
  always_comb begin
    obs_merged = base;
    if (obs_s2.fresh) begin
      obs_merged = '0;
      obs_merged.best_offsets = obs_s2.offsets;
      obs_merged.best_ones = obs_s2.ones;
      obs_merged.best_syn = obs_s2.syn;
    end else if (obs_s2.syn < base.best_syn) begin
      obs_merged.second_valid = 1'b1;
      obs_merged.second_offsets = base.best_offsets;
      obs_merged.second_syn = base.best_syn;
      obs_merged.best_offsets = obs_s2.offsets;
      obs_merged.best_ones = obs_s2.ones;
      obs_merged.best_syn = obs_s2.syn;
    end else if (!base.second_valid || obs_s2.syn < base.second_syn) begin
      obs_merged.second_valid = 1'b1;
      obs_merged.second_offsets = obs_s2.offsets;
      obs_merged.second_syn = obs_s2.syn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_valid_s2 <= 1'b0;
      obs_valid_s3 <= 1'b0;
    end else if (obs_valid_s1 || obs_valid_s2 || obs_valid_s3) begin
      obs_valid_s2 <= obs_valid_s1;
      obs_valid_s3 <= obs_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (obs_valid_s1) begin
      obs_s2 <= obs_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (obs_valid_s2) begin
      obs_tag_s3 <= obs_s2.tag;
      obs_record_s3 <= obs_merged;
    end
  end

  always_ff @(posedge clk) begin
    if (obs_valid_s3) begin
      obs_record_s4 <= obs_record_s3;
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(NUM_TAGS)
  ) u_records (
      .clk    (clk),
      .rd_en  (record_rd_en),
      .rd_addr(record_rd_tag),
      .rd_data(record_rd_data),
      .wr_en  (obs_valid_s3),
      .wr_addr(obs_tag_s3),
      .wr_data(obs_record_s3)
  );

  // estimate stage 1: settings of the job's slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s2  <= 1'b0;
      est_valid_s3  <= 1'b0;
      est_valid_s4  <= 1'b0;
      est_valid_s5  <= 1'b0;
      est_rsp_valid <= 1'b0;
    end else if (est_accept || est_valid_s2 || est_valid_s3 || est_valid_s4 || est_valid_s5 || est_rsp_valid) begin
      est_valid_s2  <= est_accept;
      est_valid_s3  <= est_valid_s2;
      est_valid_s4  <= est_valid_s3;
      est_valid_s5  <= est_valid_s4;
      est_rsp_valid <= est_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (est_accept) begin
      est_tag_s2  <= est.tag;
      est_live_s2 <= live_q[est.tag];
      est_cfg_s2  <= est_cfg[est.slot][est.ptype];
      est_cols_s2 <= slot_cfg[est.slot].cols;
    end
  end

  // estimate stage 2: offset spread and ones excess
  assign est_excess = $signed(
      {1'b0, base.best_ones}
  ) - $signed(
      EXCESS_W'({est_cols_s2, HALF_PAGE_SHIFT'(0)})
  );

  always_ff @(posedge clk) begin
    if (est_valid_s2) begin
      est_tag_s3  <= est_tag_s2;
      est_live_s3 <= est_live_s2;
      est_cfg_s3  <= est_cfg_s2;
      est_best_s3 <= base.best_offsets;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        est_spread_s3[k] <= base.second_valid ?
            diff_t'(base.best_offsets[k]) - diff_t'(base.second_offsets[k]) : '0;
      end
      est_excess_magnitude_s3 <= BIT_COUNT_W'(est_excess < 0 ? -est_excess : est_excess);
      est_excess_neg_s3 <= est_excess < 0;
      est_excess_pos_s3 <= est_excess > 0;
    end
  end

  // estimate stage 3: gains
  assign est_ones_product = est_excess_magnitude_s3 * est_cfg_s3.gain_ones;

  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      est_syn_product[k] =
          SYN_PRODUCT_W'($signed(est_spread_s3[k]) * $signed({1'b0, est_cfg_s3.gain_syn}));
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_s3) begin
      est_tag_s4 <= est_tag_s3;
      est_live_s4 <= est_live_s3;
      est_limit_s4 <= est_cfg_s3.limit;
      est_best_s4 <= est_best_s3;
      est_ones_move_s4 <= ONES_MOVE_W'(est_ones_product >> ONES_SHIFT);
      est_excess_neg_s4 <= est_excess_neg_s3;
      est_excess_pos_s4 <= est_excess_pos_s3;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        est_syn_move_s4[k] <= syn_move_t'($signed(est_syn_product[k]) >>> SYN_SHIFT);
      end
    end
  end

  // estimate stage 4: sum and limit, even levels move against the ones excess
  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      logic  down;
      logic  up;
      move_t sum;
      down = k % 2 == 0 ? est_excess_pos_s4 : est_excess_neg_s4;
      up   = k % 2 == 0 ? est_excess_neg_s4 : est_excess_pos_s4;
      sum  = move_t'(est_syn_move_s4[k]);
      if (down) begin
        sum = sum - move_t'({1'b0, est_ones_move_s4});
      end else if (up) begin
        sum = sum + move_t'({1'b0, est_ones_move_s4});
      end
      if (sum > move_t'({1'b0, est_limit_s4})) begin
        est_move[k] = move_t'({1'b0, est_limit_s4});
      end else if (sum < -move_t'({1'b0, est_limit_s4})) begin
        est_move[k] = -move_t'({1'b0, est_limit_s4});
      end else begin
        est_move[k] = sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_s4) begin
      est_tag_s5  <= est_tag_s4;
      est_live_s5 <= est_live_s4;
      est_best_s5 <= est_best_s4;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        est_move_s5[k] <= est_move[k];
      end
    end
  end

  // estimate stage 5: add to the best read and clamp
  always_comb begin
    for (int k = 0; k < NUM_LEVELS; k++) begin
      est_level[k] = LEVEL_W'($signed(est_best_s5[k])) + LEVEL_W'(est_move_s5[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_s5) begin
      est_rsp.tag <= est_tag_s5;
      for (int k = 0; k < NUM_LEVELS; k++) begin
        if (!est_live_s5) begin
          est_rsp.offsets[k] <= '0;
        end else if (est_level[k] > LEVEL_MAX) begin
          est_rsp.offsets[k] <= offset_t'(LEVEL_MAX);
        end else if (est_level[k] < LEVEL_MIN) begin
          est_rsp.offsets[k] <= offset_t'(LEVEL_MIN);
        end else begin
          est_rsp.offsets[k] <= offset_t'(est_level[k]);
        end
      end
    end
  end

  // only the column count of a slot is read
  logic unused_slot_cfg;
  assign unused_slot_cfg = ^slot_cfg;

endmodule
