module ugr_ms_dec
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the set pool
    input  logic                       pool_dec_start_valid,
    input  tag_t                       pool_dec_start_tag,
    input  slot_t                      pool_dec_start_slot,
    input  logic     [      ROW_W-1:0] pool_dec_start_rows,
    input  logic     [     CIRC_W-1:0] pool_dec_start_entries,
    input  logic     [MS_OFFSET_W-1:0] pool_dec_start_offset,
    input  logic     [  MS_ITER_W-1:0] pool_dec_start_limit,
    input  logic                       pool_dec_start_fixed,
    input  logic     [BIT_COUNT_W-1:0] pool_dec_start_count,
    output logic                       dec_pool_idle,
    input  tag_vec_t                   intake_abort_vec,

    // layer list
    output logic            ms_code_layer_valid,
    output code_layer_req_t ms_code_layer_req,
    input  layer_slot_t     code_ms_layer,

    // posteriors of the decoding set
    output logic       [1:0]              dec_post_rd_en,
    output bank_addr_t [1:0]              dec_post_rd_addr,
    input  post_word_t [1:0]              post_dec_rd_data,
    output logic       [1:0]              dec_post_wr_en,
    output bank_addr_t [1:0]              dec_post_wr_addr,
    output post_word_t [1:0]              dec_post_wr_data,
    output bank_addr_t [1:0]              dec_frame_rd_addr,
    input  logic       [1:0][SHIFT_W-1:0] post_dec_frame_rd_value,
    output logic       [1:0][SHIFT_W-1:0] dec_frame_wr_value,

    // outcome
    output logic                   dec_pool_done_valid,
    output logic                   dec_pool_done_converged,
    output logic                   dec_pool_done_aborted,
    output logic [     ITER_W-1:0] dec_pool_done_iterations,
    output logic [BIT_COUNT_W-1:0] dec_pool_done_corrected
);

  typedef enum logic [1:0] {
    DEC_IDLE,
    DEC_RUN,
    DEC_DONE
  } dec_state_e;

  dec_state_e state_q;
  tag_t tag_q;
  logic [MS_OFFSET_W-1:0] offset_q;
  logic [MS_ITER_W-1:0] limit_q;
  logic fixed_q;
  logic abort_q;
  logic start;
  logic flush;
  logic stop_q;
  logic converged_q;
  logic [MS_ITER_W-1:0] iterations_q;
  logic [Q_COUNT_W-1:0] reserved_q;
  logic empty;

  logic issue_done;
  logic token_valid;
  token_t token;
  logic phase1_busy;
  logic q_wr_valid;
  q_entry_t q_wr_entry;
  logic summary_valid;
  check_word_t summary;
  logic q_head_valid;
  q_entry_t q_head;
  logic q_pop;
  logic phase2_busy;
  logic summary_empty;
  logic [1:0][COL_W-1:0] clear_col;
  logic layer_done;
  logic verdict_valid;
  logic verdict_clean;
  logic [MS_ITER_W-1:0] verdict_iter;
  logic [BIT_COUNT_W-1:0] count;
  logic verdict_stop;

  assign start = pool_dec_start_valid && (state_q == DEC_IDLE);
  assign dec_pool_idle = (state_q == DEC_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      offset_q <= '0;
      limit_q <= '0;
      fixed_q <= 1'b0;
    end else if (start) begin
      tag_q <= pool_dec_start_tag;
      offset_q <= pool_dec_start_offset;
      limit_q <= pool_dec_start_limit;
      fixed_q <= pool_dec_start_fixed;
    end
  end

  // abort at layer starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (state_q != DEC_IDLE) begin
      abort_q <= intake_abort_vec[tag_q];
    end
  end

  // stop when clean or at limit
  assign verdict_stop = verdict_valid &&
      ((verdict_clean && !fixed_q) || (verdict_iter + 1'b1 == limit_q));
  assign flush = verdict_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
      converged_q <= 1'b0;
      iterations_q <= '0;
    end else if (start || verdict_stop) begin
      stop_q <= !start;
      converged_q <= !start && verdict_clean;
      iterations_q <= start ? '0 : verdict_iter + 1'b1;
    end
  end

  // Q entries owed to phase 2, counted from issue so that the memory never overflows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (start || flush || token_valid || q_pop) begin
      if (start || flush) begin
        reserved_q <= '0;
      end else begin
        reserved_q <= reserved_q + Q_COUNT_W'(token_valid) - Q_COUNT_W'(q_pop);
      end
    end
  end

  assign empty = issue_done && !phase1_busy && (reserved_q == '0) && summary_empty && !phase2_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DEC_IDLE;
    end else if (start || (state_q != DEC_IDLE)) begin
      case (state_q)
        DEC_IDLE: state_q <= DEC_RUN;
        DEC_RUN:  if (empty && !start) state_q <= DEC_DONE;
        DEC_DONE: state_q <= DEC_IDLE;
        default:  state_q <= DEC_IDLE;
      endcase
    end
  end

  assign dec_pool_done_valid = (state_q == DEC_DONE);
  assign dec_pool_done_converged = stop_q && converged_q;
  assign dec_pool_done_aborted = !stop_q;
  assign dec_pool_done_iterations = stop_q ? ITER_W'(iterations_q) : '0;
  assign dec_pool_done_corrected = stop_q ? count : '0;

  ugr_ms_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dec_issue_start          (start),
      .dec_issue_slot           (pool_dec_start_slot),
      .dec_issue_rows           (pool_dec_start_rows),
      .dec_issue_entries        (pool_dec_start_entries),
      .dec_issue_limit          (pool_dec_start_limit),
      .dec_issue_abort          (abort_q),
      .dec_issue_flush          (flush),
      .dec_issue_q_space        (reserved_q < Q_COUNT_W'(Q_DEPTH)),
      .issue_dec_done           (issue_done),
      .ms_code_layer_valid      (ms_code_layer_valid),
      .ms_code_layer_req        (ms_code_layer_req),
      .code_ms_layer            (code_ms_layer),
      .issue_frame_rd_addr      (dec_frame_rd_addr),
      .post_issue_frame_rd_value(post_dec_frame_rd_value),
      .phase2_issue_clear_en    (dec_post_wr_en),
      .phase2_issue_clear_col   (clear_col),
      .phase2_issue_layer_done  (layer_done),
      .issue_token_valid        (token_valid),
      .issue_token              (token)
  );

  for (genvar h = 0; h < 2; h++) begin : g_read
    assign dec_post_rd_en[h]   = token_valid && token.meta.circ[h].valid;
    assign dec_post_rd_addr[h] = bank_addr_t'(token.meta.circ[h].col >> 1);
  end

  ugr_ms_phase1 u_phase1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_phase1_flush    (flush),
      .dec_phase1_offset   (offset_q),
      .phase1_dec_busy     (phase1_busy),
      .issue_token_valid   (token_valid),
      .issue_token         (token),
      .post_phase1_rd_data (post_dec_rd_data),
      .phase1_q_wr_valid   (q_wr_valid),
      .phase1_q_wr_entry   (q_wr_entry),
      .phase1_summary_valid(summary_valid),
      .phase1_summary      (summary)
  );

  ugr_ms_qfifo u_qfifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush || start),
      .wr_valid  (q_wr_valid),
      .wr_entry  (q_wr_entry),
      .head_valid(q_head_valid),
      .head      (q_head),
      .pop       (q_pop)
  );

  ugr_ms_phase2 u_phase2 (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_phase2_start        (start),
      .dec_phase2_flush        (flush),
      .dec_phase2_offset       (offset_q),
      .dec_phase2_fixed        (fixed_q),
      .dec_phase2_count        (pool_dec_start_count),
      .phase2_dec_busy         (phase2_busy),
      .phase2_dec_summary_empty(summary_empty),
      .phase1_summary_valid    (summary_valid),
      .phase1_summary          (summary),
      .q_head_valid            (q_head_valid),
      .q_head                  (q_head),
      .phase2_q_pop            (q_pop),
      .phase2_post_wr_en       (dec_post_wr_en),
      .phase2_post_wr_addr     (dec_post_wr_addr),
      .phase2_post_wr_data     (dec_post_wr_data),
      .phase2_frame_wr_value   (dec_frame_wr_value),
      .phase2_issue_clear_col  (clear_col),
      .phase2_issue_layer_done (layer_done),
      .phase2_dec_verdict_valid(verdict_valid),
      .phase2_dec_verdict_clean(verdict_clean),
      .phase2_dec_verdict_iter (verdict_iter),
      .phase2_dec_count        (count)
  );

endmodule
