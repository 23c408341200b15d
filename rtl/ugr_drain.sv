module ugr_drain
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the decoder pool
    input  logic              pool_drain_start_valid,
    input  tag_t              pool_drain_start_tag,
    input  slot_t             pool_drain_start_slot,
    input  age_t              pool_drain_start_age,
    input  logic  [COL_W-1:0] pool_drain_start_cols,
    output logic              drain_pool_idle,
    output logic              drain_pool_done_valid,

    // pair reads of the decoder memory
    output logic        drain_mem_rd_en,
    output pair_t       drain_mem_rd_pair,
    output pair_valid_t drain_mem_land_cols_valid,
    input  pair_data_t  mem_drain_land_data,

    // stream to ugr_verify
    output logic      drain_verify_dec_valid,
    output dec_pair_t drain_verify_dec,
    input  logic      verify_drain_dec_ready
);

  typedef struct packed {
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        last;
  } place_t;

  logic   busy_q;
  tag_t   tag_q;
  slot_t  slot_q;
  age_t   age_q;
  pair_t  last_pair_q;
  logic   cols_odd_q;
  pair_t  rd_pair_q;
  logic   rd_done_q;
  logic   land_valid_q;
  place_t land_place_q;
  logic   fifo_room;
  logic   start;
  logic   rd_issue;

  assign start = pool_drain_start_valid && !busy_q;
  assign drain_pool_idle = !busy_q;
  assign rd_issue = busy_q && !rd_done_q && fifo_room;

  assign drain_mem_rd_en = rd_issue;
  assign drain_mem_rd_pair = rd_pair_q;
  assign drain_mem_land_cols_valid = land_place_q.cols_valid;

  // codeword fields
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

  // read pointer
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

  // read landing one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
    end else if (busy_q || land_valid_q) begin
      land_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_place_q <= '0;
    end else if (rd_issue) begin
      land_place_q.pair <= rd_pair_q;
      land_place_q.cols_valid <= {!(cols_odd_q && (rd_pair_q == last_pair_q)), 1'b1};
      land_place_q.last <= (rd_pair_q == last_pair_q);
    end
  end

  ugr_drain_fifo u_fifo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .drain_fifo_tag            (tag_q),
      .drain_fifo_slot           (slot_q),
      .drain_fifo_age            (age_q),
      .drain_fifo_push_valid     (land_valid_q),
      .drain_fifo_push_pair      (land_place_q.pair),
      .drain_fifo_push_cols_valid(land_place_q.cols_valid),
      .drain_fifo_push_last      (land_place_q.last),
      .drain_fifo_push_data      (mem_drain_land_data),
      .fifo_drain_room           (fifo_room),
      .fifo_drain_done_valid     (drain_pool_done_valid),
      .fifo_verify_dec_valid     (drain_verify_dec_valid),
      .fifo_verify_dec           (drain_verify_dec),
      .verify_fifo_dec_ready     (verify_drain_dec_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || drain_pool_done_valid) begin
      busy_q <= start;
    end
  end

endmodule
