module ugr_ms_drain
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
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

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        last;
  } place_t;

  typedef struct packed {
    place_t     place;
    pair_data_t data;
  } entry_t;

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
  entry_t push_entry;
  entry_t [FIFO_DEPTH-1:0] fifo_q;
  logic [FIFO_PTR_W-1:0] head_q;
  logic [FIFO_PTR_W-1:0] tail_q;
  logic [FIFO_COUNT_W-1:0] count_q;
  logic start;
  logic pop;
  logic rd_issue;
  logic [FIFO_COUNT_W:0] reserved;

  assign start = pool_drain_start_valid && !busy_q;
  assign drain_pool_idle = !busy_q;
  assign pop = ms_verify_dec_valid && verify_ms_dec_ready;

  // a read is issued only when its pair has a fifo entry once it lands
  assign reserved = (FIFO_COUNT_W + 1)'(count_q) + (FIFO_COUNT_W + 1)'(inflight_q) -
      (FIFO_COUNT_W + 1)'(pop);
  assign rd_issue = busy_q && !rd_done_q && (reserved < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));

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
    push_entry.place = inflight_place_q;
    for (int unsigned h = 0; h < 2; h++) begin
      line_t decision;
      for (int unsigned l = 0; l < LIFT; l++) begin
        decision[l] = post_drain_rd_data[h][l].post[MS_POST_W-1];
      end
      push_entry.data[h] = inflight_place_q.cols_valid[h] ?
          rotate_up(decision, inflight_frame_q[h]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (inflight_q) begin
      fifo_q[tail_q] <= push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (inflight_q || pop) begin
      if (inflight_q) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + FIFO_COUNT_W'(inflight_q) - FIFO_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || (pop && fifo_q[head_q].place.last)) begin
      busy_q <= start;
    end
  end

  assign drain_pool_done_valid = pop && fifo_q[head_q].place.last;

  assign ms_verify_dec_valid   = (count_q != '0);
  always_comb begin
    ms_verify_dec.tag = tag_q;
    ms_verify_dec.slot = slot_q;
    ms_verify_dec.age = age_q;
    ms_verify_dec.pair = fifo_q[head_q].place.pair;
    ms_verify_dec.cols_valid = fifo_q[head_q].place.cols_valid;
    ms_verify_dec.last = fifo_q[head_q].place.last;
    ms_verify_dec.data = fifo_q[head_q].data;
  end

endmodule
