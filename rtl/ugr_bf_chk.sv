module ugr_bf_chk
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ports
    input logic                           seq_bf_req_valid,
    input bf_req_t                        seq_bf_req,
    input logic                           bf_seq_req_ready,
    input logic                           bf_seq_result_valid,
    input dec_result_t                    bf_seq_result,
    input logic                           seq_bf_result_ready,
    input logic                           bf_sbuf_rd_valid,
    input sbuf_rd_req_t                   bf_sbuf_rd_req,
    input logic                           sbuf_bf_rd_ready,
    input logic                           llr_bf_pair_valid,
    input hard_pair_t                     llr_bf_pair,
    input logic                           llr_bf_count_valid,
    input hard_count_t                    llr_bf_count,
    input logic          [BF_ENGINES-1:0] bf_verify_dec_valid,
    input dec_pair_t     [BF_ENGINES-1:0] bf_verify_dec,
    input logic          [BF_ENGINES-1:0] verify_bf_dec_ready,
    input code_cfg_vec_t                  code_slot_cfg,

    // buffer pool
    input buf_state_e [          BF_BUFFERS-1:0]                         buf_state_q,
    input logic       [          BF_BUFFERS-1:0][$clog2(BF_ENGINES)-1:0] buf_engine_q,
    input logic       [          BF_BUFFERS-1:0][$clog2(BF_ENGINES)-1:0] buf_stream_q,
    input bf_req_t    [          BF_BUFFERS-1:0]                         buf_job_q,
    input logic       [               BUF_W-1:0]                         load_buf_q,
    input logic                                                          load_idle,
    input logic       [          BF_ENGINES-1:0][             BUF_W-1:0] dec_buf_q,
    input logic       [          BF_ENGINES-1:0]                         dec_idle,
    input logic       [          BF_ENGINES-1:0][             BUF_W-1:0] drain_buf_q,
    input logic       [          BF_ENGINES-1:0]                         drain_idle,
    input logic       [$clog2(BF_BUFFERS+1)-1:0]                         wait_count,
    input logic                                                          wait_push,
    input logic                                                          wait_pop
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!armed);
  default clocking @(posedge clk);
  endclocking

  // longest decode: every pass at the largest code plus the syndrome fetch and flush
  localparam int unsigned DEC_OVERHEAD_MAX = 64;
  localparam int unsigned DEC_BUSY_MAX = ((1 << BF_ITER_W) - 1) * PAIRS_MAX + DEC_OVERHEAD_MAX;
  localparam int unsigned BUSY_W = $clog2(DEC_BUSY_MAX + 2);

  logic req_fire;
  logic res_fire;
  logic res_drains;
  tag_vec_t tag_busy_q;
  tag_vec_t drain_ok_q;
  pair_stripe_t [NUM_TAGS-1:0] tag_stripe_q;
  logic [BF_ENGINES-1:0] dec_fire;
  pair_t [BF_ENGINES-1:0] drain_pair_q;
  logic [BF_ENGINES-1:0][BUSY_W-1:0] dec_busy_q;
  pair_t arrive_pair_q;

  assign req_fire   = seq_bf_req_valid && bf_seq_req_ready;
  assign res_fire   = bf_seq_result_valid && seq_bf_result_ready;
  assign res_drains = bf_seq_result.converged && !bf_seq_result.erased && !bf_seq_result.aborted;
  assign dec_fire   = bf_verify_dec_valid & verify_bf_dec_ready;

  // handshakes
  ugr_bf_req_stable :
  assert property (seq_bf_req_valid && !bf_seq_req_ready |=> seq_bf_req_valid && $stable(
      seq_bf_req
  ));

  ugr_bf_result_stable :
  assert property (bf_seq_result_valid && !seq_bf_result_ready |=> bf_seq_result_valid && $stable(
      bf_seq_result
  ));

  ugr_bf_sbuf_stable :
  assert property (bf_sbuf_rd_valid && !sbuf_bf_rd_ready |=> bf_sbuf_rd_valid && $stable(
      bf_sbuf_rd_req
  ));

  for (genvar s = 0; s < BF_ENGINES; s++) begin : g_stream
    ugr_bf_drain_stable :
    assert property (bf_verify_dec_valid[s] && !verify_bf_dec_ready[s]
      |=> bf_verify_dec_valid[s] && $stable(
        bf_verify_dec[s]
    ));

    // drained pairs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_pair_q[s] <= '0;
      end else if (dec_fire[s]) begin
        drain_pair_q[s] <= bf_verify_dec[s].last ? '0 : bf_verify_dec[s].pair + 1'b1;
      end
    end

    ugr_bf_drain_order :
    assert property (bf_verify_dec_valid[s] |-> bf_verify_dec[s].pair == drain_pair_q[s]);

    ugr_bf_drain_last :
    assert property (bf_verify_dec_valid[s] |-> bf_verify_dec[s].last ==
        (bf_verify_dec[s].pair == pair_t'((code_slot_cfg[bf_verify_dec[s].slot].cols - 1'b1) >> 1)));

    ugr_bf_drain_converged :
    assert property (bf_verify_dec_valid[s] |-> drain_ok_q[bf_verify_dec[s].tag] &&
        bf_verify_dec[s].converged);

    ugr_bf_drain_owner :
    assert property (!drain_idle[s] |-> buf_state_q[drain_buf_q[s]] == BUF_DRAIN &&
        buf_stream_q[drain_buf_q[s]] == s);

    ugr_bf_drain_tag :
    assert property (bf_verify_dec_valid[s] |-> bf_verify_dec[s].tag == buf_job_q[drain_buf_q[s]].tag);

    ugr_bf_drain_stripe :
    assert property (bf_verify_dec_valid[s] |->
        bf_verify_dec[s].stripe == tag_stripe_q[bf_verify_dec[s].tag]);
  end

  // one result per request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else if (req_fire || res_fire) begin
      if (res_fire) begin
        tag_busy_q[bf_seq_result.tag] <= 1'b0;
      end
      if (req_fire) begin
        tag_busy_q[seq_bf_req.tag] <= 1'b1;
      end
    end
  end

  // request flags per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_stripe_q <= '0;
    end else if (req_fire) begin
      tag_stripe_q[seq_bf_req.tag] <= seq_bf_req.stripe;
    end
  end

  ugr_bf_req_tag_free :
  assert property (req_fire |-> !tag_busy_q[seq_bf_req.tag]);

  ugr_bf_result_tag_busy :
  assert property (bf_seq_result_valid |-> tag_busy_q[bf_seq_result.tag]);

  ugr_bf_result_fields :
  assert property (bf_seq_result_valid |-> !(bf_seq_result.converged && bf_seq_result.aborted) &&
      !(bf_seq_result.converged && bf_seq_result.erased) &&
      (!bf_seq_result.clean || (bf_seq_result.converged && bf_seq_result.iterations == '0)));

  // a drain is owed exactly when a converged result was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ok_q <= '0;
    end else begin
      for (int unsigned s = 0; s < BF_ENGINES; s++) begin
        if (dec_fire[s] && bf_verify_dec[s].last) begin
          drain_ok_q[bf_verify_dec[s].tag] <= 1'b0;
        end
      end
      if (res_fire && res_drains) begin
        drain_ok_q[bf_seq_result.tag] <= 1'b1;
      end
    end
  end

  // buffer ownership
  for (genvar e = 0; e < BF_ENGINES; e++) begin : g_engine
    ugr_bf_engine_owner :
    assert property (!dec_idle[e] |-> buf_state_q[dec_buf_q[e]] == BUF_DEC && buf_engine_q[dec_buf_q[e]] == e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_busy_q[e] <= '0;
      end else begin
        dec_busy_q[e] <= dec_idle[e] ? '0 : dec_busy_q[e] + 1'b1;
      end
    end

    ugr_bf_engine_bound :
    assert property (dec_busy_q[e] <= BUSY_W'(DEC_BUSY_MAX));
  end

  for (genvar b = 0; b < BF_BUFFERS; b++) begin : g_buf
    ugr_bf_buf_decoding :
    assert property (buf_state_q[b] == BUF_DEC |-> !dec_idle[buf_engine_q[b]] && dec_buf_q[buf_engine_q[b]] == b);

    ugr_bf_buf_draining :
    assert property (buf_state_q[b] == BUF_DRAIN |-> !drain_idle[buf_stream_q[b]] &&
        drain_buf_q[buf_stream_q[b]] == b);

    ugr_bf_buf_loading :
    assert property (buf_state_q[b] == BUF_LOAD |-> load_buf_q == b);
  end

  ugr_bf_load_owner :
  assert property (!load_idle |-> buf_state_q[load_buf_q] == BUF_LOAD);

  // plane pairs of the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_pair_q <= '0;
    end else if (llr_bf_pair_valid) begin
      arrive_pair_q <= llr_bf_pair.last ? '0 : llr_bf_pair.pair + 1'b1;
    end
  end

  ugr_bf_pair_expected :
  assert property (llr_bf_pair_valid |-> !load_idle && llr_bf_pair.tag == buf_job_q[load_buf_q].tag &&
      llr_bf_pair.pair == arrive_pair_q && llr_bf_pair.first == (llr_bf_pair.pair == '0));

  ugr_bf_count_expected :
  assert property (llr_bf_count_valid |-> !load_idle && llr_bf_count.tag == buf_job_q[load_buf_q].tag);

  // wait fifo
  ugr_bf_wait_bound :
  assert property (32'(wait_count) <= BF_BUFFERS);

  ugr_bf_wait_room :
  assert property (wait_push && !wait_pop |-> 32'(wait_count) < BF_BUFFERS);

  ugr_bf_wait_underflow :
  assert property (wait_pop |-> wait_count != '0);

endmodule

bind ugr_bf ugr_bf_chk u_bf_chk (.*);
