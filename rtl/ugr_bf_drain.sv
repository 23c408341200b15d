module ugr_bf_drain
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the buffer pool
    input  logic              pool_drain_start_valid,
    input  tag_t              pool_drain_start_tag,
    input  slot_t             pool_drain_start_slot,
    input  age_t              pool_drain_start_age,
    input  logic  [COL_W-1:0] pool_drain_start_cols,
    output logic              drain_pool_idle,
    output logic              drain_pool_done_valid,

    // owned buffer
    output logic                      drain_buf_rd_en,
    output logic       [Y_ADDR_W-1:0] drain_buf_y_rd_addr,
    output logic       [D_ADDR_W-1:0] drain_buf_d_rd_addr,
    input  line_t      [         1:0] buf_drain_y_rd_data,
    input  diff_pair_t                buf_drain_d_rd_data,

    // stream to ugr_verify
    output logic      bf_verify_dec_valid,
    output dec_pair_t bf_verify_dec,
    input  logic      verify_bf_dec_ready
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
  pair_data_t push_data;
  logic fifo_room;
  logic start;
  logic rd_issue;

  assign start = pool_drain_start_valid && !busy_q;
  assign drain_pool_idle = !busy_q;
  assign rd_issue = busy_q && !rd_done_q && fifo_room;

  assign drain_buf_rd_en = rd_issue;
  assign drain_buf_y_rd_addr = Y_ADDR_W'(rd_pair_q);
  assign drain_buf_d_rd_addr = D_ADDR_W'(rd_pair_q);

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
    end else if (start) begin
      rd_pair_q <= '0;
      rd_done_q <= 1'b0;
    end else if (rd_issue) begin
      rd_pair_q <= rd_pair_q + 1'b1;
      rd_done_q <= (rd_pair_q == last_pair_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else if (busy_q || inflight_q) begin
      inflight_q <= rd_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_place_q <= '0;
    end else if (rd_issue) begin
      inflight_place_q.pair <= rd_pair_q;
      inflight_place_q.cols_valid <= {!(cols_odd_q && (rd_pair_q == last_pair_q)), 1'b1};
      inflight_place_q.last <= (rd_pair_q == last_pair_q);
    end
  end

  // decoded word x = y XOR (x XOR y)
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      push_data[h] = inflight_place_q.cols_valid[h] ?
          (buf_drain_y_rd_data[h] ^ buf_drain_d_rd_data[h].diff) : '0;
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
      .fifo_verify_dec_valid     (bf_verify_dec_valid),
      .fifo_verify_dec           (bf_verify_dec),
      .verify_fifo_dec_ready     (verify_bf_dec_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || drain_pool_done_valid) begin
      busy_q <= start;
    end
  end

endmodule
