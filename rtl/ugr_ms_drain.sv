module ugr_ms_drain
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the set pool
    input  logic              pool_drain_start_valid,
    input  tag_t              pool_drain_start_tag,
    input  slot_t             pool_drain_start_slot,
    input  age_t              pool_drain_start_age,
    input  logic  [COL_W-1:0] pool_drain_start_cols,
    output logic              drain_pool_idle,
    output logic              drain_pool_done_valid,

    // owned set
    output logic                          drain_post_rd_en,
    output bank_addr_t                    drain_post_rd_addr,
    input  post_word_t [1:0]              post_drain_rd_data,
    input  logic       [1:0][SHIFT_W-1:0] post_drain_frame_rd_value,

    // stream to ugr_verify
    output logic      ms_verify_dec_valid,
    output dec_pair_t ms_verify_dec,
    input  logic      verify_ms_dec_ready
);

  typedef struct packed {
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        last;
  } place_t;

  logic busy_q;
  tag_t tag_q;
  slot_t slot_q;
  age_t age_q;
  pair_t last_pair_q;
  logic cols_odd_q;
  pair_t rd_pair_q;
  logic rd_done_q;
  logic inflight_q;
  place_t inflight_place_q;
  logic [1:0][SHIFT_W-1:0] inflight_frame_q;
  pair_data_t push_data;
  logic fifo_room;
  logic start;
  logic rd_issue;

  assign start = pool_drain_start_valid && !busy_q;
  assign drain_pool_idle = !busy_q;
  assign rd_issue = busy_q && !rd_done_q && fifo_room;

  assign drain_post_rd_en = rd_issue;
  assign drain_post_rd_addr = bank_addr_t'(rd_pair_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      slot_q <= '0;
      age_q <= '0;
      last_pair_q <= '0;
      cols_odd_q <= 1'b0;
    end else if (start) begin
      tag_q <= pool_drain_start_tag;
      slot_q <= pool_drain_start_slot;
      age_q <= pool_drain_start_age;
      last_pair_q <= pair_t'((pool_drain_start_cols - 1'b1) >> 1);
      cols_odd_q <= pool_drain_start_cols[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pair_q <= '0;
      rd_done_q <= 1'b0;
    end else if (start || rd_issue) begin
      if (start) begin
        rd_pair_q <= '0;
        rd_done_q <= 1'b0;
      end else begin
        rd_pair_q <= rd_pair_q + 1'b1;
        rd_done_q <= (rd_pair_q == last_pair_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else if (busy_q || inflight_q) begin
      inflight_q <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      inflight_place_q.pair <= rd_pair_q;
      inflight_place_q.cols_valid <= {!(cols_odd_q && (rd_pair_q == last_pair_q)), 1'b1};
      inflight_place_q.last <= (rd_pair_q == last_pair_q);
      inflight_frame_q <= post_drain_frame_rd_value;
    end
  end

  // decisions back in column order
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      line_t decision;
      for (int unsigned l = 0; l < LIFT; l++) begin
        decision[l] = post_drain_rd_data[h][l].post[MS_POST_W-1];
      end
      push_data[h] = inflight_place_q.cols_valid[h] ? rotate_up(decision, inflight_frame_q[h]) : '0;
    end
  end

  ugr_drain_fifo u_fifo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .drain_fifo_tag            (tag_q),
      .drain_fifo_slot           (slot_q),
      .drain_fifo_age            (age_q),
      .drain_fifo_push_valid     (inflight_q),
      .drain_fifo_push_pair      (inflight_place_q.pair),
      .drain_fifo_push_cols_valid(inflight_place_q.cols_valid),
      .drain_fifo_push_last      (inflight_place_q.last),
      .drain_fifo_push_data      (push_data),
      .fifo_drain_room           (fifo_room),
      .fifo_drain_done_valid     (drain_pool_done_valid),
      .fifo_verify_dec_valid     (ms_verify_dec_valid),
      .fifo_verify_dec           (ms_verify_dec),
      .verify_fifo_dec_ready     (verify_ms_dec_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || drain_pool_done_valid) begin
      busy_q <= start;
    end
  end

endmodule
