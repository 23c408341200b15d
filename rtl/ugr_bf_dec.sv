module ugr_bf_dec
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job from the buffer pool
    input  logic                                          pool_dec_start_valid,
    input  tag_t                                          pool_dec_start_tag,
    input  slot_t                                         pool_dec_start_slot,
    input  logic     [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] pool_dec_start_thresh,
    input  logic     [  BF_WEIGHT_W-1:0]                  pool_dec_start_weight,
    input  logic     [    BF_ITER_W-1:0]                  pool_dec_start_limit,
    input  logic     [        COL_W-1:0]                  pool_dec_start_cols,
    output logic                                          dec_pool_idle,
    input  tag_vec_t                                      intake_abort_vec,

    // column lists
    output logic          bf_code_dec_valid,
    output code_col_req_t bf_code_dec_req,
    input  pair_list_t    code_bf_dec_list,

    // owned buffer
    output logic                      dec_buf_y_rd_en,
    output logic       [Y_ADDR_W-1:0] dec_buf_y_rd_addr,
    input  line_t      [         1:0] buf_dec_y_rd_data,
    output logic                      dec_buf_d_rd_en,
    output logic       [D_ADDR_W-1:0] dec_buf_d_rd_addr,
    input  diff_pair_t                buf_dec_d_rd_data,
    output logic                      dec_buf_d_wr_en,
    output logic       [D_ADDR_W-1:0] dec_buf_d_wr_addr,
    output diff_pair_t                dec_buf_d_wr_data,

    // decode outcome
    output logic                   dec_pool_done_valid,
    output logic                   dec_pool_done_converged,
    output logic                   dec_pool_done_aborted,
    output logic [     ITER_W-1:0] dec_pool_done_iterations,
    output logic [BIT_COUNT_W-1:0] dec_pool_done_corrected
);

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_SYN,
    DEC_RUN,
    DEC_FLUSH,
    DEC_DONE
  } dec_state_e;

  // slot pipeline by issue age
  typedef struct packed {
    logic                   run;
    logic                   stop;
    logic                   aborting;
    logic [BF_ITER_W-1:0]   pass;
    pair_t                  pair;
    logic [BF_THRESH_W-1:0] thresh;
    pair_valid_t            cols_valid;
  } stage_t;

  localparam int unsigned STAGES = 8;
  localparam int unsigned LIST_STAGE = CODE_LIST_LATENCY;
  localparam int unsigned CHECK_STAGE = 6;
  localparam int unsigned WRITE_STAGE = 8;
  localparam int unsigned THRESH_INDEX_W = $clog2(BF_THRESHOLDS);
  localparam int unsigned FLIPS_HELD = BF_FLIP_DELAY - 1;
  localparam int unsigned SYNDROME_READ_STAGE = 3;

  if (CHECK_STAGE - SYNDROME_READ_STAGE + 1 != BF_FLIP_DELAY) begin : g_bad_flip_delay
    $error(
        "ugr_bf_dec has a flip delay of %0d, not %0d",
        CHECK_STAGE - SYNDROME_READ_STAGE + 1,
        BF_FLIP_DELAY
    );
  end

  if (CODE_LIST_LATENCY != 2) begin : g_bad_latency
    $error("ugr_bf_dec aligns its buffer read to a list latency of 2");
  end

  dec_state_e state_q;
  tag_t tag_q;
  slot_t slot_q;
  logic [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] thresh_q;
  logic [BF_WEIGHT_W-1:0] weight_q;
  logic [BF_ITER_W-1:0] limit_q;
  pair_t last_pair_q;
  logic cols_odd_q;
  logic abort_q;
  logic active;
  logic start;

  // issue
  logic [SYN_CNT_W-1:0] syn_cnt_q;
  logic syn_load_q;
  logic [BF_ITER_W-1:0] pass_q;
  pair_t pair_q;
  logic boundary;
  logic at_limit;
  logic issue_run;
  logic issue_stop;
  stage_t issue;
  stage_t [STAGES:1] stage_q;
  logic pipe_busy;

  // syndrome and stop rule
  line_t [ROWS_MAX-1:0] syn_q;
  line_t [ROWS_MAX-1:0] syn_delta;
  logic zero_q;
  logic zero_s5_q;
  logic zero_s6_q;
  logic [FLIPS_HELD-1:0] flipped_q;
  logic conv_now;
  logic conv_found_q;
  logic [ITER_W-1:0] conv_iter_q;
  logic stop_seen_q;
  logic stop_abort_q;

  // datapath registers, named by stage
  row_hot_t [PAIR_CIRCS-1:0] hot_s3_q;
  row_hot_t [PAIR_CIRCS-1:0] hot_s4_q;
  row_hot_t [PAIR_CIRCS-1:0] hot_s5_q;
  row_hot_t [PAIR_CIRCS-1:0] hot_s6_q;
  logic [PAIR_CIRCS-1:0][SHIFT_W-1:0] shift_s3_q;
  logic [PAIR_CIRCS-1:0][SHIFT_W-1:0] shift_s4_q;
  logic [PAIR_CIRCS-1:0][SHIFT_W-1:0] shift_s5_q;
  logic [PAIR_CIRCS-1:0][SHIFT_W-1:0] shift_s6_q;
  diff_pair_t word_s3_q;
  diff_pair_t word_s4_q;
  diff_pair_t word_s5_q;
  line_t [PAIR_CIRCS-1:0] part_s4_q;
  unsat_t [1:0][LIFT-1:0] unsat_s5_q;
  line_t [PAIR_CIRCS-1:0] back_s6_q;
  line_t [1:0] flip_s6_q;
  line_t [1:0] diff_s6_q;
  line_t [1:0] diff_s7_q;
  line_t [1:0] diff_s8_q;
  lane_count_t [1:0] count_old_s6_q;
  logic [LANE_COUNT_W:0] old_sum_s7_q;
  logic [LANE_COUNT_W:0] old_sum_s8_q;
  group_count_t [1:0][LINE_GROUPS-1:0] group_s7_q;
  lane_count_t [1:0] count_s8_q;
  logic [BIT_COUNT_W-1:0] total_q;

  line_t [PAIR_CIRCS-1:0] select_s3;
  unsat_t [1:0][LIFT-1:0] unsat_s4;
  line_t [1:0] flip_s5;
  line_t [PAIR_CIRCS-1:0] back_s5;
  lane_count_t [1:0] count_s7;

  assign active = (state_q != DEC_IDLE);
  assign start = pool_dec_start_valid && (state_q == DEC_IDLE);
  assign dec_pool_idle = (state_q == DEC_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      slot_q <= '0;
      thresh_q <= '0;
      weight_q <= '0;
      limit_q <= '0;
      last_pair_q <= '0;
      cols_odd_q <= 1'b0;
    end else if (start) begin
      tag_q <= pool_dec_start_tag;
      slot_q <= pool_dec_start_slot;
      thresh_q <= pool_dec_start_thresh;
      weight_q <= pool_dec_start_weight;
      limit_q <= pool_dec_start_limit;
      last_pair_q <= pair_t'((pool_dec_start_cols - 1'b1) >> 1);
      cols_odd_q <= pool_dec_start_cols[0];
    end
  end

  // abort at pass boundaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (active) begin
      abort_q <= intake_abort_vec[tag_q];
    end
  end

  // engine state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DEC_IDLE;
    end else if (start || active) begin
      case (state_q)
        DEC_IDLE:  if (start) state_q <= DEC_SYN;
        DEC_SYN:   if (syn_cnt_q == SYN_CNT_W'(SYN_ROWS_PER_HALF - 1)) state_q <= DEC_RUN;
        DEC_RUN:   if (conv_found_q || issue_stop) state_q <= DEC_FLUSH;
        DEC_FLUSH: if (!pipe_busy && (conv_found_q || stop_seen_q)) state_q <= DEC_DONE;
        DEC_DONE:  state_q <= DEC_IDLE;
        default:   state_q <= DEC_IDLE;
      endcase
    end
  end

  // syndrome fetch
  assign dec_buf_y_rd_en   = (state_q == DEC_SYN);
  assign dec_buf_y_rd_addr = Y_ADDR_W'(SYN_BASE + syn_cnt_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_cnt_q  <= '0;
      syn_load_q <= 1'b0;
    end else if (active || start) begin
      syn_cnt_q  <= (state_q == DEC_SYN) ? syn_cnt_q + 1'b1 : '0;
      syn_load_q <= (state_q == DEC_SYN);
    end
  end

  // slot issue
  assign boundary   = (pair_q == '0);
  assign at_limit   = boundary && (pass_q == limit_q);
  assign issue_stop = (state_q == DEC_RUN) && !conv_found_q && (at_limit || (boundary && abort_q));
  assign issue_run  = (state_q == DEC_RUN) && !conv_found_q && !issue_stop;

  always_comb begin
    issue.run = issue_run;
    issue.stop = issue_stop;
    issue.aborting = !at_limit;
    issue.pass = pass_q;
    issue.pair = pair_q;
    issue.thresh = (pass_q >= BF_ITER_W'(BF_THRESHOLDS - 1)) ?
        thresh_q[BF_THRESHOLDS-1] : thresh_q[pass_q[THRESH_INDEX_W-1:0]];
    issue.cols_valid = {!(cols_odd_q && (pair_q == last_pair_q)), 1'b1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '0;
      pair_q <= '0;
    end else if (start) begin
      pass_q <= '0;
      pair_q <= '0;
    end else if (issue_run) begin
      pass_q <= (pair_q == last_pair_q) ? pass_q + 1'b1 : pass_q;
      pair_q <= (pair_q == last_pair_q) ? '0 : pair_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (active) begin
      stage_q <= {stage_q[STAGES-1:1], issue};
    end
  end

  always_comb begin
    pipe_busy = 1'b0;
    for (int unsigned n = 1; n <= STAGES; n++) begin
      pipe_busy = pipe_busy || stage_q[n].run || stage_q[n].stop;
    end
  end

  assign bf_code_dec_valid = issue_run;
  assign bf_code_dec_req.slot = slot_q;
  assign bf_code_dec_req.pair = pair_q;

  // buffer read and lists
  assign dec_buf_d_rd_en = stage_q[LIST_STAGE-1].run;
  assign dec_buf_d_rd_addr = D_ADDR_W'(stage_q[LIST_STAGE-1].pair);

  // stage 2: lists and decisions
  always_ff @(posedge clk) begin
    if (stage_q[2].run) begin
      for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
        hot_s3_q[k] <= row_hot(
            code_bf_dec_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].valid,
            code_bf_dec_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].row
        );
        shift_s3_q[k] <= code_bf_dec_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].shift;
      end
      word_s3_q <= buf_dec_d_rd_data;
    end
  end

  // stage 3: row select, rotate high
  always_comb begin
    for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
      select_s3[k] = '0;
      for (int unsigned r = 0; r < ROWS_MAX; r++) begin
        select_s3[k] = select_s3[k] | (syn_q[r] & {LIFT{hot_s3_q[k][r]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[SYNDROME_READ_STAGE].run) begin
      for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
        part_s4_q[k] <= rotate_up(select_s3[k], shift_s3_q[k] & SHIFT_HIGH);
      end
      hot_s4_q   <= hot_s3_q;
      shift_s4_q <= shift_s3_q;
      word_s4_q  <= word_s3_q;
    end
  end

  // stage 4: rotate low, counts
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        unsat_s4[h][l] = '0;
      end
      for (int unsigned e = 0; e < COL_WEIGHT_MAX; e++) begin
        line_t full;
        full = rotate_up(part_s4_q[h*COL_WEIGHT_MAX+e], shift_s4_q[h*COL_WEIGHT_MAX+e] & SHIFT_LOW);
        for (int unsigned l = 0; l < LIFT; l++) begin
          unsat_s4[h][l] = unsat_s4[h][l] + unsat_t'(full[l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[4].run) begin
      unsat_s5_q <= unsat_s4;
      hot_s5_q   <= hot_s4_q;
      shift_s5_q <= shift_s4_q;
      word_s5_q  <= word_s4_q;
    end
  end

  // stage 5: energy and flips
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        logic [ENERGY_W-1:0] energy;
        energy = ENERGY_W'(unsat_s5_q[h][l]) +
            (word_s5_q[h].diff[l] ? ENERGY_W'(weight_q) : ENERGY_W'(0));
        flip_s5[h][l] = stage_q[5].run && stage_q[5].cols_valid[h] &&
            (energy >= ENERGY_W'(stage_q[5].thresh));
      end
    end
    for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
      back_s5[k] = rotate_down(flip_s5[k/COL_WEIGHT_MAX], shift_s5_q[k] & SHIFT_HIGH);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[5].run) begin
      back_s6_q  <= back_s5;
      flip_s6_q  <= flip_s5;
      hot_s6_q   <= hot_s5_q;
      shift_s6_q <= shift_s5_q;
      for (int unsigned h = 0; h < 2; h++) begin
        diff_s6_q[h] <= word_s5_q[h].diff ^ flip_s5[h];
        count_old_s6_q[h] <= word_s5_q[h].count;
      end
    end
  end

  // stage 6: syndrome update
  always_comb begin
    line_t [PAIR_CIRCS-1:0] back_full;
    for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
      back_full[k] = rotate_down(back_s6_q[k], shift_s6_q[k] & SHIFT_LOW);
    end
    for (int unsigned r = 0; r < ROWS_MAX; r++) begin
      syn_delta[r] = '0;
      for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
        syn_delta[r] = syn_delta[r] ^ (back_full[k] & {LIFT{hot_s6_q[k][r]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_q <= '0;
    end else if (syn_load_q) begin
      syn_q <= {buf_dec_y_rd_data, syn_q[ROWS_MAX-1:2]};
    end else if (stage_q[CHECK_STAGE].run) begin
      syn_q <= syn_q ^ syn_delta;
    end
  end

  // stop rule: zero syndrome at the slot's read and no flip of the three slots before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= 1'b0;
      zero_s5_q <= 1'b0;
      zero_s6_q <= 1'b0;
      flipped_q <= '0;
    end else if (active) begin
      zero_q <= (syn_q == '0);
      zero_s5_q <= zero_q;
      zero_s6_q <= zero_s5_q;
      flipped_q <= {
        flipped_q[FLIPS_HELD-2:0], stage_q[CHECK_STAGE].run && ((flip_s6_q[0] | flip_s6_q[1]) != '0)
      };
    end
  end

  assign conv_now = (stage_q[CHECK_STAGE].run || stage_q[CHECK_STAGE].stop) && zero_s6_q &&
      (flipped_q == '0) && !conv_found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_found_q <= 1'b0;
      conv_iter_q  <= '0;
      stop_seen_q  <= 1'b0;
      stop_abort_q <= 1'b0;
    end else if (start) begin
      conv_found_q <= 1'b0;
      stop_seen_q  <= 1'b0;
      stop_abort_q <= 1'b0;
    end else if (conv_now) begin
      conv_found_q <= 1'b1;
      conv_iter_q  <= ITER_W'(stage_q[CHECK_STAGE].pass) + ITER_W'(stage_q[CHECK_STAGE].pair != '0);
    end else if (stage_q[CHECK_STAGE].stop && !conv_found_q) begin
      stop_seen_q  <= 1'b1;
      stop_abort_q <= stage_q[CHECK_STAGE].aborting;
    end
  end

  // corrected-bit count
  always_ff @(posedge clk) begin
    if (stage_q[6].run) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned g = 0; g < LINE_GROUPS; g++) begin
          group_s7_q[h][g] <= group_ones(diff_s6_q[h][g*POP_GROUP+:POP_GROUP]);
        end
      end
      diff_s7_q <= diff_s6_q;
      old_sum_s7_q <= count_old_s6_q[0] + count_old_s6_q[1];
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      count_s7[h] = line_ones(group_s7_q[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[7].run) begin
      count_s8_q <= count_s7;
      diff_s8_q <= diff_s7_q;
      old_sum_s8_q <= old_sum_s7_q;
    end
  end

  assign dec_buf_d_wr_en   = stage_q[WRITE_STAGE].run;
  assign dec_buf_d_wr_addr = D_ADDR_W'(stage_q[WRITE_STAGE].pair);
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      dec_buf_d_wr_data[h].count = count_s8_q[h];
      dec_buf_d_wr_data[h].diff  = diff_s8_q[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (start) begin
      total_q <= '0;
    end else if (stage_q[WRITE_STAGE].run) begin
      total_q <= total_q + BIT_COUNT_W'(count_s8_q[0]) + BIT_COUNT_W'(count_s8_q[1]) -
          BIT_COUNT_W'(old_sum_s8_q);
    end
  end

  // outcome
  assign dec_pool_done_valid = (state_q == DEC_DONE);
  assign dec_pool_done_converged = conv_found_q || (stop_seen_q && !stop_abort_q && zero_q);
  assign dec_pool_done_aborted = !conv_found_q && stop_seen_q && stop_abort_q;
  assign dec_pool_done_iterations = conv_found_q ? conv_iter_q :
      (stop_abort_q ? '0 : ITER_W'(limit_q));
  assign dec_pool_done_corrected = total_q;

endmodule
