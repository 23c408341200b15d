module ugr_ms_drain
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword from the set pool
    input  logic                     pool_drain_start_valid,
    input  tag_t                     pool_drain_start_tag,
    input  slot_t                    pool_drain_start_slot,
    input  age_t                     pool_drain_start_age,
    input  pair_stripe_t             pool_drain_start_stripe,
    input  logic                     pool_drain_start_converged,
    input  logic         [COL_W-1:0] pool_drain_start_cols,
    output logic                     drain_pool_idle,
    output logic                     drain_pool_done_valid,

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

  pair_t rd_pair;
  dec_pair_t drain_dec;
  pair_stripe_t stripe_q;
  logic converged_q;
  pair_valid_t land_cols_valid;
  pair_data_t land_data;
  logic [1:0][SHIFT_W-1:0] land_frame_q;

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
      .drain_mem_rd_en          (drain_post_rd_en),
      .drain_mem_rd_pair        (rd_pair),
      .drain_mem_land_cols_valid(land_cols_valid),
      .mem_drain_land_data      (land_data),
      .drain_verify_dec_valid   (ms_verify_dec_valid),
      .drain_verify_dec         (drain_dec),
      .verify_drain_dec_ready   (verify_ms_dec_ready)
  );

  // stripe flags and outcome of the codeword being drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_q    <= '0;
      converged_q <= 1'b0;
    end else if (pool_drain_start_valid && drain_pool_idle) begin
      stripe_q    <= pool_drain_start_stripe;
      converged_q <= pool_drain_start_converged;
    end
  end

  always_comb begin
    ms_verify_dec = drain_dec;
    ms_verify_dec.stripe = stripe_q;
    ms_verify_dec.converged = converged_q;
  end

  assign drain_post_rd_addr = bank_addr_t'(rd_pair);

  // frames of the read pair
  always_ff @(posedge clk) begin
    if (drain_post_rd_en) begin
      land_frame_q <= post_drain_frame_rd_value;
    end
  end

  // decisions back in column order
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      line_t decision;
      for (int unsigned l = 0; l < LIFT; l++) begin
        decision[l] = post_drain_rd_data[h][l].post[MS_POST_W-1];
      end
      land_data[h] = land_cols_valid[h] ? rotate_up(decision, land_frame_q[h]) : '0;
    end
  end

endmodule
