module ugr_verify_chk
  import ugr_pkg::*;
#(
    parameter  int unsigned VERDICTS        = 2,
    localparam int unsigned VERDICT_COUNT_W = $clog2(VERDICTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic      [BF_ENGINES-1:0] bf_verify_dec_valid,
    input dec_pair_t [BF_ENGINES-1:0] bf_verify_dec,
    input logic      [BF_ENGINES-1:0] verify_bf_dec_ready,
    input logic                       ms_verify_dec_valid,
    input dec_pair_t                  ms_verify_dec,
    input logic                       verify_ms_dec_ready,
    input logic                       xor_verify_dec_valid,
    input dec_pair_t                  xor_verify_dec,
    input logic                       verify_xor_dec_ready,
    input logic                       verify_xor_pair_valid,
    input dec_pair_t                  verify_xor_pair,
    input logic                       verify_cal_pair_valid,
    input dec_pair_t                  verify_cal_pair,

    input code_cfg_vec_t code_slot_cfg,
    input logic          verify_code_valid,
    input code_col_req_t verify_code_req,

    input logic      [OUT_SLOTS-1:0] out_verify_slot_free,
    input logic                      verify_out_alloc_valid,
    input out_slot_t                 verify_out_alloc_slot,
    input logic                      verify_out_wr_valid,
    input out_wr_t                   verify_out_wr,

    input logic     verify_seq_verdict_valid,
    input verdict_t verify_seq_verdict,
    input logic     seq_verify_verdict_ready,

    input logic        seq_verify_stat_valid,
    input stat_event_t seq_verify_stat,

    input logic [VERDICT_COUNT_W-1:0] queue_count,
    input logic [VERDICT_COUNT_W-1:0] outstanding_q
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

  localparam int unsigned AGE_WINDOW = NUM_TAGS;
  localparam int unsigned DECODERS = BF_ENGINES + 1;
  localparam int unsigned INPUTS = DECODERS + 1;
  localparam int unsigned INPUT_XOR = DECODERS;
  localparam int unsigned WAIT_W = $clog2(REBUILD_WAIT_MAX + 2);

  logic      [INPUTS-1:0] in_valid;
  dec_pair_t [INPUTS-1:0] in_pair;
  logic      [INPUTS-1:0] in_ready;
  logic      [INPUTS-1:0] take;

  assign in_valid = {xor_verify_dec_valid, ms_verify_dec_valid, bf_verify_dec_valid};
  assign in_pair  = {xor_verify_dec, ms_verify_dec, bf_verify_dec};
  assign in_ready = {verify_xor_dec_ready, verify_ms_dec_ready, verify_bf_dec_ready};
  assign take     = in_valid & in_ready;

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    ugr_verify_input_held :
    assert property (in_valid[input_index] && !in_ready[input_index] |=>
        in_valid[input_index] && $stable(
        in_pair[input_index]
    ));
  end

  ugr_verify_one_input_at_a_time :
  assert property ($onehot0(take));

  // pair order
  logic            streaming_q;
  logic      [1:0] source_q;
  pair_t           next_pair_q;
  dec_pair_t       taken;
  logic      [1:0] taken_source;

  always_comb begin
    taken = '0;
    taken_source = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      if (take[input_index]) begin
        taken = in_pair[input_index];
        taken_source = 2'(input_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
      source_q    <= '0;
      next_pair_q <= '0;
    end else if (|take) begin
      streaming_q <= !taken.last;
      source_q    <= taken_source;
      next_pair_q <= taken.last ? '0 : taken.pair + 1'b1;
    end
  end

  ugr_verify_pairs_in_order :
  assert property (|take |-> taken.pair == next_pair_q && (!streaming_q || taken_source == source_q));

  ugr_verify_last_pair :
  assert property (|take |-> taken.last == (32'(taken.pair) ==
        (32'(code_slot_cfg[taken.slot].cols) + 1) / 2 - 1));

  ugr_verify_list_request :
  assert property (verify_code_valid |-> |take && verify_code_req.pair == taken.pair &&
        verify_code_req.slot == taken.slot);

  // the oldest waiting codeword goes first
  function automatic logic older(age_t a, age_t b);
    age_t distance;
    distance = b - a;
    return distance != '0 && 32'(distance) < AGE_WINDOW;
  endfunction

  for (genvar input_index = 0; input_index < DECODERS; input_index++) begin : g_age
    for (genvar other = 0; other < DECODERS; other++) begin : g_other
      if (other != input_index) begin : g_pair
        ugr_verify_oldest_first :
        assert property (take[input_index] && !streaming_q && $past(
            in_valid[other]
        ) && $past(
            in_valid[input_index]
        ) |-> !older(
            $past(in_pair[other].age), $past(in_pair[input_index].age)
        ));
      end
    end
  end

  // output slot claim
  logic      claimed_q;
  out_slot_t claimed_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q      <= 1'b0;
      claimed_slot_q <= '0;
    end else if (verify_out_alloc_valid) begin
      claimed_q      <= 1'b1;
      claimed_slot_q <= verify_out_alloc_slot;
    end
  end

  ugr_verify_claim_free_slot :
  assert property (verify_out_alloc_valid |-> out_verify_slot_free[verify_out_alloc_slot]);

  logic claim_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) claim_fresh_q <= 1'b0;
    else if (verify_out_alloc_valid) claim_fresh_q <= 1'b1;
    else if (|take) claim_fresh_q <= 1'b0;
  end

  ugr_verify_claim_before_first_pair :
  assert property (|take && !streaming_q |-> claim_fresh_q);

  ugr_verify_no_claim_while_streaming :
  assert property (verify_out_alloc_valid |-> !streaming_q && !(|take));

  ugr_verify_write_claimed_slot :
  assert property (verify_out_wr_valid |-> claimed_q && verify_out_wr.slot == claimed_slot_q &&
        32'(verify_out_wr.pair) <= (INFO_COLS - 1) / 2);

  // rebuilds: after waiting decoded codewords unless overdue, one output slot at a time
  logic                   rebuild_first;
  logic      [WAIT_W-1:0] rebuild_wait_q;
  logic                   rebuild_hold_q;
  out_slot_t              rebuild_slot_q;

  assign rebuild_first = take[INPUT_XOR] && !streaming_q;

  // cycles the first pair of the rebuild has been offered, up to and including the claim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rebuild_wait_q <= '0;
    else if (rebuild_first || !xor_verify_dec_valid) rebuild_wait_q <= '0;
    else if ((!streaming_q || source_q != 2'(INPUT_XOR)) && rebuild_wait_q != '1) begin
      rebuild_wait_q <= rebuild_wait_q + 1'b1;
    end
  end

  ugr_verify_rebuild_stripe_zero :
  assert property (xor_verify_dec_valid |-> xor_verify_dec.stripe == '0);

  ugr_verify_rebuild_after_decoders :
  assert property (rebuild_first |-> $past(
      in_valid[DECODERS-1:0] == '0
  ) || 32'(rebuild_wait_q) > REBUILD_WAIT_MAX);

  ugr_verify_rebuild_overdue_first :
  assert property (verify_out_alloc_valid && xor_verify_dec_valid && !rebuild_hold_q &&
      32'(rebuild_wait_q) >= REBUILD_WAIT_MAX |=> take[INPUT_XOR]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_hold_q <= 1'b0;
      rebuild_slot_q <= '0;
    end else if (rebuild_first) begin
      rebuild_hold_q <= 1'b1;
      rebuild_slot_q <= claimed_slot_q;
    end else if (rebuild_hold_q && out_verify_slot_free[rebuild_slot_q]) begin
      rebuild_hold_q <= 1'b0;
    end
  end

  ugr_verify_one_rebuild_slot :
  assert property (rebuild_first |-> !rebuild_hold_q);

  // members forwarded as they are taken
  ugr_verify_member_forward :
  assert property (verify_xor_pair_valid == (|take && taken.stripe.member));

  ugr_verify_member_pair :
  assert property (verify_xor_pair_valid |-> verify_xor_pair == taken);

  // decoder pairs forwarded to the calibration as they are taken
  ugr_verify_cal_forward :
  assert property (verify_cal_pair_valid == (|take[DECODERS-1:0]));

  ugr_verify_cal_pair :
  assert property (verify_cal_pair_valid |-> verify_cal_pair == taken);

  // one verdict per codeword, in order
  typedef struct packed {
    tag_t tag;
    logic converged;
  } pending_t;

  pending_t [       VERDICTS-1:0] pending_q;
  logic     [VERDICT_COUNT_W-1:0] pending_count_q;
  logic                           finish;
  logic                           verdict_take;

  assign finish       = |take && taken.last;
  assign verdict_take = verify_seq_verdict_valid && seq_verify_verdict_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_count_q <= '0;
    end else begin
      if (verdict_take) begin
        pending_q[0] <= pending_q[1];
      end
      if (finish) begin
        pending_q[pending_count_q-VERDICT_COUNT_W'(verdict_take)] <= '{
            tag: taken.tag,
            converged: taken.converged
        };
      end
      pending_count_q <= pending_count_q + VERDICT_COUNT_W'(finish) - VERDICT_COUNT_W'(verdict_take);
    end
  end

  ugr_verify_verdict_per_codeword :
  assert property (verdict_take |-> pending_count_q != '0 && verify_seq_verdict.tag == pending_q[0].tag);

  // success needs the drain converged as well as both checks
  ugr_verify_verdict_success :
  assert property (verdict_take |-> verify_seq_verdict.success == (pending_q[0].converged &&
      verify_seq_verdict.syndrome_ok && verify_seq_verdict.crc_ok));

  ugr_verify_pending_bound :
  assert property (32'(pending_count_q) <= VERDICTS);

  ugr_verify_verdict_held :
  assert property (verify_seq_verdict_valid && !seq_verify_verdict_ready |=>
      verify_seq_verdict_valid && $stable(
      verify_seq_verdict
  ));

  // statistics events
  ugr_verify_stat_status_known :
  assert property (seq_verify_stat_valid |-> seq_verify_stat.status inside {
        CPL_CLEAN,
        CPL_HARD,
        CPL_RETRY,
        CPL_SOFT,
        CPL_UNCORRECTABLE,
        CPL_ERASED,
        CPL_ABORTED,
        CPL_PARITY
      });

  // a verdict waits in the queue only while its credit is held
  ugr_verify_queue_within_credit :
  assert property (queue_count <= outstanding_q);

  // payloads and statistics fields are checked by the testbench, not here
  logic unused;
  assign unused = ^{verify_out_wr.data, verify_out_wr.cols_valid, taken.data, taken.cols_valid,
                    taken.age, seq_verify_stat.die, seq_verify_stat.corrected_bits,
                    seq_verify_stat.iterations};

endmodule

bind ugr_verify ugr_verify_chk #(
    .VERDICTS(VERDICTS)
) u_ugr_verify_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bf_verify_dec_valid     (bf_verify_dec_valid),
    .bf_verify_dec           (bf_verify_dec),
    .verify_bf_dec_ready     (verify_bf_dec_ready),
    .ms_verify_dec_valid     (ms_verify_dec_valid),
    .ms_verify_dec           (ms_verify_dec),
    .verify_ms_dec_ready     (verify_ms_dec_ready),
    .xor_verify_dec_valid    (xor_verify_dec_valid),
    .xor_verify_dec          (xor_verify_dec),
    .verify_xor_dec_ready    (verify_xor_dec_ready),
    .verify_xor_pair_valid   (verify_xor_pair_valid),
    .verify_xor_pair         (verify_xor_pair),
    .verify_cal_pair_valid   (verify_cal_pair_valid),
    .verify_cal_pair         (verify_cal_pair),
    .code_slot_cfg           (code_slot_cfg),
    .verify_code_valid       (verify_code_valid),
    .verify_code_req         (verify_code_req),
    .out_verify_slot_free    (out_verify_slot_free),
    .verify_out_alloc_valid  (verify_out_alloc_valid),
    .verify_out_alloc_slot   (verify_out_alloc_slot),
    .verify_out_wr_valid     (verify_out_wr_valid),
    .verify_out_wr           (verify_out_wr),
    .verify_seq_verdict_valid(verify_seq_verdict_valid),
    .verify_seq_verdict      (verify_seq_verdict),
    .seq_verify_verdict_ready(seq_verify_verdict_ready),
    .seq_verify_stat_valid   (seq_verify_stat_valid),
    .seq_verify_stat         (seq_verify_stat),
    .queue_count             (queue_count),
    .outstanding_q           (outstanding_q)
);
