module ugr_xor_fv
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       regs_xor_open_valid,
    input stripe_open_t               regs_xor_open,
    input logic         [STRIPES-1:0] regs_xor_close,
    input logic                       intake_xor_bind_valid,
    input stripe_bind_t               intake_xor_bind,
    input logic                       seq_xor_end_valid,
    input stripe_end_t                seq_xor_end,

    // drains, verdicts, rebuilds and reads are left free
    input code_cfg_vec_t code_slot_cfg,
    input logic          verify_xor_pair_valid,
    input dec_pair_t     verify_xor_pair,
    input logic          verify_seq_verdict_valid,
    input verdict_t      verify_seq_verdict,
    input logic          seq_verify_verdict_ready,
    input logic          seq_xor_rebuild_valid,
    input rebuild_req_t  seq_xor_rebuild,
    input logic          verify_xor_dec_ready,
    input logic          llr_xor_rd_valid,
    input xor_rd_req_t   llr_xor_rd_req
);

  // four tags and four columns keep the state small
  localparam int unsigned TAGS = 4;
  localparam int unsigned COLS = 4;
  localparam int unsigned COUNT_W = 2;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // The watched tag is kept by a flop without reset or enable, so the solver picks any tag at
  // the start and it then stays fixed.
  tag_t watched_tag;

  always_ff @(posedge clk) begin
    watched_tag <= watched_tag;
  end

  // unit under proof
  stripe_status_vec_t xor_slot_status;
  tag_vec_t           xor_seq_bound;
  logic               xor_seq_check_valid;
  stripe_check_t      xor_seq_check;
  logic               xor_seq_rebuild_ready;
  logic               xor_verify_dec_valid;
  dec_pair_t          xor_verify_dec;
  line_t              xor_llr_rd_data;

  ugr_xor #(
      .COLS(COLS)
  ) u_xor (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .xor_slot_status         (xor_slot_status),
      .xor_seq_bound           (xor_seq_bound),
      .regs_xor_open_valid     (regs_xor_open_valid),
      .regs_xor_open           (regs_xor_open),
      .regs_xor_close          (regs_xor_close),
      .intake_xor_bind_valid   (intake_xor_bind_valid),
      .intake_xor_bind         (intake_xor_bind),
      .seq_xor_end_valid       (seq_xor_end_valid),
      .seq_xor_end             (seq_xor_end),
      .code_slot_cfg           (code_slot_cfg),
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
      .llr_xor_rd_valid        (llr_xor_rd_valid),
      .llr_xor_rd_req          (llr_xor_rd_req),
      .xor_llr_rd_data         (xor_llr_rd_data)
  );

  // slot states of the acceptance cycle
  logic [STRIPES-1:0] slot_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '1;
    end else begin
      for (int s = 0; s < STRIPES; s++) begin
        slot_free_q[s] <= xor_slot_status[s].state == STRIPE_FREE;
      end
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      assume (32'(watched_tag) < TAGS);
      assume (32'(intake_xor_bind.tag) < TAGS);
      assume (32'(seq_xor_end.tag) < TAGS);
      assume (32'(verify_xor_pair.tag) < TAGS);
      assume (32'(verify_seq_verdict.tag) < TAGS);
      assume (32'(seq_xor_rebuild.tag) < TAGS);

      // ugr_regs opens only a free slot without live jobs, with N of 1 to 31
      if (regs_xor_open_valid) begin
        assume (xor_slot_status[regs_xor_open.slot].state == STRIPE_FREE);
        assume (xor_slot_status[regs_xor_open.slot].live == '0);
        assume (!xor_slot_status[regs_xor_open.slot].binding);
        assume (regs_xor_open.expected != '0);
        assume (!regs_xor_close[regs_xor_open.slot]);
      end

      // ugr_intake binds a free tag, one cycle after an acceptance that found the slot not free,
      // and a tag is reused only after its completion command
      if (intake_xor_bind_valid) begin
        assume (!xor_seq_bound[intake_xor_bind.tag]);
        assume (intake_xor_bind.role != ROLE_NONE);
        assume (!slot_free_q[intake_xor_bind.slot]);
        assume (!(seq_xor_end_valid && (seq_xor_end.tag == intake_xor_bind.tag)));
      end
    end
  end

  // jobs as seen at the ports
  tag_vec_t                                  bound_q;
  stripe_slot_t [TAGS-1:0]                   bound_slot_q;
  logic         [TAGS-1:0][STRIPE_GEN_W-1:0] bound_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
      bound_slot_q <= '0;
      bound_generation_q <= '0;
    end else begin
      if (seq_xor_end_valid) begin
        bound_q[seq_xor_end.tag] <= 1'b0;
      end
      if (intake_xor_bind_valid) begin
        bound_q[intake_xor_bind.tag] <= 1'b1;
        bound_slot_q[intake_xor_bind.tag[COUNT_W-1:0]] <= intake_xor_bind.slot;
        bound_generation_q[intake_xor_bind.tag[COUNT_W-1:0]] <=
            xor_slot_status[intake_xor_bind.slot].generation;
      end
    end
  end

  // verdict and slot counts of the cycle before
  logic                             verdict_take_q;
  tag_t                             verdict_tag_q;
  logic                             verdict_bound_q;
  stripe_status_vec_t               status_q;
  logic               [STRIPES-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_take_q <= 1'b0;
      verdict_tag_q <= '0;
      verdict_bound_q <= 1'b0;
      status_q <= '0;
      open_q <= '0;
    end else begin
      verdict_take_q <= verify_seq_verdict_valid && seq_verify_verdict_ready;
      verdict_tag_q <= verify_seq_verdict.tag;
      verdict_bound_q <= bound_q[verify_seq_verdict.tag];
      status_q <= xor_slot_status;
      for (int s = 0; s < STRIPES; s++) begin
        open_q[s] <= regs_xor_open_valid && (regs_xor_open.slot == STRIPE_W'(s));
      end
    end
  end

  // a slot has counted a verdict when its accumulated count rose without an open
  logic [STRIPES-1:0] counted;

  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      counted[s] = !open_q[s] && (xor_slot_status[s].accumulated != status_q[s].accumulated);
    end
  end

  // counts of the watched tag since its bind
  logic [COUNT_W-1:0] watched_counts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_counts_q <= '0;
    end else if (intake_xor_bind_valid && (intake_xor_bind.tag == watched_tag)) begin
      watched_counts_q <= '0;
    end else if (verdict_take_q && (verdict_tag_q == watched_tag) && (counted != '0) &&
                 (watched_counts_q != '1)) begin
      watched_counts_q <= watched_counts_q + 1'b1;
    end
  end

  // frees and readiness of each slot since its last open, this cycle included
  logic [STRIPES-1:0][COUNT_W-1:0] frees_q;
  logic [STRIPES-1:0][COUNT_W-1:0] frees;
  logic [STRIPES-1:0]              opened_q;
  logic [STRIPES-1:0]              opened;
  logic [STRIPES-1:0]              ready_seen_q;
  logic [STRIPES-1:0]              ready_seen;

  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      logic free_edge;
      free_edge = !open_q[s] && (status_q[s].state != STRIPE_FREE) &&
          (xor_slot_status[s].state == STRIPE_FREE);
      frees[s] = open_q[s] ? '0 : frees_q[s];
      if (free_edge && (frees[s] != '1)) frees[s] = frees[s] + 1'b1;
      opened[s] = opened_q[s] || open_q[s];
      ready_seen[s] = (ready_seen_q[s] && !open_q[s]) || (xor_slot_status[s].state == STRIPE_READY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frees_q <= '0;
      opened_q <= '0;
      ready_seen_q <= '0;
    end else begin
      frees_q <= frees;
      opened_q <= opened;
      ready_seen_q <= ready_seen;
    end
  end

  // the four rules
  always_comb begin
    if (rst_n && !first_q) begin
      ugr_xor_fv_counted_once : assert (watched_counts_q <= COUNT_W'(1));
      if (verdict_take_q && !verdict_bound_q) begin
        ugr_xor_fv_stale_never_counted : assert (counted == '0);
      end
      if (seq_xor_rebuild_valid && xor_seq_rebuild_ready) begin
        ugr_xor_fv_rebuild_ready :
        assert ((xor_slot_status[seq_xor_rebuild.stripe].state == STRIPE_READY) ||
                ((xor_slot_status[seq_xor_rebuild.stripe].state == STRIPE_FREE) &&
                 ready_seen[seq_xor_rebuild.stripe]));
      end
    end
  end

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    always_comb begin
      if (rst_n && !first_q && bound_q[t]) begin
        ugr_xor_fv_bound_present_opening :
        assert (xor_slot_status[bound_slot_q[t]].generation == bound_generation_q[t]);
      end
    end
  end

  for (genvar s = 0; s < STRIPES; s++) begin : g_slot
    always_comb begin
      if (rst_n && !first_q) begin
        ugr_xor_fv_freed_at_most_once : assert (frees[s] <= COUNT_W'(1));
        if (opened[s]) begin
          ugr_xor_fv_free_once_freed :
          assert ((xor_slot_status[s].state == STRIPE_FREE) == (frees[s] == COUNT_W'(1)));
        end
      end
    end
  end

  // reachability of the cases behind the rules
  always_comb begin
    if (rst_n && !first_q) begin
      ugr_xor_fv_cover_counted : cover (watched_counts_q == COUNT_W'(1));
      ugr_xor_fv_cover_freed : cover (opened[0] && (frees[0] == COUNT_W'(1)));
      ugr_xor_fv_cover_rebuild : cover (seq_xor_rebuild_valid && xor_seq_rebuild_ready);
    end
  end

  // Invariants that carry the induction: the job table and live counts follow the binds seen at
  // the ports, an accepted member is bound and has its die in the mask, and a sealed slot has been
  // ready since its open.
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_job
    if (t < TAGS) begin : g_watched
      always_comb begin
        if (rst_n && !first_q) begin
          ugr_xor_fv_job_bound : assert (u_xor.job_q[t].bound == bound_q[t]);
          if (bound_q[t]) begin
            ugr_xor_fv_job_slot : assert (u_xor.job_q[t].slot == bound_slot_q[t]);
          end
          if (u_xor.job_q[t].accepted) begin
            ugr_xor_fv_job_accepted :
            assert (bound_q[t] && u_xor.slot_q[u_xor.job_q[t].slot].dies[u_xor.job_q[t].die]);
          end
          if ((tag_t'(t) == watched_tag) && (watched_counts_q != '0)) begin
            ugr_xor_fv_job_counted :
            assert (!u_xor.job_q[t].accepted &&
                    (!bound_q[t] || u_xor.slot_q[u_xor.job_q[t].slot].dies[u_xor.job_q[t].die]));
          end
        end
      end
    end else begin : g_unused
      always_comb begin
        if (rst_n && !first_q) begin
          ugr_xor_fv_job_idle : assert (u_xor.job_q[t] == '0);
        end
      end
    end
  end

  for (genvar s = 0; s < STRIPES; s++) begin : g_live
    logic [STRIPE_LIVE_W-1:0] bound_count;

    always_comb begin
      bound_count = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (bound_q[t] && (bound_slot_q[t] == STRIPE_W'(s))) bound_count = bound_count + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && !first_q) begin
        ugr_xor_fv_live : assert (u_xor.slot_q[s].live == bound_count);
        if (!opened[s]) begin
          ugr_xor_fv_never_opened : assert (u_xor.slot_q[s].state == STRIPE_FREE);
        end
        if (u_xor.slot_q[s].sealed) begin
          ugr_xor_fv_sealed :
          assert ((u_xor.slot_q[s].state == STRIPE_READY) ||
                  ((u_xor.slot_q[s].state == STRIPE_FREE) && ready_seen[s]));
        end else begin
          ugr_xor_fv_unsealed : assert (u_xor.slot_q[s].state != STRIPE_READY);
        end
      end
    end
  end

  logic unused;
  assign unused = ^{xor_seq_check_valid, xor_seq_check, xor_verify_dec_valid, xor_verify_dec,
                    xor_llr_rd_data};

endmodule
