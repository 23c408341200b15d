module ugr_cal_count
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // one drain pair and its two region words, in the cycle after the region read
    input logic                                     pair_valid,
    input logic                                     pair_first,
    input pair_valid_t                              pair_cols_valid,
    input pair_data_t                               pair_data,
    input logic        [1:0][LIFT*CAL_REGION_W-1:0] pair_regions,

    // sample counts
    output logic [         2:0]                  count_valid,
    output logic                                 count_restart,
    output logic [CAL_BINS-1:0][CAL_COUNT_W-1:0] count_q
);

  localparam int unsigned LANES = 2 * LIFT;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned BLOCK = 8;
  localparam int unsigned BLOCKS = GROUPS / BLOCK;
  localparam int unsigned BLOCK_COUNT_W = $clog2(GROUP * BLOCK + 1);
  localparam int unsigned PAIR_COUNT_W = $clog2(LANES + 1);

  if (GROUPS % BLOCK != 0 || BLOCKS != 8) begin : g_bad_tree
    $error("ugr_cal_count sums eight blocks of eight groups, got %0d groups", GROUPS);
  end

  // bin of every lane, one-hot
  logic [LANES-1:0][CAL_BIN_INDEX_W-1:0] lane_bin;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][CAL_BINS-1:0] lane_onehot;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned column;
      int unsigned offset;
      column = lane / LIFT;
      offset = lane % LIFT;
      lane_bin[lane] = {
        pair_data[column][offset], pair_regions[column][offset*CAL_REGION_W+:CAL_REGION_W]
      };
      lane_valid[lane] = pair_cols_valid[column];
      lane_onehot[lane] = lane_valid[lane] ? (CAL_BINS'(1) << lane_bin[lane]) : '0;
    end
  end

  // stage 1: one-hot decode and counts of eight lanes
  logic [CAL_BINS-1:0][GROUPS-1:0][GROUP_W-1:0] group_count;
  logic [CAL_BINS-1:0][GROUPS-1:0][GROUP_W-1:0] group_count_s1;
  logic valid_s1;
  logic first_s1;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    for (genvar bin = 0; bin < CAL_BINS; bin++) begin : g_bin
      logic [GROUP-1:0] hit;

      for (genvar lane = 0; lane < GROUP; lane++) begin : g_lane
        assign hit[lane] = lane_onehot[group*GROUP+lane][bin];
      end

      assign group_count[bin][group] = sum8_bits(hit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else if (valid_s1 || pair_valid) begin
      valid_s1 <= pair_valid;
      first_s1 <= pair_first;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      group_count_s1 <= group_count;
    end
  end

  // stage 2: counts of 64 lanes
  logic [CAL_BINS-1:0][BLOCKS-1:0][BLOCK_COUNT_W-1:0] block_count_s2;
  logic valid_s2;
  logic first_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
    end else if (valid_s2 || valid_s1) begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int bin = 0; bin < CAL_BINS; bin++) begin
        for (int block = 0; block < BLOCKS; block++) begin
          block_count_s2[bin][block] <=
              BLOCK_COUNT_W'(sum8_groups(group_count_s1[bin][block*BLOCK+:BLOCK]));
        end
      end
    end
  end

  // stage 3: counts of the pair
  logic [CAL_BINS-1:0][PAIR_COUNT_W-1:0] pair_count_s3;
  logic valid_s3;
  logic first_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
    end else if (valid_s3 || valid_s2) begin
      valid_s3 <= valid_s2;
      first_s3 <= first_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int bin = 0; bin < CAL_BINS; bin++) begin
        pair_count_s3[bin] <= PAIR_COUNT_W'(sum8_blocks(block_count_s2[bin]));
      end
    end
  end

  // sample counts, restarted by the first pair of a sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (valid_s3) begin
      for (int bin = 0; bin < CAL_BINS; bin++) begin
        count_q[bin] <= (first_s3 ? '0 : count_q[bin]) + CAL_COUNT_W'(pair_count_s3[bin]);
      end
    end
  end

  assign count_valid   = {valid_s1, valid_s2, valid_s3};
  assign count_restart = valid_s3 && first_s3;

  // balanced adder trees
  function automatic logic [GROUP_W-1:0] sum8_bits(logic [GROUP-1:0] bits);
    logic [1:0] pair0, pair1, pair2, pair3;
    logic [2:0] quad0, quad1;
    pair0 = 2'(bits[0]) + 2'(bits[1]);
    pair1 = 2'(bits[2]) + 2'(bits[3]);
    pair2 = 2'(bits[4]) + 2'(bits[5]);
    pair3 = 2'(bits[6]) + 2'(bits[7]);
    quad0 = 3'(pair0) + 3'(pair1);
    quad1 = 3'(pair2) + 3'(pair3);
    return GROUP_W'(quad0) + GROUP_W'(quad1);
  endfunction

  function automatic logic [BLOCK_COUNT_W-1:0] sum8_groups(logic [BLOCK-1:0][GROUP_W-1:0] counts);
    logic [GROUP_W:0] pair0, pair1, pair2, pair3;
    logic [GROUP_W+1:0] quad0, quad1;
    pair0 = (GROUP_W + 1)'(counts[0]) + (GROUP_W + 1)'(counts[1]);
    pair1 = (GROUP_W + 1)'(counts[2]) + (GROUP_W + 1)'(counts[3]);
    pair2 = (GROUP_W + 1)'(counts[4]) + (GROUP_W + 1)'(counts[5]);
    pair3 = (GROUP_W + 1)'(counts[6]) + (GROUP_W + 1)'(counts[7]);
    quad0 = (GROUP_W + 2)'(pair0) + (GROUP_W + 2)'(pair1);
    quad1 = (GROUP_W + 2)'(pair2) + (GROUP_W + 2)'(pair3);
    return BLOCK_COUNT_W'(quad0) + BLOCK_COUNT_W'(quad1);
  endfunction

  function automatic logic [PAIR_COUNT_W-1:0] sum8_blocks(
      logic [BLOCKS-1:0][BLOCK_COUNT_W-1:0] counts);
    logic [BLOCK_COUNT_W:0] pair0, pair1, pair2, pair3;
    logic [BLOCK_COUNT_W+1:0] quad0, quad1;
    pair0 = (BLOCK_COUNT_W + 1)'(counts[0]) + (BLOCK_COUNT_W + 1)'(counts[1]);
    pair1 = (BLOCK_COUNT_W + 1)'(counts[2]) + (BLOCK_COUNT_W + 1)'(counts[3]);
    pair2 = (BLOCK_COUNT_W + 1)'(counts[4]) + (BLOCK_COUNT_W + 1)'(counts[5]);
    pair3 = (BLOCK_COUNT_W + 1)'(counts[6]) + (BLOCK_COUNT_W + 1)'(counts[7]);
    quad0 = (BLOCK_COUNT_W + 2)'(pair0) + (BLOCK_COUNT_W + 2)'(pair1);
    quad1 = (BLOCK_COUNT_W + 2)'(pair2) + (BLOCK_COUNT_W + 2)'(pair3);
    return PAIR_COUNT_W'(quad0) + PAIR_COUNT_W'(quad1);
  endfunction

endmodule
