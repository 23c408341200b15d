module ugr_intake_chk
  import ugr_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic               [  NUM_CHANS-1:0]             req_valid,
    input logic               [  NUM_CHANS-1:0]             req_ready,
    input req_t               [  NUM_CHANS-1:0]             req_data,
    input logic                                             top_init_done,
    input chan_cmd_t                                        regs_intake_chan_cmd,
    input epoch_t                                           regs_epoch_active,
    input code_cfg_vec_t                                    code_slot_cfg,
    input logic                                             intake_regs_dup_tag,
    input slot_t                                            intake_regs_admit_slot,
    input tag_vec_t                                         intake_abort_vec,
    input logic               [  NUM_CHANS-1:0]             enabled_q,
    input chan_t              [   NUM_TAGS-1:0]             tag_chan_q,
    input logic                                             regs_epoch_valid,
    input logic               [SEG_COUNT_W-1:0]             sbuf_intake_free_segs,
    input logic                                             intake_sbuf_reserve_valid,
    input sbuf_reserve_t                                    intake_sbuf_reserve,
    input logic                                             intake_seq_admit_valid,
    input job_t                                             intake_seq_admit_job,
    input logic                                             intake_regs_admit_valid,
    input tag_vec_t                                         out_intake_tag_free,
    input logic                                             insert,
    input req_t                                             s1_req,
    input chan_t                                            s1_chan,
    input logic               [  NUM_CHANS-1:0]             pop,
    input tag_vec_t                                         inflight_q,
    input tag_vec_t                                         admitted_q,
    input tag_vec_t                                         abort_q,
    input logic               [  NUM_CHANS-1:0]             head_valid,
    input logic               [  NUM_CHANS-1:0]             head_aborted,
    input tag_t               [  NUM_CHANS-1:0]             head,
    input logic                                             admit,
    input tag_t                                             admit_tag_id,
    input logic               [        TAG_W:0]             order_count_q,
    input logic                                             order_push,
    input logic                                             order_pop,
    input logic                                             order_close,
    input chan_t                                            order_head_chan,
    input logic               [  NUM_CHANS-1:0][LIVE_W-1:0] count,
    input logic               [  NUM_CHANS-1:0][LIVE_W-1:0] aborted_q,
    input stripe_status_vec_t                               xor_slot_status,
    input logic                                             intake_xor_bind_valid,
    input stripe_bind_t                                     intake_xor_bind,
    input logic               [    STRIPES-1:0]             intake_regs_stripe_held,
    input logic                                             exit_take,
    input logic               [     LIVE_W-1:0]             refused_count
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

  // acceptance and admission rates
  ugr_intake_one_accept :
  assert property ($onehot0(req_valid & req_ready));

  ugr_intake_one_admit :
  assert property ($onehot0(pop));

  ugr_intake_pop_admits :
  assert property ((pop != '0) == (admit && !exit_take));

  ugr_intake_order_bounded :
  assert property (32'(order_count_q) <= NUM_TAGS);

  ugr_intake_order_room :
  assert property (order_push && (32'(order_count_q) == NUM_TAGS) |-> order_pop || order_close);

  ugr_intake_order_matches_queue :
  assert property (order_pop |-> head_valid[order_head_chan] && !head_aborted[order_head_chan]);

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_port
    ugr_intake_req_hold :
    assert property (req_valid[chan] && !req_ready[chan] |=> req_valid[chan] && $stable(
        req_data[chan]
    ));
  end

  ugr_intake_ready_needs_valid :
  assert property ((req_ready & ~req_valid) == '0);

  // tag table
  ugr_intake_alloc_once :
  assert property (insert |-> !inflight_q[s1_req.tag]);

  ugr_intake_admit_once :
  assert property (admit |-> inflight_q[admit_tag_id] && !admitted_q[admit_tag_id]);

  ugr_intake_admit_output :
  assert property (admit |=> intake_seq_admit_valid && (intake_seq_admit_job.req.tag == $past(
      admit_tag_id
  )));

  ugr_intake_admit_from_decision :
  assert property (intake_seq_admit_valid |-> $past(admit));

  ugr_intake_abort_in_flight :
  assert property ((abort_q & ~inflight_q) == '0);

  ugr_intake_admitted_in_flight :
  assert property ((admitted_q & ~inflight_q) == '0);

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    ugr_intake_free_in_flight :
    assert property (out_intake_tag_free[tag] |-> inflight_q[tag] && admitted_q[tag]);
  end

  // admission
  ugr_intake_admit_room :
  assert property (intake_sbuf_reserve_valid |-> regs_epoch_valid &&
      (sbuf_intake_free_segs >= SEG_COUNT_W'(intake_sbuf_reserve.segs)));

  ugr_intake_admit_live :
  assert property (intake_regs_admit_valid == (intake_seq_admit_valid &&
      !intake_seq_admit_job.aborted && !intake_seq_admit_job.stripe_refused));

  ugr_intake_reserve_with_live :
  assert property (intake_sbuf_reserve_valid == (intake_regs_admit_valid &&
                                                 !intake_seq_admit_job.rebuild));

  ugr_intake_reserve_tag :
  assert property (intake_sbuf_reserve_valid |->
      intake_sbuf_reserve.tag == intake_seq_admit_job.req.tag);

  // request fields that pass through without a check
  logic unused;
  assign unused = ^{intake_seq_admit_job, s1_req};

  // channel queues
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_naming
    tag_t head_tag;
    assign head_tag = head[chan];

    ugr_intake_queue_bounded :
    assert property (32'(count[chan]) <= NUM_TAGS);

    ugr_intake_aborted_prefix :
    assert property (aborted_q[chan] <= count[chan]);

    ugr_intake_head_waiting :
    assert property (head_valid[chan] |-> inflight_q[head_tag] && !admitted_q[head_tag]);

    ugr_intake_head_abort_bit :
    assert property (head_valid[chan] |-> head_aborted[chan] == abort_q[head_tag]);
  end

  // model of the tag table from the ports: in flight from acceptance to free, admitted from
  // the admission port to free, aborted by a channel abort while in flight
  localparam int unsigned ACCEPT_WAIT_MAX = NUM_CHANS;
  localparam int unsigned ADMIT_WAIT_BASE = 3;
  localparam int unsigned SEQ_W = 32;
  localparam logic [SEQ_W-1:0] SEQ_HALF = {1'b1, {(SEQ_W - 1) {1'b0}}};
  localparam int unsigned WAIT_W = 8;

  tag_vec_t                           model_inflight_q;
  tag_vec_t                           model_admitted_q;
  tag_vec_t                           model_abort_q;
  tag_vec_t                           model_abort_past_q;
  chan_t    [NUM_TAGS-1:0]            model_chan_q;
  req_t     [NUM_TAGS-1:0]            model_req_q;
  tag_vec_t                           model_target_q;
  logic     [NUM_TAGS-1:0][SEQ_W-1:0] model_seq_q;
  logic     [   SEQ_W-1:0]            seq_q;
  logic                               accept;
  chan_t                              accept_chan;
  tag_t                               accept_tag;
  logic                               accept_dup;
  logic                               accept_dup_q;
  logic                               accept_q;
  logic                               model_en;
  tag_t                               admit_job_tag;
  tag_vec_t                           lookup_new;
  tag_vec_t                           model_abort_now;

  always_comb begin
    accept_chan = '0;
    for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
      if (req_valid[chan] && req_ready[chan]) accept_chan = chan_t'(chan);
    end
  end

  assign accept = (req_valid & req_ready) != '0;
  assign accept_tag = req_data[accept_chan].tag;
  assign accept_dup = model_inflight_q[accept_tag];
  assign admit_job_tag = intake_seq_admit_job.req.tag;
  assign model_en = accept || accept_q || intake_seq_admit_valid ||
      (out_intake_tag_free != '0) || (regs_intake_chan_cmd.abort_jobs != '0) ||
      (model_abort_past_q != model_abort_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_inflight_q   <= '0;
      model_admitted_q   <= '0;
      model_abort_q      <= '0;
      model_abort_past_q <= '0;
      model_chan_q       <= '0;
      model_req_q        <= '0;
      model_target_q     <= '0;
      model_seq_q        <= '0;
      seq_q              <= '0;
      accept_q           <= 1'b0;
      accept_dup_q       <= 1'b0;
    end else if (model_en) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) begin
          model_inflight_q[tag] <= 1'b0;
          model_admitted_q[tag] <= 1'b0;
          model_abort_q[tag]    <= 1'b0;
        end else begin
          if (accept && !accept_dup && (accept_tag == tag_t'(tag))) begin
            model_inflight_q[tag] <= 1'b1;
            model_chan_q[tag]     <= accept_chan;
            model_req_q[tag]      <= req_data[accept_chan];
            model_target_q[tag]   <= req_data[accept_chan].stripe.role == ROLE_TARGET;
            model_seq_q[tag]      <= seq_q;
          end
          if (intake_seq_admit_valid && (admit_job_tag == tag_t'(tag))) begin
            model_admitted_q[tag] <= 1'b1;
          end
          if (model_inflight_q[tag] && regs_intake_chan_cmd.abort_jobs[model_chan_q[tag]]) begin
            model_abort_q[tag] <= 1'b1;
          end
        end
      end
      model_abort_past_q <= model_abort_q;
      seq_q              <= seq_q + SEQ_W'(accept && !accept_dup);
      accept_q           <= accept;
      accept_dup_q       <= accept_dup;
    end
  end

  always_comb begin
    lookup_new = '0;
    lookup_new[s1_req.tag] = insert;
  end

  // a tag is allocated only when free; one freed in the cycle of the acceptance is a duplicate
  ugr_intake_dup_rule :
  assert property (intake_regs_dup_tag == (accept_q && accept_dup_q));

  ugr_intake_insert_rule :
  assert property (insert == (accept_q && !accept_dup_q));

  // an abort shows in the cycle of its command for every tag already in the table
  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      model_abort_now[tag] = model_inflight_q[tag] && !lookup_new[tag] &&
          regs_intake_chan_cmd.abort_jobs[model_chan_q[tag]];
    end
  end

  ugr_intake_table_model :
  assert property (((inflight_q | lookup_new) == model_inflight_q) &&
                   (intake_abort_vec == (model_abort_q | model_abort_now)) &&
                   ((inflight_q & lookup_new) == '0));

  // channels accept only while enabled by command
  logic [NUM_CHANS-1:0] model_enabled_q;
  logic                 model_enabled_en;

  assign model_enabled_en = (regs_intake_chan_cmd.enable != '0) ||
      (regs_intake_chan_cmd.quiesce != '0) || (regs_intake_chan_cmd.abort_jobs != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_enabled_q <= '0;
    end else if (model_enabled_en) begin
      model_enabled_q <= regs_intake_chan_cmd.enable | (model_enabled_q &
          ~(regs_intake_chan_cmd.quiesce | regs_intake_chan_cmd.abort_jobs));
    end
  end

  ugr_intake_accept_enabled :
  assert property (accept |-> top_init_done && model_enabled_q[accept_chan] &&
                   enabled_q[accept_chan] &&
                   !regs_intake_chan_cmd.quiesce[accept_chan] &&
                   !regs_intake_chan_cmd.abort_jobs[accept_chan]);

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_model_chan
    ugr_intake_chan_model :
    assert property (inflight_q[tag] |-> tag_chan_q[tag] == model_chan_q[tag]);
  end

  // admitted once, while waiting, on its own channel, with the abort state of its decision
  ugr_intake_admit_waiting :
  assert property (intake_seq_admit_valid |-> model_inflight_q[admit_job_tag] &&
                   !model_admitted_q[admit_job_tag] &&
                   (intake_seq_admit_job.chan == model_chan_q[admit_job_tag]) &&
                   (intake_seq_admit_job.aborted == model_abort_past_q[admit_job_tag]));

  // a duplicate never changes the live entry: the job leaves with the fields it came with
  ugr_intake_admit_fields :
  assert property (intake_seq_admit_valid |-> intake_seq_admit_job.req == model_req_q[admit_job_tag]);

  // admissions are numbered in order
  age_t model_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_age_q <= '0;
    end else if (intake_seq_admit_valid) begin
      model_age_q <= model_age_q + AGE_W'(1);
    end
  end

  ugr_intake_admit_age :
  assert property (intake_seq_admit_valid |-> intake_seq_admit_job.age == model_age_q);

  // normal admissions keep acceptance order over all channels
  logic older_waiting;

  always_comb begin
    older_waiting = 1'b0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (model_inflight_q[tag] && !model_admitted_q[tag] && !model_abort_past_q[tag] &&
          !model_target_q[tag] &&
          ((model_seq_q[tag] - model_seq_q[admit_job_tag]) >= SEQ_HALF)) begin
        older_waiting = 1'b1;
      end
    end
  end

  ugr_intake_admit_order :
  assert property (intake_regs_admit_valid && !model_target_q[admit_job_tag] |-> !older_waiting);

  // a normal admission takes the epoch and plane size of the cycle in which it is counted live
  logic [PLANE_SEGS_W-1:0] plane_segs;

  assign plane_segs = PLANE_SEGS_W'((32'(code_slot_cfg[regs_epoch_active.slot].cols) +
                                     SEG_LINES - 1) / SEG_LINES);

  ugr_intake_admit_epoch :
  assert property (intake_regs_admit_valid |-> regs_epoch_valid &&
      (intake_seq_admit_job.epoch == regs_epoch_active) &&
      (intake_regs_admit_slot == regs_epoch_active.slot));

  ugr_intake_reserve_segs :
  assert property (intake_sbuf_reserve_valid |-> intake_sbuf_reserve.segs == plane_segs);

  // nothing lost: every waiting tag of a channel sits in that channel's queue
  tag_vec_t waiting;

  assign waiting = inflight_q & ~admitted_q;

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_kept
    tag_vec_t mine;

    for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_mine
      assign mine[tag] = waiting[tag] && !model_target_q[tag] && (tag_chan_q[tag] == chan_t'(chan));
    end

    ugr_intake_queue_holds_waiting :
    assert property (32'(count[chan]) == $countones(mine));
  end

  // progress: a request on an enabled channel is taken within four cycles, and while a
  // non-aborted job waits with a valid epoch and room, a normal admission follows within three
  // cycles plus one per aborted job waiting when the wait began
  logic [NUM_CHANS-1:0][WAIT_W-1:0] accept_wait_q;
  logic [   WAIT_W-1:0]             admit_wait_q;
  logic [   WAIT_W-1:0]             admit_budget_q;
  logic                             admit_may_go;
  logic                             wait_en;

  assign admit_may_go = ((model_inflight_q & ~model_admitted_q & ~model_abort_q &
                          ~model_target_q) != '0) &&
      regs_epoch_valid && (regs_intake_chan_cmd == '0) &&
      (sbuf_intake_free_segs >= SEG_COUNT_W'(plane_segs)) && !intake_regs_admit_valid;
  assign wait_en = (req_valid != '0) || (accept_wait_q != '0) || admit_may_go ||
      (admit_wait_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait_q  <= '0;
      admit_wait_q   <= '0;
      admit_budget_q <= '0;
    end else if (wait_en) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (req_valid[chan] && !req_ready[chan] && enabled_q[chan] && top_init_done &&
            (regs_intake_chan_cmd == '0)) begin
          accept_wait_q[chan] <= accept_wait_q[chan] + WAIT_W'(1);
        end else begin
          accept_wait_q[chan] <= '0;
        end
      end
      if (admit_may_go) begin
        admit_wait_q <= admit_wait_q + WAIT_W'(1);
        if (admit_wait_q == '0) begin
          admit_budget_q <= WAIT_W'(ADMIT_WAIT_BASE) +
              WAIT_W'($countones(model_inflight_q & ~model_admitted_q & model_abort_q));
        end
      end else begin
        admit_wait_q <= '0;
      end
    end
  end

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_accept_wait
    ugr_intake_accept_progress :
    assert property (32'(accept_wait_q[chan]) < ACCEPT_WAIT_MAX);
  end

  ugr_intake_admit_progress :
  assert property ((admit_wait_q == '0) || (admit_wait_q <= admit_budget_q));

  // each channel queue hands out its tags in the order they were written, targets aside
  tag_t model_fifo [NUM_CHANS] [$];
  tag_t model_front[NUM_CHANS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) model_fifo[chan].delete();
    end else if (insert || (pop != '0)) begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (pop[chan] && (model_fifo[chan].size() != 0)) void'(model_fifo[chan].pop_front());
        if (insert && (s1_req.stripe.role != ROLE_TARGET) && (s1_chan == chan_t'(chan))) begin
          model_fifo[chan].push_back(s1_req.tag);
        end
      end
    end
  end

  always_comb begin
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      model_front[chan] = (model_fifo[chan].size() != 0) ? model_fifo[chan][0] : '0;
    end
  end

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_fifo
    ugr_intake_queue_order :
    assert property (pop[chan] |-> (model_fifo[chan].size() != 0) &&
                     (head[chan] == model_front[chan]));
  end

  // stripe binding, from the slots as the ports showed them in the acceptance cycle
  typedef struct packed {
    logic                    in_use;
    logic                    target;
    logic [STRIPE_GEN_W-1:0] generation;
  } view_t;

  view_t   [STRIPES-1:0] accept_view_q;
  logic    [STRIPES-1:0] slot_target_q;
  logic    [STRIPES-1:0] slot_target_set;
  logic    [STRIPES-1:0] slot_opened;
  stripe_t               accept_stripe_q;
  view_t                 lookup_view;
  logic                  lookup_bound;
  logic                  lookup_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_view_q   <= '0;
      accept_stripe_q <= '0;
    end else if (accept || accept_q) begin
      accept_stripe_q <= req_data[accept_chan].stripe;
      for (int slot = 0; slot < STRIPES; slot++) begin
        accept_view_q[slot] <= '{
            in_use: xor_slot_status[slot].state != STRIPE_FREE,
            target: xor_slot_status[slot].target,
            generation: xor_slot_status[slot].generation
        };
      end
    end
  end

  assign lookup_view = accept_view_q[accept_stripe_q.slot];
  assign lookup_bound = (accept_stripe_q.role != ROLE_NONE) && lookup_view.in_use &&
      (lookup_view.generation == accept_stripe_q.generation);
  assign lookup_target = accept_stripe_q.role == ROLE_TARGET;

  // A target bound by the unit belongs to its slot until the next open, which is seen as a new
  // generation on the status.
  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_slot_target
    logic [STRIPE_GEN_W-1:0] generation_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        generation_q <= '0;
      end else if (generation_q != xor_slot_status[slot].generation) begin
        generation_q <= xor_slot_status[slot].generation;
      end
    end

    assign slot_opened[slot] = generation_q != xor_slot_status[slot].generation;
    assign slot_target_set[slot] = intake_xor_bind_valid &&
        (intake_xor_bind.role == ROLE_TARGET) && (intake_xor_bind.slot == stripe_slot_t'(slot));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_target_q <= '0;
    end else if ((slot_target_set != '0) || (slot_opened != '0)) begin
      slot_target_q <= slot_target_set | (slot_target_q & ~slot_opened);
    end
  end

  ugr_intake_bind_rule :
  assert property (intake_xor_bind_valid |-> insert && lookup_bound &&
      (intake_xor_bind.tag == s1_req.tag) && (intake_xor_bind.role == s1_req.stripe.role) &&
      (intake_xor_bind.slot == s1_req.stripe.slot) &&
      (intake_xor_bind.die == {s1_chan, s1_req.die}));

  ugr_intake_bind_member :
  assert property (insert && lookup_bound && !lookup_target |-> intake_xor_bind_valid);

  ugr_intake_bind_target_once :
  assert property (intake_xor_bind_valid && lookup_target |->
      !lookup_view.target && !slot_target_q[accept_stripe_q.slot]);

  ugr_intake_bind_target_first :
  assert property (insert && lookup_bound && lookup_target && !lookup_view.target &&
      !slot_target_q[accept_stripe_q.slot] |-> intake_xor_bind_valid);

  // a target takes a live count or a plane only once its slot is ready, broken or free
  ugr_intake_target_admit_slot :
  assert property ((intake_regs_admit_valid || intake_sbuf_reserve_valid) &&
      (intake_seq_admit_job.req.stripe.role == ROLE_TARGET) |->
      xor_slot_status[intake_seq_admit_job.req.stripe.slot].state != STRIPE_OPEN);

  ugr_intake_refused_target :
  assert property (intake_seq_admit_valid && intake_seq_admit_job.stripe_refused |->
      (intake_seq_admit_job.req.stripe.role == ROLE_TARGET) && !intake_seq_admit_job.aborted);

  ugr_intake_rebuild_target :
  assert property (intake_seq_admit_valid && intake_seq_admit_job.rebuild |->
      (intake_seq_admit_job.req.stripe.role == ROLE_TARGET) && !intake_seq_admit_job.aborted &&
      !intake_seq_admit_job.stripe_refused);

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_no_target
    tag_t head_tag;
    assign head_tag = head[chan];

    ugr_intake_queue_no_target :
    assert property (pop[chan] |-> !model_target_q[head_tag]);
  end

  ugr_intake_refused_bounded :
  assert property (32'(refused_count) <= NUM_TAGS);

  // requests presented for the next opening of their slot, at any port
  logic [STRIPES-1:0] next_named;

  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_next_named
    logic [NUM_CHANS-1:0] naming;
    logic [STRIPE_GEN_W-1:0] next_generation;

    assign next_generation = xor_slot_status[slot].generation + 1'b1;

    for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_next_port
      assign naming[chan] = req_valid[chan] && (req_data[chan].stripe.role != ROLE_NONE) &&
          (req_data[chan].stripe.slot == stripe_slot_t'(slot)) &&
          (req_data[chan].stripe.generation == next_generation);
    end

    assign next_named[slot] = naming != '0;
  end

  ugr_intake_stripe_held :
  assert property ($past(armed) |-> intake_regs_stripe_held == $past(next_named));

endmodule

bind ugr_intake ugr_intake_chk u_ugr_intake_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .req_valid                (req_valid),
    .req_ready                (req_ready),
    .req_data                 (req_data),
    .top_init_done            (top_init_done),
    .regs_intake_chan_cmd     (regs_intake_chan_cmd),
    .regs_epoch_active        (regs_epoch_active),
    .code_slot_cfg            (code_slot_cfg),
    .intake_regs_dup_tag      (intake_regs_dup_tag),
    .intake_regs_admit_slot   (intake_regs_admit_slot),
    .intake_abort_vec         (intake_abort_vec),
    .enabled_q                (enabled_q),
    .tag_chan_q               (tag_chan_q),
    .regs_epoch_valid         (regs_epoch_valid),
    .sbuf_intake_free_segs    (sbuf_intake_free_segs),
    .intake_sbuf_reserve_valid(intake_sbuf_reserve_valid),
    .intake_sbuf_reserve      (intake_sbuf_reserve),
    .intake_seq_admit_valid   (intake_seq_admit_valid),
    .intake_seq_admit_job     (intake_seq_admit_job),
    .intake_regs_admit_valid  (intake_regs_admit_valid),
    .out_intake_tag_free      (out_intake_tag_free),
    .insert                   (insert),
    .s1_req                   (s1_req),
    .s1_chan                  (s1_chan),
    .pop                      (pop),
    .inflight_q               (inflight_q),
    .admitted_q               (admitted_q),
    .abort_q                  (abort_q),
    .head_valid               (head_valid),
    .head_aborted             (head_aborted),
    .head                     (head),
    .admit                    (admit),
    .admit_tag_id             (admit_tag_id),
    .order_count_q            (order_count_q),
    .order_push               (order_push),
    .order_pop                (order_pop),
    .order_close              (order_close),
    .order_head_chan          (order_head_chan),
    .count                    (count),
    .aborted_q                (aborted_q),
    .xor_slot_status          (xor_slot_status),
    .intake_xor_bind_valid    (intake_xor_bind_valid),
    .intake_xor_bind          (intake_xor_bind),
    .intake_regs_stripe_held  (intake_regs_stripe_held),
    .exit_take                (exit_take),
    .refused_count            (refused_count)
);
