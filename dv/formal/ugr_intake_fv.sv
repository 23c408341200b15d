module ugr_intake_fv
  import ugr_pkg::*;
  import ugr_fv_pkg::*;
(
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

    // completions: a live job leaves its slot, a finished job frees its tag
    input logic     live_dec_valid,
    input tag_t     live_dec_tag,
    input tag_vec_t out_intake_tag_free,

    // stripe slots, free apart from the open rule below
    input stripe_status_vec_t xor_slot_status
);

  localparam int unsigned FIELDS_W = $bits(req_t) - TAG_W;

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

  // model of the tag table from the ports
  tag_state_e [ NUM_TAGS-1:0] tag_state;
  chan_t      [ NUM_TAGS-1:0] tag_chan;
  slot_t      [ NUM_TAGS-1:0] tag_slot;
  tag_vec_t                   tag_abort;
  tag_vec_t                   tag_abort_past;
  logic       [NUM_CHANS-1:0] enabled;
  logic                       accept;
  chan_t                      accept_chan;
  req_t                       accept_req;
  logic                       accept_dup;
  logic                       lookup_valid;
  logic                       lookup_dup;
  req_t                       lookup_req;
  chan_t                      lookup_chan;
  tag_vec_t                   free_past;

  ugr_intake_fv_tags u_tags (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req_data              (req_data),
      .regs_intake_chan_cmd  (regs_intake_chan_cmd),
      .intake_seq_admit_valid(intake_seq_admit_valid),
      .intake_seq_admit_job  (intake_seq_admit_job),
      .out_intake_tag_free   (out_intake_tag_free),
      .live_dec_valid        (live_dec_valid),
      .live_dec_tag          (live_dec_tag),
      .tag_state             (tag_state),
      .tag_chan              (tag_chan),
      .tag_slot              (tag_slot),
      .tag_abort             (tag_abort),
      .tag_abort_past        (tag_abort_past),
      .enabled               (enabled),
      .accept                (accept),
      .accept_chan           (accept_chan),
      .accept_req            (accept_req),
      .accept_dup            (accept_dup),
      .lookup_valid          (lookup_valid),
      .lookup_dup            (lookup_dup),
      .lookup_req            (lookup_req),
      .lookup_chan           (lookup_chan),
      .free_past             (free_past)
  );

  // environment
  logic [NUM_CHANS-1:0] req_held_q;
  req_t [NUM_CHANS-1:0] req_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held_q <= '0;
      req_data_q <= '0;
    end else begin
      req_held_q <= req_valid & ~req_ready;
      req_data_q <= req_data;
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

      // Waiting tags of one channel are distinct, so a queue holding all 64 tags never takes a
      // push. The counting behind this is beyond the induction and is assumed here.
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (u_intake.push[chan]) assume (32'(u_intake.count[chan]) < NUM_TAGS);
      end
      if (u_intake.refuse) assume (32'(u_intake.refused_count) < NUM_TAGS);

      // a completion is queued only for a live job, and a tag is freed only after its
      // completion has been queued
      if (live_dec_valid) assume (tag_state[live_dec_tag] == TAG_LIVE);
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) assume (tag_state[tag] == TAG_DONE);
      end
    end
  end

  // tags in the lookup stage
  tag_vec_t looked_up;
  tag_t     admit_tag;

  assign admit_tag = intake_seq_admit_job.req.tag;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_sets
    assign looked_up[tag] = lookup_valid && !lookup_dup && (lookup_req.tag == tag_t'(tag));
  end

  // fields of the watched tag as accepted
  req_t  watched_req_q;
  chan_t watched_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_req_q  <= '0;
      watched_chan_q <= '0;
    end else if (accept && !accept_dup && (accept_req.tag == watched_tag)) begin
      watched_req_q  <= accept_req;
      watched_chan_q <= accept_chan;
    end
  end

  logic checking;

  assign checking = rst_n;

  // per tag: the unit's table agrees with the model
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    always_comb begin
      if (checking) begin
        ugr_intake_fv_in_flight :
        assert (u_intake.inflight_q[tag] == ((tag_state[tag] != TAG_FREE) && !looked_up[tag]));
        ugr_intake_fv_abort : assert (u_intake.abort_q[tag] == tag_abort[tag]);
        ugr_intake_fv_abort_vec :
        assert (intake_abort_vec[tag] == (tag_abort[tag] ||
                ((tag_state[tag] != TAG_FREE) && !looked_up[tag] &&
                 regs_intake_chan_cmd.abort_jobs[tag_chan[tag]])));
        ugr_intake_fv_free_clean : assert ((tag_state[tag] != TAG_FREE) || !tag_abort[tag]);
        if (u_intake.inflight_q[tag]) begin
          ugr_intake_fv_channel : assert (u_intake.tag_chan_q[tag] == tag_chan[tag]);
        end
        if (out_intake_tag_free[tag]) begin
          ugr_intake_fv_free_in_flight : assert (u_intake.inflight_q[tag]);
        end
        if ((tag_state[tag] == TAG_WAITING) && !looked_up[tag]) begin
          ugr_intake_fv_fields_kept :
          assert (!(tag_t'(tag) == watched_tag) ||
                  (u_intake.u_fields.g_flop.mem[tag] == watched_req_q[FIELDS_W-1:0]));
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      ugr_intake_fv_flags_in_flight : assert ((u_intake.abort_q & ~u_intake.inflight_q) == '0);

      // acceptance
      ugr_intake_fv_enabled : assert (u_intake.enabled_q == enabled);
      ugr_intake_fv_one_accept :
      assert (($countones(req_valid & req_ready) <= 1) && ((req_ready & ~req_valid) == '0));
      if (accept) begin
        ugr_intake_fv_accept_enabled :
        assert (enabled[accept_chan] && top_init_done &&
                !regs_intake_chan_cmd.quiesce[accept_chan] &&
                !regs_intake_chan_cmd.abort_jobs[accept_chan]);
      end

      // lookup: a tag is allocated only when it is free, and a duplicate writes nothing
      ugr_intake_fv_lookup :
      assert ((u_intake.s1_valid == lookup_valid) && (u_intake.free_q == free_past) &&
              (!lookup_valid || ((u_intake.s1_req == lookup_req) &&
                                 (u_intake.s1_chan == lookup_chan))));
      if (lookup_valid && !lookup_dup) begin
        ugr_intake_fv_lookup_new :
        assert ((tag_state[lookup_req.tag] == TAG_WAITING) &&
                (tag_chan[lookup_req.tag] == lookup_chan) && !tag_abort[lookup_req.tag]);
      end
      ugr_intake_fv_dup_report : assert (intake_regs_dup_tag == (lookup_valid && lookup_dup));
      ugr_intake_fv_alloc_once : assert (u_intake.insert == (lookup_valid && !lookup_dup));

      // admission of a waiting job, once, with its channel, abort state and fields
      ugr_intake_fv_one_admit : assert ($countones(u_intake.pop) <= 1);
      ugr_intake_fv_admit_live :
      assert ((intake_regs_admit_valid == (intake_seq_admit_valid &&
                                           !intake_seq_admit_job.aborted &&
                                           !intake_seq_admit_job.stripe_refused)) &&
              (intake_sbuf_reserve_valid == (intake_regs_admit_valid &&
                                             !intake_seq_admit_job.rebuild)));
    end
  end

  // The watched tag is followed through the channel queues: it sits in the queue of its
  // channel at the entry where it was written exactly while it waits, and nowhere else.
  logic  [NUM_CHANS-1:0][TAG_W-1:0] queue_wr_slot;
  logic  [NUM_CHANS-1:0][TAG_W-1:0] queue_rd_slot;
  logic  [NUM_CHANS-1:0][TAG_W-1:0] queue_watched_entry;
  logic  [    TAG_W-1:0]            watched_slot_q;
  logic                             watched_queued;
  logic                             watched_target;
  logic                             watched_waiting;
  logic                             watched_leaving;
  chan_t                            watched_chan;
  logic  [    TAG_W-1:0]            watched_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_slot_q <= '0;
    end else if (u_intake.insert && (u_intake.s1_req.tag == watched_tag)) begin
      watched_slot_q <= queue_wr_slot[u_intake.s1_chan];
    end
  end

  assign watched_chan = tag_chan[watched_tag];
  assign watched_leaving = intake_seq_admit_valid && (admit_tag == watched_tag);
  assign watched_target = watched_req_q.stripe.role == ROLE_TARGET;
  assign watched_waiting = (tag_state[watched_tag] == TAG_WAITING) && !looked_up[watched_tag] &&
      !watched_leaving;
  assign watched_queued = watched_waiting && !watched_target;
  assign watched_offset = watched_slot_q - queue_rd_slot[watched_chan];

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
    logic [   TAG_W:0] wr_ptr;
    logic [   TAG_W:0] rd_ptr;
    logic [LIVE_W-1:0] count;

    assign wr_ptr = u_intake.g_queue[chan].u_queue.wr_ptr_q;
    assign rd_ptr = u_intake.g_queue[chan].u_queue.rd_ptr_q;
    assign count = u_intake.count[chan];
    assign queue_wr_slot[chan] = wr_ptr[TAG_W-1:0];
    assign queue_rd_slot[chan] = rd_ptr[TAG_W-1:0];
    assign queue_watched_entry[chan] = u_intake.g_queue[chan].u_queue.u_ram.g_flop.mem[watched_slot_q];

    always_comb begin
      if (checking) begin
        ugr_intake_fv_queue_pointers :
        assert ((count == LIVE_W'(wr_ptr - rd_ptr)) && (32'(count) <= NUM_TAGS) &&
                (u_intake.aborted_q[chan] <= count));
        if (count != '0) begin
          ugr_intake_fv_queue_head :
          assert (u_intake.head[chan] ==
                  u_intake.g_queue[chan].u_queue.u_ram.g_flop.mem[rd_ptr[TAG_W-1:0]]);
        end
      end
    end

    for (genvar entry = 0; entry < NUM_TAGS; entry++) begin : g_entry
      logic [TAG_W-1:0] offset;

      assign offset = TAG_W'(entry) - rd_ptr[TAG_W-1:0];

      always_comb begin
        if (checking && (LIVE_W'(offset) < count) &&
            (u_intake.g_queue[chan].u_queue.u_ram.g_flop.mem[entry] == watched_tag)) begin
          ugr_intake_fv_queue_once :
          assert (watched_queued && (watched_chan == chan_t'(chan)) &&
                  (watched_slot_q == TAG_W'(entry)));
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      // nothing lost: a waiting tag is in its channel queue, with the abort state of its place
      if (watched_queued) begin
        ugr_intake_fv_not_lost :
        assert ((LIVE_W'(watched_offset) < u_intake.count[watched_chan]) &&
                (queue_watched_entry[watched_chan] == watched_tag) &&
                (u_intake.abort_q[watched_tag] ==
                 (LIVE_W'(watched_offset) < u_intake.aborted_q[watched_chan])));
      end
      if (tag_state[watched_tag] != TAG_FREE) begin
        ugr_intake_fv_watched_fields :
        assert ((watched_req_q.tag == watched_tag) && (watched_chan_q == watched_chan));
      end
      if (looked_up[watched_tag]) begin
        ugr_intake_fv_watched_lookup :
        assert ((lookup_req == watched_req_q) && (lookup_chan == watched_chan_q));
      end
      ugr_intake_fv_admitted :
      assert (u_intake.admitted_q[watched_tag] == ((tag_state[watched_tag] == TAG_LIVE) ||
                                                   (tag_state[watched_tag] == TAG_DONE) ||
                                                   watched_leaving));
      ugr_intake_fv_admitted_in_flight :
      assert (!u_intake.admitted_q[watched_tag] || u_intake.inflight_q[watched_tag]);
      if (out_intake_tag_free[watched_tag]) begin
        ugr_intake_fv_free_admitted : assert (u_intake.admitted_q[watched_tag]);
      end

      // admitted once, while waiting, with its channel, abort state and fields
      if (watched_leaving) begin
        ugr_intake_fv_admit_waiting : assert (tag_state[watched_tag] == TAG_WAITING);
        ugr_intake_fv_admit_job :
        assert ((intake_seq_admit_job.chan == watched_chan_q) &&
                (intake_seq_admit_job.req == watched_req_q) &&
                (intake_seq_admit_job.aborted == tag_abort_past[watched_tag]));
      end
    end
  end

  // A waiting target is held in exactly one place: the entry of its slot, the refused queue or
  // the exit stage.
  localparam int unsigned REFUSED_W = CHAN_W + TAG_W;

  logic [  STRIPES-1:0] in_entry;
  logic                 in_exit;
  logic [      TAG_W:0] refused_wr_ptr;
  logic [      TAG_W:0] refused_rd_ptr;
  logic [    TAG_W-1:0] refused_watched_slot_q;
  logic [REFUSED_W-1:0] refused_watched_entry;
  logic [    TAG_W-1:0] refused_watched_offset;
  logic                 in_refused;

  assign refused_wr_ptr = u_intake.u_refused.wr_ptr_q;
  assign refused_rd_ptr = u_intake.u_refused.rd_ptr_q;
  assign refused_watched_entry = u_intake.u_refused.u_ram.g_flop.mem[refused_watched_slot_q];
  assign refused_watched_offset = refused_watched_slot_q - refused_rd_ptr[TAG_W-1:0];
  assign in_refused = LIVE_W'(refused_watched_offset) < u_intake.refused_count &&
      (refused_watched_entry == {watched_chan, watched_tag});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_watched_slot_q <= '0;
    end else if (u_intake.refuse && (u_intake.s1_req.tag == watched_tag)) begin
      refused_watched_slot_q <= refused_wr_ptr[TAG_W-1:0];
    end
  end

  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_stripe
    assign in_entry[slot] = u_intake.target_valid_q[slot] &&
        (u_intake.target_tag_q[slot] == watched_tag);

    always_comb begin
      if (checking && in_entry[slot]) begin
        ugr_intake_fv_entry_waiting :
        assert (watched_waiting && watched_target &&
                (watched_req_q.stripe.slot == stripe_slot_t'(slot)) &&
                (u_intake.target_chan_q[slot] == watched_chan) &&
                (u_intake.target_aborted_q[slot] == tag_abort[watched_tag]));
      end
    end
  end

  assign in_exit = u_intake.exit_valid_q && (u_intake.exit_tag_q == watched_tag);

  for (genvar entry = 0; entry < NUM_TAGS; entry++) begin : g_refused
    logic [TAG_W-1:0] offset;
    logic [REFUSED_W-1:0] word;

    assign offset = TAG_W'(entry) - refused_rd_ptr[TAG_W-1:0];
    assign word   = u_intake.u_refused.u_ram.g_flop.mem[entry];

    always_comb begin
      if (checking && (LIVE_W'(offset) < u_intake.refused_count) &&
          (word[TAG_W-1:0] == watched_tag)) begin
        ugr_intake_fv_refused_once :
        assert (watched_waiting && watched_target && (refused_watched_slot_q == TAG_W'(entry)) &&
                (word[REFUSED_W-1:TAG_W] == watched_chan));
      end
    end
  end

  always_comb begin
    if (checking) begin
      ugr_intake_fv_refused_pointers :
      assert ((u_intake.refused_count == LIVE_W'(refused_wr_ptr - refused_rd_ptr)) &&
              (32'(u_intake.refused_count) <= NUM_TAGS));
      if (u_intake.refused_count != '0) begin
        ugr_intake_fv_refused_head :
        assert (u_intake.refused_head ==
                u_intake.u_refused.u_ram.g_flop.mem[refused_rd_ptr[TAG_W-1:0]]);
      end
      if (in_exit) begin
        ugr_intake_fv_exit_waiting :
        assert (watched_waiting && watched_target && (u_intake.exit_chan_q == watched_chan) &&
                (u_intake.exit_aborted_q == tag_abort[watched_tag]));
      end
      if (watched_waiting && watched_target) begin
        ugr_intake_fv_target_held : assert ($countones({in_entry, in_exit, in_refused}) == 1);
      end
    end
  end

  // A slot opens only from free, and never while the watched target is bound to it, because a
  // bound target counts in the live count of its slot until its tag is freed.
  logic                        watched_bound_q;
  stripe_state_e [STRIPES-1:0] slot_state_q;
  stripe_slot_t                watched_slot;

  assign watched_slot = watched_req_q.stripe.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_bound_q <= 1'b0;
      slot_state_q    <= {STRIPES{STRIPE_FREE}};
    end else begin
      for (int slot = 0; slot < STRIPES; slot++) begin
        slot_state_q[slot] <= xor_slot_status[slot].state;
      end
      if (out_intake_tag_free[watched_tag]) begin
        watched_bound_q <= 1'b0;
      end else if (intake_xor_bind_valid && (intake_xor_bind.tag == watched_tag) &&
                   (intake_xor_bind.role == ROLE_TARGET)) begin
        watched_bound_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < STRIPES; slot++) begin
        if ((xor_slot_status[slot].state == STRIPE_OPEN) && (slot_state_q[slot] != STRIPE_OPEN)) begin
          assume (slot_state_q[slot] == STRIPE_FREE);
        end
      end
      if (watched_bound_q && (slot_state_q[watched_slot] != STRIPE_OPEN)) begin
        assume (xor_slot_status[watched_slot].state != STRIPE_OPEN);
      end
    end
  end

  // a target is admitted only with its slot ready, broken or closed
  always_comb begin
    if (checking) begin
      if (watched_bound_q) begin
        ugr_intake_fv_bound_in_flight :
        assert ((tag_state[watched_tag] != TAG_FREE) && watched_target);
      end
      if (in_entry != '0) begin
        ugr_intake_fv_entry_bound : assert (watched_bound_q);
      end
      if (in_exit && !u_intake.exit_aborted_q && (u_intake.exit_kind_q != 2'd0)) begin
        ugr_intake_fv_exit_released :
        assert (watched_bound_q && (xor_slot_status[watched_slot].state != STRIPE_OPEN));
      end
      if (watched_leaving && watched_target && !intake_seq_admit_job.aborted &&
          !intake_seq_admit_job.stripe_refused) begin
        ugr_intake_fv_target_slot :
        assert (watched_bound_q && (xor_slot_status[watched_slot].state != STRIPE_OPEN));
      end
    end
  end

endmodule
