module ugr_xor_chk
  import ugr_pkg::*;
  import ugr_xor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       regs_xor_open_valid,
    input stripe_open_t               regs_xor_open,
    input logic         [STRIPES-1:0] regs_xor_close,

    input logic         intake_xor_bind_valid,
    input stripe_bind_t intake_xor_bind,

    input logic          verify_xor_pair_valid,
    input dec_pair_t     verify_xor_pair,
    input logic          xor_seq_check_valid,
    input stripe_check_t xor_seq_check,
    input logic          verify_seq_verdict_valid,
    input verdict_t      verify_seq_verdict,
    input logic          seq_verify_verdict_ready,

    input logic         seq_xor_rebuild_valid,
    input rebuild_req_t seq_xor_rebuild,
    input logic         xor_seq_rebuild_ready,
    input logic         xor_verify_dec_valid,
    input dec_pair_t    xor_verify_dec,
    input logic         verify_xor_dec_ready,

    // slots and jobs
    input xor_slot_t    [ STRIPES-1:0] slot_q,
    input xor_slot_t    [ STRIPES-1:0] slot_d,
    input logic         [ STRIPES-1:0] slot_en,
    input xor_job_t     [NUM_TAGS-1:0] job_q,
    input logic                        count_valid,
    input logic                        end_valid,
    input stripe_slot_t                end_slot,

    // accumulator ports
    input logic  [STRIPES-1:0] acc_rd_even,
    input logic  [STRIPES-1:0] acc_rd_odd,
    input logic  [STRIPES-1:0] rebuild_rd_even,
    input logic  [STRIPES-1:0] rebuild_rd_odd_slot,
    input logic  [STRIPES-1:0] assist_rd_even,
    input logic  [STRIPES-1:0] assist_rd_odd,
    input logic  [STRIPES-1:0] acc_wr_even,
    input logic  [STRIPES-1:0] acc_wr_odd,
    input pair_t               read_pair,
    input pair_t               write_pair
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // commands from the neighbours
  ugr_xor_open_free_slot :
  assert property (regs_xor_open_valid |-> slot_q[regs_xor_open.slot].state == STRIPE_FREE &&
      slot_q[regs_xor_open.slot].live == '0 && regs_xor_open.expected != '0 &&
      !regs_xor_close[regs_xor_open.slot] &&
      !(intake_xor_bind_valid && intake_xor_bind.slot == regs_xor_open.slot));

  ugr_xor_bind_unbound_tag :
  assert property (intake_xor_bind_valid |-> !job_q[intake_xor_bind.tag].bound &&
      intake_xor_bind.role != ROLE_NONE);

  ugr_xor_one_target :
  assert property (intake_xor_bind_valid && intake_xor_bind.role == ROLE_TARGET |->
      !slot_q[intake_xor_bind.slot].target);

  ugr_xor_rebuild_held :
  assert property (seq_xor_rebuild_valid && !xor_seq_rebuild_ready |=>
      seq_xor_rebuild_valid && $stable(
      seq_xor_rebuild
  ));

  ugr_xor_dec_held :
  assert property (xor_verify_dec_valid && !verify_xor_dec_ready |=>
      xor_verify_dec_valid && $stable(
      xor_verify_dec
  ));

  // a rebuild counts as converged
  ugr_xor_rebuild_converged :
  assert property (xor_verify_dec_valid |-> xor_verify_dec.converged);

  // per-tag history
  logic [NUM_TAGS-1:0] counted_q;
  logic [NUM_TAGS-1:0] first_seen_q;
  logic [NUM_TAGS-1:0] answered_q;
  logic [NUM_TAGS-1:0][STRIPE_GEN_W-1:0] bind_generation_q;
  logic verdict_take;
  logic first_pair;

  assign verdict_take = verify_seq_verdict_valid && seq_verify_verdict_ready;
  assign first_pair = verify_xor_pair_valid && verify_xor_pair.stripe.member &&
      verify_xor_pair.pair == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
      first_seen_q <= '0;
      answered_q <= '0;
      bind_generation_q <= '0;
    end else begin
      if (count_valid) counted_q[verify_seq_verdict.tag] <= 1'b1;
      if (xor_seq_check_valid) answered_q[xor_seq_check.tag] <= 1'b1;
      if (first_pair) first_seen_q[verify_xor_pair.tag] <= 1'b1;
      if (verdict_take) begin
        first_seen_q[verify_seq_verdict.tag] <= 1'b0;
        answered_q[verify_seq_verdict.tag]   <= 1'b0;
      end
      if (intake_xor_bind_valid) begin
        counted_q[intake_xor_bind.tag] <= 1'b0;
        bind_generation_q[intake_xor_bind.tag] <= slot_q[intake_xor_bind.slot].generation;
      end
    end
  end

  ugr_xor_counted_once :
  assert property (count_valid |-> !counted_q[verify_seq_verdict.tag]);

  ugr_xor_stale_never_counted :
  assert property (count_valid |-> job_q[verify_seq_verdict.tag].bound &&
      bind_generation_q[verify_seq_verdict.tag] ==
      slot_q[job_q[verify_seq_verdict.tag].slot].generation);

  ugr_xor_check_before_verdict :
  assert property (verdict_take && first_seen_q[verify_seq_verdict.tag] |->
      answered_q[verify_seq_verdict.tag]);

  // per-slot history
  logic [STRIPES-1:0] opened_q;
  logic [STRIPES-1:0] freed_q;

  for (genvar s = 0; s < STRIPES; s++) begin : g_slot
    logic open_hit;
    logic free_event;
    logic bind_hit;

    assign open_hit = regs_xor_open_valid && regs_xor_open.slot == STRIPE_W'(s);
    assign bind_hit = intake_xor_bind_valid && intake_xor_bind.slot == STRIPE_W'(s);
    assign free_event = slot_en[s] && slot_q[s].state != STRIPE_FREE &&
        slot_d[s].state == STRIPE_FREE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        opened_q[s] <= 1'b0;
        freed_q[s]  <= 1'b0;
      end else if (open_hit) begin
        opened_q[s] <= 1'b1;
        freed_q[s]  <= 1'b0;
      end else if (free_event) begin
        freed_q[s] <= 1'b1;
      end
    end

    ugr_xor_freed_once :
    assert property (free_event |-> !freed_q[s]);

    ugr_xor_free_after_opening :
    assert property (opened_q[s] |-> (slot_q[s].state == STRIPE_FREE) == freed_q[s]);

    ugr_xor_live_no_underflow :
    assert property (end_valid && end_slot == STRIPE_W'(s) && !bind_hit |-> slot_q[s].live != '0);

    ugr_xor_live_no_overflow :
    assert property (bind_hit && !(end_valid && end_slot == STRIPE_W'(s)) |-> slot_q[s].live != '1);

    ugr_xor_ready_full :
    assert property (slot_q[s].state == STRIPE_READY |->
        slot_q[s].accumulated == slot_q[s].expected && slot_q[s].sealed);

    ugr_xor_counts_bounded :
    assert property (slot_q[s].accumulated <= slot_q[s].reserved &&
        slot_q[s].reserved <= slot_q[s].expected && slot_q[s].failed <= slot_q[s].accumulated);

    // accumulator ports
    ugr_xor_even_one_reader :
    assert property ($onehot0({acc_rd_even[s], rebuild_rd_even[s], assist_rd_even[s]}));

    ugr_xor_odd_one_reader :
    assert property ($onehot0({acc_rd_odd[s], rebuild_rd_odd_slot[s], assist_rd_odd[s]}));

    ugr_xor_accumulate_unsealed :
    assert property (acc_rd_even[s] || acc_rd_odd[s] || acc_wr_even[s] || acc_wr_odd[s] |->
        !slot_q[s].sealed);

    ugr_xor_serve_sealed :
    assert property (rebuild_rd_even[s] || assist_rd_even[s] || assist_rd_odd[s] |->
        slot_q[s].sealed);

    ugr_xor_no_read_of_write :
    assert property ((acc_rd_even[s] && acc_wr_even[s]) || (acc_rd_odd[s] && acc_wr_odd[s]) |->
        read_pair != write_pair);
  end

  logic unused;
  assign unused = ^{intake_xor_bind.die, verify_xor_pair, xor_seq_check.stripe_error,
                    verify_seq_verdict};

endmodule

bind ugr_xor ugr_xor_chk u_ugr_xor_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_xor_open_valid     (regs_xor_open_valid),
    .regs_xor_open           (regs_xor_open),
    .regs_xor_close          (regs_xor_close),
    .intake_xor_bind_valid   (intake_xor_bind_valid),
    .intake_xor_bind         (intake_xor_bind),
    .verify_xor_pair_valid   (verify_xor_pair_valid),
    .verify_xor_pair         (verify_xor_pair),
    .xor_seq_check_valid     (xor_seq_check_valid),
    .xor_seq_check           (xor_seq_check),
    .verify_seq_verdict_valid(verify_seq_verdict_valid),
    .verify_seq_verdict      (verify_seq_verdict),
    .seq_verify_verdict_ready(seq_verify_verdict_ready),
    .seq_xor_rebuild_valid   (seq_xor_rebuild_valid),
    .seq_xor_rebuild         (seq_xor_rebuild),
    .xor_seq_rebuild_ready   (xor_seq_rebuild_ready),
    .xor_verify_dec_valid    (xor_verify_dec_valid),
    .xor_verify_dec          (xor_verify_dec),
    .verify_xor_dec_ready    (verify_xor_dec_ready),
    .slot_q                  (slot_q),
    .slot_d                  (slot_d),
    .slot_en                 (slot_en),
    .job_q                   (job_q),
    .count_valid             (count_valid),
    .end_valid               (end_valid),
    .end_slot                (end_slot),
    .acc_rd_even             (acc_rd_even),
    .acc_rd_odd              (acc_rd_odd),
    .rebuild_rd_even         (rebuild_rd_even),
    .rebuild_rd_odd_slot     (rebuild_rd_odd_slot),
    .assist_rd_even          (assist_rd_even),
    .assist_rd_odd           (assist_rd_odd),
    .acc_wr_even             (acc_wr_even),
    .acc_wr_odd              (acc_wr_odd),
    .read_pair               (acc_pair_s1),
    .write_pair              (wr_pair_s2)
);
