module ugr_intake_stripe_fv
  import ugr_pkg::*;
#(
    parameter bit TARGETS_ONLY = 1'b0,
    parameter int unsigned FV_TAGS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // request ports and channel commands
    input logic      [NUM_CHANS-1:0] req_valid,
    input req_t      [NUM_CHANS-1:0] req_data,
    input chan_cmd_t                 regs_intake_chan_cmd,

    // epochs, code sizes and the sense-buffer pool are left free
    input epoch_t                          regs_epoch_active,
    input logic                            regs_epoch_valid,
    input code_cfg_vec_t                   code_slot_cfg,
    input logic          [SEG_COUNT_W-1:0] sbuf_intake_free_segs,

    // stripe slots, constrained below as ugr_regs and ugr_xor drive them
    input stripe_status_vec_t xor_slot_status,

    // a job passed to ugr_seq frees its tag at some later cycle
    input tag_vec_t out_intake_tag_free
);

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // unit under proof
  logic            [NUM_CHANS-1:0] req_ready;
  logic                            intake_regs_admit_valid;
  slot_t                           intake_regs_admit_slot;
  chan_state_vec_t                 intake_regs_chan_state;
  logic                            intake_regs_dup_tag;
  logic                            intake_sbuf_reserve_valid;
  sbuf_reserve_t                   intake_sbuf_reserve;
  logic                            intake_seq_admit_valid;
  job_t                            intake_seq_admit_job;
  logic            [NUM_CHANS-1:0] intake_seq_flush;
  tag_vec_t                        intake_abort_vec;
  logic                            intake_xor_bind_valid;
  stripe_bind_t                    intake_xor_bind;
  logic            [  STRIPES-1:0] intake_regs_stripe_held;

  ugr_intake u_intake (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_init_done            (top_init_done),
      .req_valid                (req_valid),
      .req_ready                (req_ready),
      .req_data                 (req_data),
      .regs_intake_chan_cmd     (regs_intake_chan_cmd),
      .regs_epoch_active        (regs_epoch_active),
      .regs_epoch_valid         (regs_epoch_valid),
      .code_slot_cfg            (code_slot_cfg),
      .intake_regs_admit_valid  (intake_regs_admit_valid),
      .intake_regs_admit_slot   (intake_regs_admit_slot),
      .intake_regs_chan_state   (intake_regs_chan_state),
      .intake_regs_dup_tag      (intake_regs_dup_tag),
      .sbuf_intake_free_segs    (sbuf_intake_free_segs),
      .intake_sbuf_reserve_valid(intake_sbuf_reserve_valid),
      .intake_sbuf_reserve      (intake_sbuf_reserve),
      .intake_seq_admit_valid   (intake_seq_admit_valid),
      .intake_seq_admit_job     (intake_seq_admit_job),
      .intake_seq_flush         (intake_seq_flush),
      .intake_abort_vec         (intake_abort_vec),
      .xor_slot_status          (xor_slot_status),
      .intake_xor_bind_valid    (intake_xor_bind_valid),
      .intake_xor_bind          (intake_xor_bind),
      .intake_regs_stripe_held  (intake_regs_stripe_held),
      .out_intake_tag_free      (out_intake_tag_free)
  );

  // Tags in flight with the role and slot they were accepted with, tags passed to ugr_seq, and
  // targets bound to a slot, each until the tag is freed. The properties take the role and slot
  // from here rather than from the admitted job, which keeps the field RAM out of the proof.
  tag_vec_t                      inflight_q;
  tag_vec_t                      target_q;
  stripe_slot_t  [ NUM_TAGS-1:0] slot_q;
  logic                          accept;
  chan_t                         accept_chan;
  req_t                          accept_req;
  tag_vec_t                      passed_q;
  tag_vec_t                      target_bound_q;
  stripe_slot_t  [ NUM_TAGS-1:0] target_slot_q;
  logic          [  STRIPES-1:0] slot_held;
  stripe_state_e [  STRIPES-1:0] state_q;
  logic          [NUM_CHANS-1:0] req_held_q;
  req_t          [NUM_CHANS-1:0] req_data_q;
  tag_t                          admit_tag;

  assign admit_tag = intake_seq_admit_job.req.tag;

  always_comb begin
    accept_chan = '0;
    for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
      if (req_valid[chan] && req_ready[chan]) accept_chan = chan_t'(chan);
    end
  end

  assign accept = (req_valid & req_ready) != '0;
  assign accept_req = req_data[accept_chan];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q     <= '0;
      target_q       <= '0;
      slot_q         <= '0;
      passed_q       <= '0;
      target_bound_q <= '0;
      target_slot_q  <= '0;
      state_q        <= '0;
      req_held_q     <= '0;
      req_data_q     <= '0;
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) begin
          inflight_q[tag]     <= 1'b0;
          passed_q[tag]       <= 1'b0;
          target_bound_q[tag] <= 1'b0;
        end else begin
          if (accept && !inflight_q[tag] && (accept_req.tag == tag_t'(tag))) begin
            inflight_q[tag] <= 1'b1;
            target_q[tag]   <= accept_req.stripe.role == ROLE_TARGET;
            slot_q[tag]     <= accept_req.stripe.slot;
          end
          if (intake_seq_admit_valid && (admit_tag == tag_t'(tag))) passed_q[tag] <= 1'b1;
          if (intake_xor_bind_valid && (intake_xor_bind.role == ROLE_TARGET) &&
              (intake_xor_bind.tag == tag_t'(tag))) begin
            target_bound_q[tag] <= 1'b1;
            target_slot_q[tag]  <= intake_xor_bind.slot;
          end
        end
      end
      for (int slot = 0; slot < STRIPES; slot++) begin
        state_q[slot] <= xor_slot_status[slot].state;
      end
      req_held_q <= req_valid & ~req_ready;
      req_data_q <= req_data;
    end
  end

  // slots with a bound target in flight
  always_comb begin
    slot_held = '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (target_bound_q[tag]) slot_held[target_slot_q[tag]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // a request holds its valid and payload until it is taken
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (req_held_q[chan]) begin
          assume (req_valid[chan] && (req_data[chan] == req_data_q[chan]));
        end
      end

      // one channel command register is written per cycle
      assume ($countones(
          {
            regs_intake_chan_cmd.enable != '0,
            regs_intake_chan_cmd.quiesce != '0,
            regs_intake_chan_cmd.abort_jobs != '0,
            regs_intake_chan_cmd.flush != '0
          }
      ) <= 1);

      // Requests that are all targets leave the channel queues and the acceptance order empty,
      // which lets the bounded run go deeper.
      if (TARGETS_ONLY) begin
        for (int chan = 0; chan < NUM_CHANS; chan++) begin
          assume (req_data[chan].stripe.role == ROLE_TARGET);
        end
      end

      // eight tags are enough to fill every target entry and the refused queue behind them
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        assume (32'(req_data[chan].tag) < FV_TAGS);
      end

      // a tag is freed only after its job has been passed to ugr_seq
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) assume (passed_q[tag]);
      end

      // A slot opens only from free, and an open is refused while a bound target is in flight,
      // because the target counts in the live count of the slot.
      for (int slot = 0; slot < STRIPES; slot++) begin
        if ((xor_slot_status[slot].state == STRIPE_OPEN) && (state_q[slot] != STRIPE_OPEN)) begin
          assume (state_q[slot] == STRIPE_FREE);
          assume (!slot_held[slot]);
        end
      end
    end
  end

  logic target_admit;
  assign target_admit = intake_seq_admit_valid && target_q[admit_tag] &&
      !intake_seq_admit_job.aborted && !intake_seq_admit_job.stripe_refused;

  always_comb begin
    if (rst_n) begin
      // a target is admitted only with its slot ready, broken or closed, after its own bind
      if (target_admit) begin
        ugr_intake_fv_target_slot :
        assert (xor_slot_status[slot_q[admit_tag]].state != STRIPE_OPEN);
        ugr_intake_fv_target_bound : assert (target_bound_q[admit_tag]);
      end

      // a target that has not left its wait holds no reservation and no live count
      if (intake_seq_admit_valid && (intake_seq_admit_job.aborted ||
                                     intake_seq_admit_job.stripe_refused)) begin
        ugr_intake_fv_refused_free :
        assert (!intake_regs_admit_valid && !intake_sbuf_reserve_valid);
      end
      if (intake_sbuf_reserve_valid || intake_regs_admit_valid) begin
        ugr_intake_fv_live_admitted :
        assert (intake_seq_admit_valid && (intake_sbuf_reserve.tag == admit_tag));
      end
      if (intake_seq_admit_valid && intake_seq_admit_job.rebuild) begin
        ugr_intake_fv_rebuild_no_plane :
        assert (target_admit && intake_regs_admit_valid && !intake_sbuf_reserve_valid &&                (xor_slot_status[slot_q[admit_tag]].state != STRIPE_OPEN));
      end
    end
  end

  // reachability of each way out of the wait
  always_comb begin
    if (rst_n) begin
      ugr_intake_fv_cover_rebuild : cover (target_admit && intake_seq_admit_job.rebuild);
      ugr_intake_fv_cover_plane : cover (target_admit && intake_sbuf_reserve_valid);
      ugr_intake_fv_cover_refused :
      cover (intake_seq_admit_valid && intake_seq_admit_job.stripe_refused &&
             target_bound_q[admit_tag]);
      ugr_intake_fv_cover_aborted :
      cover (intake_seq_admit_valid && intake_seq_admit_job.aborted && target_bound_q[admit_tag]);
    end
  end

endmodule
