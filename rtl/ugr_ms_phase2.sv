module ugr_ms_phase2
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   dec_phase2_start,
    input  logic                   dec_phase2_flush,
    input  logic [MS_OFFSET_W-1:0] dec_phase2_offset,
    input  logic                   dec_phase2_fixed,
    input  logic [BIT_COUNT_W-1:0] dec_phase2_count,
    output logic                   phase2_dec_busy,
    output logic                   phase2_dec_summary_empty,

    // layer summaries and Q from phase 1
    input  logic        phase1_summary_valid,
    input  check_word_t phase1_summary,
    input  logic        q_head_valid,
    input  q_entry_t    q_head,
    output logic        phase2_q_pop,

    // write back into the decoding set
    output logic       [1:0]              phase2_post_wr_en,
    output bank_addr_t [1:0]              phase2_post_wr_addr,
    output post_word_t [1:0]              phase2_post_wr_data,
    output logic       [1:0][SHIFT_W-1:0] phase2_frame_wr_value,
    output logic       [1:0][  COL_W-1:0] phase2_issue_clear_col,
    output logic                          phase2_issue_layer_done,

    // end of every iteration
    output logic                   phase2_dec_verdict_valid,
    output logic                   phase2_dec_verdict_clean,
    output logic [  MS_ITER_W-1:0] phase2_dec_verdict_iter,
    output logic [BIT_COUNT_W-1:0] phase2_dec_count
);

  localparam int unsigned SUMMARY_PTR_W = $clog2(SUMMARY_DEPTH);
  localparam int unsigned SUMMARY_COUNT_W = $clog2(SUMMARY_DEPTH + 1);
  localparam int unsigned DELTA_W = LANE_COUNT_W + 1;

  check_word_t [SUMMARY_DEPTH-1:0] summary_q;
  logic [SUMMARY_PTR_W-1:0] summary_head_q;
  logic [SUMMARY_PTR_W-1:0] summary_tail_q;
  logic [SUMMARY_COUNT_W-1:0] summary_count_q;
  check_word_t summary_head;
  logic [MS_ITER_W-1:0] allowed_iter_q;
  logic pop;

  logic [4:2] valid_q;
  layer_circ_t [1:0] circ_s2_q;
  logic layer_start_s2_q;
  logic layer_end_s2_q;
  logic iter_last_s2_q;
  logic [MS_ITER_W-1:0] iter_s2_q;
  logic layer_end_s3_q;
  logic iter_last_s3_q;
  logic [MS_ITER_W-1:0] iter_s3_q;
  post_word_t [1:0] post_s2_q;
  line_t [1:0] new_dec_s2_q;
  line_t [1:0] old_dec_s2_q;
  line_t [1:0] hard_s2_q;
  post_word_t [1:0] post_s1;
  line_t [1:0] new_dec_s1;
  line_t [1:0] old_dec_s1;
  line_t [1:0] hard_s1;

  line_t parity_q;
  line_t parity_next;
  logic changed_s3_q;
  line_groups_t [1:0] new_groups_s3_q;
  line_groups_t [1:0] old_groups_s3_q;
  logic [DELTA_W-1:0] new_sum_s4_q;
  logic [DELTA_W-1:0] old_sum_s4_q;
  logic layer_bad;
  logic dirty_q;
  logic verdict_valid_q;
  logic verdict_clean_q;
  logic [MS_ITER_W-1:0] verdict_iter_q;
  logic [BIT_COUNT_W-1:0] count_q;
  line_t [1:0] mask_s2;

  // layer summaries, oldest first
  function automatic logic [SUMMARY_PTR_W-1:0] summary_next(logic [SUMMARY_PTR_W-1:0] pointer);
    return (pointer == SUMMARY_PTR_W'(SUMMARY_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign summary_head = summary_q[summary_head_q];

  always_ff @(posedge clk) begin
    if (phase1_summary_valid) begin
      summary_q[summary_tail_q] <= phase1_summary;
    end
  end

  assign pop = q_head_valid && (summary_count_q != '0) &&
      (dec_phase2_fixed || (q_head.meta.iter <= allowed_iter_q)) && !dec_phase2_flush;
  assign phase2_q_pop = pop;
  assign phase2_issue_layer_done = pop && q_head.meta.layer_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_head_q  <= '0;
      summary_tail_q  <= '0;
      summary_count_q <= '0;
    end else if (dec_phase2_flush || dec_phase2_start || phase1_summary_valid ||
                 phase2_issue_layer_done) begin
      if (dec_phase2_flush || dec_phase2_start) begin
        summary_head_q  <= '0;
        summary_tail_q  <= '0;
        summary_count_q <= '0;
      end else begin
        if (phase1_summary_valid) begin
          summary_tail_q <= summary_next(summary_tail_q);
        end
        if (phase2_issue_layer_done) begin
          summary_head_q <= summary_next(summary_head_q);
        end
        summary_count_q <= summary_count_q + SUMMARY_COUNT_W'(phase1_summary_valid) -
            SUMMARY_COUNT_W'(phase2_issue_layer_done);
      end
    end
  end

  assign phase2_dec_summary_empty = (summary_count_q == '0);

  // an iteration is released only once the one before it has been judged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_iter_q <= '0;
    end else if (dec_phase2_start || verdict_valid_q) begin
      allowed_iter_q <= dec_phase2_start ? '0 : verdict_iter_q + 1'b1;
    end
  end

  // s1: new message and posterior
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        q_lane_t  lane;
        message_t message;
        lane = q_head.q[h][l];
        message = check_message(summary_head[l], {q_head.meta.pos, 1'(h)}, lane.q[MS_POST_W-1],
                                dec_phase2_offset);
        post_s1[h][l].post = saturate(widen_post(lane.q) + widen_message(message));
        post_s1[h][l].hard = lane.hard;
        new_dec_s1[h][l] = post_s1[h][l].post[MS_POST_W-1];
        old_dec_s1[h][l] = lane.old_dec;
        hard_s1[h][l] = lane.hard;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (pop || (valid_q != '0)) begin
      valid_q <= {valid_q[3:2], pop};
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      circ_s2_q <= q_head.meta.circ;
      layer_start_s2_q <= q_head.meta.layer_start;
      layer_end_s2_q <= q_head.meta.layer_end;
      iter_last_s2_q <= q_head.meta.iter_last;
      iter_s2_q <= q_head.meta.iter;
      post_s2_q <= post_s1;
      new_dec_s2_q <= new_dec_s1;
      old_dec_s2_q <= old_dec_s1;
      hard_s2_q <= hard_s1;
    end
  end

  // s2: write back and parity
  for (genvar h = 0; h < 2; h++) begin : g_write
    assign phase2_post_wr_en[h] = valid_q[2] && circ_s2_q[h].valid;
    assign phase2_post_wr_addr[h] = bank_addr_t'(circ_s2_q[h].col >> 1);
    assign phase2_post_wr_data[h] = post_s2_q[h];
    assign phase2_frame_wr_value[h] = circ_s2_q[h].shift;
    assign phase2_issue_clear_col[h] = circ_s2_q[h].col;
    assign mask_s2[h] = {LIFT{circ_s2_q[h].valid}};
  end

  assign parity_next = (layer_start_s2_q ? '0 : parity_q) ^ (new_dec_s2_q[0] & mask_s2[0]) ^
      (new_dec_s2_q[1] & mask_s2[1]);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      parity_q <= parity_next;
      layer_end_s3_q <= layer_end_s2_q;
      iter_last_s3_q <= iter_last_s2_q;
      iter_s3_q <= iter_s2_q;
      changed_s3_q <= (((new_dec_s2_q[0] ^ old_dec_s2_q[0]) & mask_s2[0]) |
                       ((new_dec_s2_q[1] ^ old_dec_s2_q[1]) & mask_s2[1])) != '0;
      for (int unsigned h = 0; h < 2; h++) begin
        new_groups_s3_q[h] <= line_groups((new_dec_s2_q[h] ^ hard_s2_q[h]) & mask_s2[h]);
        old_groups_s3_q[h] <= line_groups((old_dec_s2_q[h] ^ hard_s2_q[h]) & mask_s2[h]);
      end
    end
  end

  // s3: verdicts and sums
  assign layer_bad = layer_end_s3_q && (parity_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= 1'b0;
      verdict_valid_q <= 1'b0;
      verdict_clean_q <= 1'b0;
      verdict_iter_q <= '0;
    end else if (dec_phase2_start || valid_q[3] || verdict_valid_q) begin
      if (dec_phase2_start) begin
        dirty_q <= 1'b0;
        verdict_valid_q <= 1'b0;
      end else begin
        verdict_valid_q <= valid_q[3] && iter_last_s3_q;
        if (valid_q[3]) begin
          dirty_q <= !iter_last_s3_q && (dirty_q || changed_s3_q || layer_bad);
          verdict_clean_q <= !(dirty_q || changed_s3_q || layer_bad);
          verdict_iter_q <= iter_s3_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      new_sum_s4_q <= DELTA_W'(line_ones(
          new_groups_s3_q[0]
      )) + DELTA_W'(line_ones(
          new_groups_s3_q[1]
      ));
      old_sum_s4_q <= DELTA_W'(line_ones(
          old_groups_s3_q[0]
      )) + DELTA_W'(line_ones(
          old_groups_s3_q[1]
      ));
    end
  end

  // s4: corrected-bit count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (dec_phase2_start || valid_q[4]) begin
      count_q <= dec_phase2_start ? dec_phase2_count :
          count_q + BIT_COUNT_W'(new_sum_s4_q) - BIT_COUNT_W'(old_sum_s4_q);
    end
  end

  assign phase2_dec_busy = (valid_q != '0) || verdict_valid_q;
  assign phase2_dec_verdict_valid = verdict_valid_q;
  assign phase2_dec_verdict_clean = verdict_clean_q;
  assign phase2_dec_verdict_iter = verdict_iter_q;
  assign phase2_dec_count = count_q;

endmodule
