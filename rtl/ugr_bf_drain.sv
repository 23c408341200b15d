module ugr_bf_drain
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the buffer pool
    input  logic                     pool_drain_start_valid,
    input  tag_t                     pool_drain_start_tag,
    input  slot_t                    pool_drain_start_slot,
    input  age_t                     pool_drain_start_age,
    input  pair_stripe_t             pool_drain_start_stripe,
    input  logic         [COL_W-1:0] pool_drain_start_cols,
    output logic                     drain_pool_idle,
    output logic                     drain_pool_done_valid,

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

  pair_t rd_pair;
  dec_pair_t drain_dec;
  pair_stripe_t stripe_q;
  pair_valid_t land_cols_valid;
  pair_data_t land_data;

  ugr_drain u_drain (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pool_drain_start_valid   (pool_drain_start_valid),
      .pool_drain_start_tag     (pool_drain_start_tag),
      .pool_drain_start_slot    (pool_drain_start_slot),
      .pool_drain_start_age     (pool_drain_start_age),
      .pool_drain_start_cols    (pool_drain_start_cols),
      .drain_pool_idle          (drain_pool_idle),
      .drain_pool_done_valid    (drain_pool_done_valid),
      .drain_mem_rd_en          (drain_buf_rd_en),
      .drain_mem_rd_pair        (rd_pair),
      .drain_mem_land_cols_valid(land_cols_valid),
      .mem_drain_land_data      (land_data),
      .drain_verify_dec_valid   (bf_verify_dec_valid),
      .drain_verify_dec         (drain_dec),
      .verify_drain_dec_ready   (verify_bf_dec_ready)
  );

  // stripe flags of the codeword being drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_q <= '0;
    end else if (pool_drain_start_valid && drain_pool_idle) begin
      stripe_q <= pool_drain_start_stripe;
    end
  end

  // only a converged decode is drained
  always_comb begin
    bf_verify_dec = drain_dec;
    bf_verify_dec.stripe = stripe_q;
    bf_verify_dec.converged = 1'b1;
  end

  assign drain_buf_y_rd_addr = Y_ADDR_W'(rd_pair);
  assign drain_buf_d_rd_addr = D_ADDR_W'(rd_pair);

  // decoded word x = y XOR (x XOR y)
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      land_data[h] = land_cols_valid[h] ? (buf_drain_y_rd_data[h] ^ buf_drain_d_rd_data[h].diff) :
          '0;
    end
  end

endmodule
