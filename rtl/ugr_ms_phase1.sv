module ugr_ms_phase1
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   dec_phase1_flush,
    input  logic [MS_OFFSET_W-1:0] dec_phase1_offset,
    output logic                   phase1_dec_busy,

    // issued entry
    input logic             issue_token_valid,
    input token_t           issue_token,
    input post_word_t [1:0] post_phase1_rd_data,

    // to phase 2
    output logic        phase1_q_wr_valid,
    output q_entry_t    phase1_q_wr_entry,
    output logic        phase1_summary_valid,
    output check_word_t phase1_summary
);

  localparam logic [SHIFT_W-1:0] TURN_HIGH = 8'hF0;
  localparam logic [SHIFT_W-1:0] TURN_LOW = 8'h0F;

  logic [4:1] valid_q;
  token_t token_s1_q;
  token_t token_s2_q;
  meta_t meta_s3_q;
  logic [ROW_W-1:0] row_s3_q;
  logic [CIRC_W-1:0] index_s3_q;
  meta_t meta_s4_q;
  logic [ROW_W-1:0] row_s4_q;
  logic [CIRC_W-1:0] index_s4_q;
  post_word_t [1:0] word_s2_q;
  post_word_t [1:0] word_s3_q;
  line_t [1:0] sign_s2_q;
  check_word_t row_s2_q;
  message_t [1:0][LIFT-1:0] old_s3_q;
  q_word_t [1:0] q_s4_q;
  check_word_t acc_q;
  check_word_t acc_next;
  line_t [1:0] sign_rd_data;
  line_t [1:0] sign_s4;
  check_word_t row_rd_data;
  q_word_t [1:0] q_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (dec_phase1_flush || issue_token_valid || (valid_q != '0)) begin
      valid_q <= dec_phase1_flush ? '0 : {valid_q[3:1], issue_token_valid};
    end
  end

  assign phase1_dec_busy = (valid_q != '0);

  // messages and signs
  ugr_ram_1r1w #(
      .WIDTH($bits(check_word_t)),
      .DEPTH(ROWS_MAX)
  ) u_rows (
      .clk    (clk),
      .rd_en  (issue_token_valid && issue_token.meta.layer_start),
      .rd_addr(issue_token.row),
      .rd_data(row_rd_data),
      .wr_en  (valid_q[4] && meta_s4_q.layer_end),
      .wr_addr(row_s4_q),
      .wr_data(acc_q)
  );

  ugr_ram_1r1w #(
      .WIDTH(2 * LIFT),
      .DEPTH(CIRCS_MAX)
  ) u_signs (
      .clk    (clk),
      .rd_en  (issue_token_valid),
      .rd_addr(issue_token.index),
      .rd_data(sign_rd_data),
      .wr_en  (valid_q[4]),
      .wr_addr(index_s4_q),
      .wr_data(sign_s4)
  );

  // stage 1: high rotation bits
  always_ff @(posedge clk) begin
    if (issue_token_valid) begin
      token_s1_q <= issue_token;
    end
    if (valid_q[1]) begin
      token_s2_q <= token_s1_q;
      sign_s2_q  <= sign_rd_data;
      for (int unsigned h = 0; h < 2; h++) begin
        word_s2_q[h] <= turn_lanes(post_phase1_rd_data[h], token_s1_q.turn[h] & TURN_HIGH);
      end
    end
    if (valid_q[1] && token_s1_q.meta.layer_start) begin
      row_s2_q <= row_rd_data;
    end
  end

  // stage 2: rotate low, old messages
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      meta_s3_q  <= token_s2_q.meta;
      row_s3_q   <= token_s2_q.row;
      index_s3_q <= token_s2_q.index;
      for (int unsigned h = 0; h < 2; h++) begin
        word_s3_q[h] <= turn_lanes(word_s2_q[h], token_s2_q.turn[h] & TURN_LOW);
        for (int unsigned l = 0; l < LIFT; l++) begin
          old_s3_q[h][l] <= (token_s2_q.meta.iter == '0) ? '0 : check_message(
              row_s2_q[l], {token_s2_q.meta.pos, 1'(h)}, sign_s2_q[h][l], dec_phase1_offset);
        end
      end
    end
  end

  // stage 3: Q and minima
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        q_s3[h][l].q = saturate(widen_post(word_s3_q[h][l].post) - widen_message(old_s3_q[h][l]));
        q_s3[h][l].hard = word_s3_q[h][l].hard;
        q_s3[h][l].old_dec = word_s3_q[h][l].post[MS_POST_W-1];
      end
    end
    for (int unsigned l = 0; l < LIFT; l++) begin
      mag_t [1:0] magnitude;
      logic [1:0] sign;
      circ_pos_t [1:0] position;
      logic [1:0] valid;
      for (int unsigned h = 0; h < 2; h++) begin
        magnitude[h] = magnitude_of(q_s3[h][l].q);
        sign[h] = q_s3[h][l].q[MS_POST_W-1];
        position[h] = {meta_s3_q.pos, 1'(h)};
        valid[h] = meta_s3_q.circ[h].valid;
      end
      acc_next[l] = merge_check(meta_s3_q.layer_start ? CHECK_INIT : acc_q[l], valid, magnitude,
                                sign, position);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      acc_q <= acc_next;
      meta_s4_q <= meta_s3_q;
      row_s4_q <= row_s3_q;
      index_s4_q <= index_s3_q;
      q_s4_q <= q_s3;
    end
  end

  assign phase1_summary_valid = valid_q[3] && meta_s3_q.layer_end;
  assign phase1_summary = acc_next;

  // stage 4: Q and signs out
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned l = 0; l < LIFT; l++) begin
        sign_s4[h][l] = q_s4_q[h][l].q[MS_POST_W-1];
      end
    end
  end

  assign phase1_q_wr_valid = valid_q[4];
  assign phase1_q_wr_entry.meta = meta_s4_q;
  assign phase1_q_wr_entry.q = q_s4_q;

endmodule
