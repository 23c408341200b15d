module ugr_llr
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           sbuf_llr_rd_valid,
    input sbuf_rd_rsp_t                   sbuf_llr_rd_rsp,
    input logic         [BIT_COUNT_W-1:0] regs_llr_erased_thresh,

    output logic        llr_bf_pair_valid,
    output hard_pair_t  llr_bf_pair,
    output logic        llr_bf_count_valid,
    output hard_count_t llr_bf_count,

    // llr table row of the soft job being loaded
    input  logic                      ms_llr_table_valid,
    input  llr_rd_req_t               ms_llr_table_req,
    output logic                      llr_regs_table_valid,
    output llr_rd_req_t               llr_regs_table_req,
    input  llr_row_t                  regs_llr_table_row,
    input  logic        [PRIOR_W-1:0] regs_llr_prior,

    // soft columns to ugr_ms
    input  logic         sbuf_llr_soft_rsp_valid,
    input  soft_rd_rsp_t sbuf_llr_soft_rsp,
    output logic         llr_ms_col_valid,
    output soft_col_t    llr_ms_col,

    // the same columns with their regions, to ugr_cal
    output logic     llr_cal_col_valid,
    output cal_col_t llr_cal_col,

    // stripe accumulator columns of a parity-assisted load
    output logic        llr_xor_rd_valid,
    output xor_rd_req_t llr_xor_rd,
    input  line_t       xor_llr_rd_data
);

  localparam int unsigned PAIR_BITS = 2 * LINE_W;
  localparam int unsigned CHUNK_BITS = 16;
  localparam int unsigned CHUNKS = PAIR_BITS / CHUNK_BITS;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_BITS + 1);
  localparam int unsigned GROUP_CHUNKS = 8;
  localparam int unsigned GROUPS = CHUNKS / GROUP_CHUNKS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_CHUNKS * CHUNK_BITS + 1);
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_BITS + 1);
  localparam int unsigned PAIR_COLS_W = 2;
  localparam int unsigned LANE_SHIFT = $clog2(LIFT);
  localparam int unsigned STAGES = 4;
  localparam int unsigned SOFT_STAGES = XOR_RD_LATENCY;
  localparam logic signed [LLR_W-1:0] LLR_HIGH = {1'b0, {(LLR_W - 1) {1'b1}}};
  localparam logic signed [LLR_W-1:0] LLR_LOW = {1'b1, {(LLR_W - 1) {1'b0}}};

  typedef struct packed {
    tag_t                   tag;
    logic                   first;
    logic                   last;
    logic [PAIR_COLS_W-1:0] cols;
  } count_meta_t;

  typedef struct packed {
    logic                assist;
    logic [PRIOR_W-1:0]  prior;
    tag_t                tag;
    logic [COL_W-1:0]    col;
    logic                last;
    llr_col_t            llr;
    line_t               hard;
    logic [2*LINE_W-1:0] diff;
  } soft_stage_t;

  logic                                                meta_valid_q    [        STAGES];
  count_meta_t                                         meta_q          [        STAGES];

  logic        [     PAIR_BITS-1:0]                    pair_bits;
  logic        [        CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic        [        GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_q;
  logic        [  PAIR_COUNT_W-1:0]                    pair_count_q;
  logic        [   BIT_COUNT_W-1:0]                    ones_total_q;
  logic        [         COL_W-1:0]                    cols_total_q;
  logic        [   BIT_COUNT_W-1:0]                    zeros_total;

  logic        [LLR_RD_LATENCY-1:0]                    table_pending_q;
  assist_t                                             assist_pending_q[LLR_RD_LATENCY];
  llr_row_t                                            table_row_q;
  assist_t                                             assist_q;
  logic        [       PRIOR_W-1:0]                    prior_q;
  llr_col_t                                            col_llr;
  logic        [   SOFT_STAGES-1:0]                    soft_valid_q;
  soft_stage_t [   SOFT_STAGES-1:0]                    soft_q;
  logic                                                soft_en;
  llr_col_t                                            col_assisted;
  logic                                                unused;

  // pass-through stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_bf_pair_valid <= 1'b0;
    end else if (sbuf_llr_rd_valid || llr_bf_pair_valid) begin
      llr_bf_pair_valid <= sbuf_llr_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sbuf_llr_rd_valid) begin
      llr_bf_pair <= sbuf_llr_rd_rsp;
    end
  end

  // count metadata follows the pairs through the popcount stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        meta_valid_q[stage] <= 1'b0;
        meta_q[stage] <= '0;
      end
    end else if (llr_bf_pair_valid || meta_valid_q[0] || meta_valid_q[1] || meta_valid_q[2] ||
                 meta_valid_q[3]) begin
      meta_valid_q[0] <= llr_bf_pair_valid;
      meta_q[0] <= '{
          tag: llr_bf_pair.tag,
          first: llr_bf_pair.first,
          last: llr_bf_pair.last,
          cols: PAIR_COLS_W'(llr_bf_pair.cols_valid[0]) + PAIR_COLS_W'(llr_bf_pair.cols_valid[1])
      };
      for (int stage = 1; stage < STAGES; stage++) begin
        meta_valid_q[stage] <= meta_valid_q[stage-1];
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // stage 1: sixteen-bit chunks of the valid columns
  assign pair_bits = {
    llr_bf_pair.data[1] & {LINE_W{llr_bf_pair.cols_valid[1]}},
    llr_bf_pair.data[0] & {LINE_W{llr_bf_pair.cols_valid[0]}}
  };

  always_ff @(posedge clk) begin
    if (llr_bf_pair_valid) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        chunk_count_q[chunk] <= CHUNK_COUNT_W'($countones(pair_bits[chunk*CHUNK_BITS+:CHUNK_BITS]));
      end
    end
  end

  // stage 2: groups of eight chunks
  always_ff @(posedge clk) begin
    if (meta_valid_q[0]) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_COUNT_W-1:0] sum;
        sum = '0;
        for (int chunk = 0; chunk < GROUP_CHUNKS; chunk++) begin
          sum = sum + GROUP_COUNT_W'(chunk_count_q[group*GROUP_CHUNKS+chunk]);
        end
        group_count_q[group] <= sum;
      end
    end
  end

  // stage 3: the pair
  always_ff @(posedge clk) begin
    if (meta_valid_q[1]) begin
      pair_count_q <= PAIR_COUNT_W'(group_count_q[0]) + PAIR_COUNT_W'(group_count_q[1]) +
          PAIR_COUNT_W'(group_count_q[2]) + PAIR_COUNT_W'(group_count_q[3]);
    end
  end

  // stage 4: the page, restarted by its first pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_total_q <= '0;
      cols_total_q <= '0;
    end else if (meta_valid_q[2]) begin
      ones_total_q <= (meta_q[2].first ? '0 : ones_total_q) + BIT_COUNT_W'(pair_count_q);
      cols_total_q <= (meta_q[2].first ? '0 : cols_total_q) + COL_W'(meta_q[2].cols);
    end
  end

  // result after the last pair
  assign zeros_total = {cols_total_q, LANE_SHIFT'(0)} - ones_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_bf_count_valid <= 1'b0;
      llr_bf_count <= '0;
    end else if ((meta_valid_q[3] && meta_q[3].last) || llr_bf_count_valid) begin
      llr_bf_count_valid <= meta_valid_q[3] && meta_q[3].last;
      llr_bf_count <= '{
          tag: meta_q[3].tag,
          ones: ones_total_q,
          erased: zeros_total <= regs_llr_erased_thresh
      };
    end
  end

  // table row: the request goes straight to ugr_regs and the row is held until the next one
  assign llr_regs_table_valid = ms_llr_table_valid;
  assign llr_regs_table_req   = ms_llr_table_req;

  // The assist of a request follows it to the row, so that row, prior and stripe slot change
  // together.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending_q <= '0;
      for (int stage = 0; stage < LLR_RD_LATENCY; stage++) begin
        assist_pending_q[stage] <= '0;
      end
    end else if (ms_llr_table_valid || table_pending_q != '0) begin
      table_pending_q <= (table_pending_q << 1) | LLR_RD_LATENCY'(ms_llr_table_valid);
      assist_pending_q[0] <= ms_llr_table_req.assist;
      for (int stage = 1; stage < LLR_RD_LATENCY; stage++) begin
        assist_pending_q[stage] <= assist_pending_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_row_q <= '0;
      assist_q <= '0;
      prior_q <= '0;
    end else if (table_pending_q[LLR_RD_LATENCY-1]) begin
      table_row_q <= regs_llr_table_row;
      assist_q <= assist_pending_q[LLR_RD_LATENCY-1];
      prior_q <= regs_llr_prior;
    end
  end

  // the prior index is applied by ugr_regs
  assign unused = ^assist_q.prior;

  // region {h, d} of every lane through the held row
  always_comb begin
    for (int lane = 0; lane < LIFT; lane++) begin
      col_llr[lane] = table_row_q[{
        sbuf_llr_soft_rsp.hard[lane], sbuf_llr_soft_rsp.diff[2*lane+:2]
      }];
    end
  end

  // accumulator column read beside the lookup
  assign llr_xor_rd_valid = sbuf_llr_soft_rsp_valid && assist_q.valid;
  assign llr_xor_rd = '{slot: assist_q.slot, col: sbuf_llr_soft_rsp.col};

  // Every soft column waits out the accumulator read, assisted or not, so columns keep their
  // order and spacing.
  assign soft_en = sbuf_llr_soft_rsp_valid || (soft_valid_q != '0) || llr_ms_col_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_valid_q <= '0;
      llr_ms_col_valid <= 1'b0;
    end else if (soft_en) begin
      soft_valid_q <= (soft_valid_q << 1) | SOFT_STAGES'(sbuf_llr_soft_rsp_valid);
      llr_ms_col_valid <= soft_valid_q[SOFT_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (sbuf_llr_soft_rsp_valid) begin
      soft_q[0] <= '{
          assist: assist_q.valid,
          prior: prior_q,
          tag: sbuf_llr_soft_rsp.tag,
          col: sbuf_llr_soft_rsp.col,
          last: sbuf_llr_soft_rsp.last,
          llr: col_llr,
          hard: sbuf_llr_soft_rsp.hard,
          diff: sbuf_llr_soft_rsp.diff
      };
    end
  end

  for (genvar stage = 1; stage < SOFT_STAGES; stage++) begin : g_soft_stage
    always_ff @(posedge clk) begin
      if (soft_valid_q[stage-1]) begin
        soft_q[stage] <= soft_q[stage-1];
      end
    end
  end

  // +A on an accumulator 0 and -A on a 1, saturated to the llr range
  always_comb begin
    for (int lane = 0; lane < LIFT; lane++) begin
      logic signed [LLR_W:0] prior;
      logic signed [LLR_W:0] sum;
      prior = $signed((LLR_W + 1)'(soft_q[SOFT_STAGES-1].prior));
      sum = (LLR_W + 1)'(soft_q[SOFT_STAGES-1].llr[lane]) +
          (xor_llr_rd_data[lane] ? -prior : prior);
      if (!soft_q[SOFT_STAGES-1].assist) begin
        col_assisted[lane] = soft_q[SOFT_STAGES-1].llr[lane];
      end else if (sum[LLR_W] != sum[LLR_W-1]) begin
        col_assisted[lane] = sum[LLR_W] ? llr_t'(LLR_LOW) : llr_t'(LLR_HIGH);
      end else begin
        col_assisted[lane] = sum[LLR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (soft_valid_q[SOFT_STAGES-1]) begin
      llr_ms_col <= '{
          tag: soft_q[SOFT_STAGES-1].tag,
          col: soft_q[SOFT_STAGES-1].col,
          last: soft_q[SOFT_STAGES-1].last,
          llr: col_assisted,
          hard: soft_q[SOFT_STAGES-1].hard
      };
      llr_cal_col <= '{
          tag: soft_q[SOFT_STAGES-1].tag,
          col: soft_q[SOFT_STAGES-1].col,
          last: soft_q[SOFT_STAGES-1].last,
          hard: soft_q[SOFT_STAGES-1].hard,
          diff: soft_q[SOFT_STAGES-1].diff
      };
    end
  end

  assign llr_cal_col_valid = llr_ms_col_valid;

endmodule
