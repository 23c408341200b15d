module ugr_intake
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // request ports
    input  logic [NUM_CHANS-1:0] req_valid,
    output logic [NUM_CHANS-1:0] req_ready,
    input  req_t [NUM_CHANS-1:0] req_data,

    // control and epochs
    input  chan_cmd_t       regs_intake_chan_cmd,
    input  epoch_t          regs_epoch_active,
    input  logic            regs_epoch_valid,
    input  code_cfg_vec_t   code_slot_cfg,
    output logic            intake_regs_admit_valid,
    output slot_t           intake_regs_admit_slot,
    output chan_state_vec_t intake_regs_chan_state,
    output logic            intake_regs_dup_tag,

    // sense-buffer reservation
    input  logic          [SEG_COUNT_W-1:0] sbuf_intake_free_segs,
    output logic                            intake_sbuf_reserve_valid,
    output sbuf_reserve_t                   intake_sbuf_reserve,

    // admission and flush to ugr_seq
    output logic                 intake_seq_admit_valid,
    output job_t                 intake_seq_admit_job,
    output logic [NUM_CHANS-1:0] intake_seq_flush,

    // per-tag abort, seen by every unit that holds a job
    output tag_vec_t intake_abort_vec,

    // stripe slots and binds to ugr_xor
    input  stripe_status_vec_t xor_slot_status,
    output logic               intake_xor_bind_valid,
    output stripe_bind_t       intake_xor_bind,

    // requests presented for the next opening of their slot, to ugr_regs
    output logic [STRIPES-1:0] intake_regs_stripe_held,

    // tag release at the completion handshake
    input tag_vec_t out_intake_tag_free
);

  localparam int unsigned SEG_ROUND = SEG_LINES - 1;
  localparam int unsigned SEG_SHIFT = $clog2(SEG_LINES);
  localparam int unsigned NEED_SUM_W = COL_W + 1;

  localparam int unsigned FIELDS_W = $bits(req_t) - TAG_W;
  localparam int unsigned REFUSED_W = CHAN_W + TAG_W;

  typedef struct packed {
    logic                    in_use;
    logic                    target;
    logic [STRIPE_GEN_W-1:0] generation;
  } slot_view_t;

  typedef enum logic [1:0] {
    EXIT_REFUSED,
    EXIT_REBUILD,
    EXIT_PLANE
  } exit_kind_e;

  typedef struct packed {
    chan_t chan;
    tag_t  tag;
  } refused_t;

  // channel state
  logic [NUM_CHANS-1:0] enabled_q;
  logic [NUM_CHANS-1:0] quiescing_q;
  logic [NUM_CHANS-1:0] aborting_q;
  logic [NUM_CHANS-1:0] chan_state_en;
  logic [NUM_CHANS-1:0] chan_busy;
  logic [NUM_CHANS-1:0] flush_q;
  logic flush_en;

  // acceptance
  logic [NUM_CHANS-1:0] accepting;
  logic [NUM_CHANS-1:0] candidate;
  logic [NUM_CHANS-1:0] grant;
  logic accept;
  chan_t accept_chan;
  chan_t rr_q;
  logic s1_valid;
  req_t s1_req;
  chan_t s1_chan;
  logic s1_en;
  logic dup;
  logic insert;
  slot_view_t [STRIPES-1:0] s1_view_q;

  // stripe binding at the lookup stage
  stripe_t s1_stripe;
  slot_view_t s1_view;
  logic s1_target;
  logic s1_bound;
  logic target_taken;
  logic record;
  logic refuse;
  logic bound;
  logic queued;

  // requests that would alias with the next opening of their slot
  logic [STRIPES-1:0] stripe_held;
  logic [STRIPES-1:0] stripe_held_q;
  logic stripe_held_en;

  // recorded targets, one per stripe slot
  logic [STRIPES-1:0] target_valid_q;
  tag_t [STRIPES-1:0] target_tag_q;
  chan_t [STRIPES-1:0] target_chan_q;
  logic [STRIPES-1:0] target_aborted_q;
  logic [STRIPES-1:0] target_leave;
  logic [STRIPES-1:0] target_pick;

  // targets refused at the lookup stage
  logic refused_head_valid;
  refused_t refused_head;
  logic refused_pop;
  logic [LIVE_W-1:0] refused_count;

  // stripe job leaving towards ugr_seq
  logic exit_valid_q;
  tag_t exit_tag_q;
  chan_t exit_chan_q;
  exit_kind_e exit_kind_q;
  logic exit_aborted_q;
  logic exit_load;
  logic exit_en;
  tag_t exit_tag;
  chan_t exit_chan;
  exit_kind_e exit_kind;
  logic exit_aborted;
  logic exit_plane;
  logic exit_first;
  logic exit_ready;
  logic exit_take;

  // tag table
  tag_vec_t inflight_q;
  tag_vec_t admitted_q;
  tag_vec_t abort_q;
  tag_vec_t abort_now;
  tag_vec_t free_q;
  logic free_en;
  chan_t [NUM_TAGS-1:0] tag_chan_q;
  tag_vec_t admit_tag;
  logic [FIELDS_W-1:0] fields_rdata;

  // channel queues of tags
  logic [NUM_CHANS-1:0] push;
  logic [NUM_CHANS-1:0] pop;
  logic [NUM_CHANS-1:0] head_valid;
  tag_t [NUM_CHANS-1:0] head;
  logic [NUM_CHANS-1:0][LIVE_W-1:0] count;
  logic [NUM_CHANS-1:0][LIVE_W-1:0] aborted_q;
  logic [NUM_CHANS-1:0] head_aborted;

  // acceptance order
  logic [NUM_TAGS-1:0] order_valid_q;
  chan_t [NUM_TAGS-1:0] order_chan_q;
  logic [TAG_W:0] order_count_q;
  logic [NUM_TAGS-1:0] order_kept;
  logic [NUM_TAGS-1:0] order_hole;
  logic [NUM_TAGS-1:0] order_hole_seen;
  logic order_head_valid;
  chan_t order_head_chan;
  logic order_push;
  logic [TAG_W:0] order_push_at;
  logic order_pop;
  logic order_close;

  // admission decision
  logic [NUM_SLOTS-1:0][PLANE_SEGS_W-1:0] need_q;
  logic [PLANE_SEGS_W-1:0] need_active;
  logic [NUM_SLOTS-1:0] room_q;
  logic room_active;
  logic [1:0] normal_recent_q;
  logic normal_recent_en;
  logic room;
  logic [NUM_CHANS-1:0] aborted_heads;
  chan_t aborted_chan;
  logic normal;
  logic admit;
  logic admit_aborted;
  logic from_queue;
  logic reserve_go;
  chan_t queue_chan;
  chan_t admit_chan;
  tag_t admit_tag_id;

  // admission outputs, one cycle after the decision
  logic out_valid_q;
  logic out_aborted_q;
  logic out_refused_q;
  logic out_rebuild_q;
  tag_t out_tag_q;
  chan_t out_chan_q;
  age_t age_q;
  logic out_en;

  // acceptance, round-robin from the port after the last one taken
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_accepting
    assign accepting[chan] = top_init_done && enabled_q[chan] &&
        !regs_intake_chan_cmd.quiesce[chan] && !regs_intake_chan_cmd.abort_jobs[chan];
  end

  assign candidate = req_valid & accepting;

  always_comb begin
    grant = '0;
    accept_chan = '0;
    for (int step = 1; step <= NUM_CHANS; step++) begin
      chan_t chan;
      chan = rr_q + chan_t'(step);
      if (candidate[chan] && (grant == '0)) begin
        grant[chan] = 1'b1;
        accept_chan = chan;
      end
    end
  end

  assign accept = grant != '0;
  assign req_ready = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (accept) begin
      rr_q <= accept_chan;
    end
  end

  // the tag is looked up in the cycle after acceptance
  assign s1_en = accept || s1_valid;

  // The slots are sampled in the acceptance cycle, so a request accepted in the access cycle of
  // an open sees the slot as it was before the open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_req    <= '0;
      s1_chan   <= '0;
      s1_view_q <= '0;
    end else if (s1_en) begin
      s1_valid <= accept;
      s1_req   <= req_data[accept_chan];
      s1_chan  <= accept_chan;
      for (int slot = 0; slot < STRIPES; slot++) begin
        s1_view_q[slot] <= '{
            in_use: xor_slot_status[slot].state != STRIPE_FREE,
            target: xor_slot_status[slot].target,
            generation: xor_slot_status[slot].generation
        };
      end
    end
  end

  // A tag freed in the cycle of the acceptance still counts as in flight.
  assign free_en = (out_intake_tag_free != '0) || (free_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '0;
    end else if (free_en) begin
      free_q <= out_intake_tag_free;
    end
  end

  assign dup = inflight_q[s1_req.tag] || free_q[s1_req.tag];
  assign insert = s1_valid && !dup;
  assign intake_regs_dup_tag = s1_valid && dup;

  // stripe binding
  assign s1_stripe = s1_req.stripe;
  assign s1_view = s1_view_q[s1_stripe.slot];
  assign s1_target = s1_stripe.role == ROLE_TARGET;
  assign s1_bound = (s1_stripe.role != ROLE_NONE) && s1_view.in_use &&
      (s1_view.generation == s1_stripe.generation);

  // The slot shows a bind from the cycle after it, so the view sampled at acceptance misses a
  // target recorded in the previous cycle. That target is still in its entry here, because an
  // entry is held for at least the cycle after its recording.
  assign target_taken = s1_view.target || target_valid_q[s1_stripe.slot];

  assign record = insert && s1_target && s1_bound && !target_taken;
  assign refuse = insert && s1_target && !record;
  assign bound = insert && s1_bound && !(s1_target && target_taken);
  assign queued = insert && !s1_target;

  assign intake_xor_bind_valid = bound;
  assign intake_xor_bind = '{
          tag: s1_req.tag,
          role: s1_stripe.role,
          slot: s1_stripe.slot,
          die: {s1_chan, s1_req.die}
      };

  // A presented request names the generation that the next open of its slot would give. Every
  // port counts, enabled or not, accepted or not. The slot's generation is taken a cycle ahead of
  // the access cycle that uses the result, which is the same value because two APB access cycles
  // are at least two cycles apart, so no open lands in between.
  always_comb begin
    stripe_held = '0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      stripe_t stripe;
      stripe = req_data[chan].stripe;
      if (req_valid[chan] && (stripe.role != ROLE_NONE) &&
          (stripe.generation == xor_slot_status[stripe.slot].generation + STRIPE_GEN_W'(1))) begin
        stripe_held[stripe.slot] = 1'b1;
      end
    end
  end

  assign stripe_held_en = (stripe_held != '0) || (stripe_held_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_held_q <= '0;
    end else if (stripe_held_en) begin
      stripe_held_q <= stripe_held;
    end
  end

  assign intake_regs_stripe_held = stripe_held_q;

  // tag table
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    logic alloc;
    logic abort_hit;
    logic entry_en;

    assign alloc = insert && (s1_req.tag == tag_t'(tag));
    assign abort_now[tag] = inflight_q[tag] && regs_intake_chan_cmd.abort_jobs[tag_chan_q[tag]];
    assign abort_hit = abort_now[tag] || (alloc && regs_intake_chan_cmd.abort_jobs[s1_chan]);
    assign entry_en = alloc || abort_hit || admit_tag[tag] || out_intake_tag_free[tag];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[tag] <= 1'b0;
        admitted_q[tag] <= 1'b0;
        abort_q[tag]    <= 1'b0;
      end else if (entry_en) begin
        inflight_q[tag] <= alloc || (inflight_q[tag] && !out_intake_tag_free[tag]);
        admitted_q[tag] <= !out_intake_tag_free[tag] && (admitted_q[tag] || admit_tag[tag]);
        abort_q[tag]    <= !out_intake_tag_free[tag] && (abort_q[tag] || abort_hit);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_chan_q[tag] <= '0;
      end else if (alloc) begin
        tag_chan_q[tag] <= s1_chan;
      end
    end
  end

  // The vector shows an abort in the cycle of the command, so that ugr_seq can still hold back
  // a read that would reach the rd port in the following cycle. A tag accepted in the cycle
  // before the command is not yet in the table and shows its abort one cycle later.
  assign intake_abort_vec = abort_q | abort_now;

  // request fields by tag, read at the admission decision
  ugr_ram_1r1w #(
      .WIDTH(FIELDS_W),
      .DEPTH(NUM_TAGS)
  ) u_fields (
      .clk    (clk),
      .rd_en  (admit),
      .rd_addr(admit_tag_id),
      .rd_data(fields_rdata),
      .wr_en  (insert),
      .wr_addr(s1_req.tag),
      .wr_data(s1_req[FIELDS_W-1:0])
  );

  // channel queues keep acceptance order
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_queue
    logic [LIVE_W-1:0] count_next;
    logic              aborted_en;

    assign push[chan] = queued && (s1_chan == chan_t'(chan));

    ugr_intake_queue #(
        .WIDTH(TAG_W)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (push[chan]),
        .push_data (s1_req.tag),
        .pop       (pop[chan]),
        .head_valid(head_valid[chan]),
        .head_data (head[chan]),
        .count     (count[chan])
    );

    // Waiting jobs of an aborted channel are the oldest entries of its queue, so a count of
    // them marks the head as aborted without a tag lookup.
    assign count_next = count[chan] + LIVE_W'(push[chan]) - LIVE_W'(pop[chan]);
    assign aborted_en = regs_intake_chan_cmd.abort_jobs[chan] || (pop[chan] && head_aborted[chan]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aborted_q[chan] <= '0;
      end else if (aborted_en) begin
        if (regs_intake_chan_cmd.abort_jobs[chan]) begin
          aborted_q[chan] <= count_next;
        end else begin
          aborted_q[chan] <= aborted_q[chan] - LIVE_W'(1);
        end
      end
    end

    assign head_aborted[chan] = aborted_q[chan] != '0;
  end

  // recorded targets wait here, out of the channel queues and the acceptance order
  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_target
    logic record_here;
    logic entry_en;

    assign record_here = record && (s1_stripe.slot == stripe_slot_t'(slot));
    assign entry_en = record_here || target_valid_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        target_valid_q[slot]   <= 1'b0;
        target_aborted_q[slot] <= 1'b0;
      end else if (entry_en) begin
        target_valid_q[slot] <= record_here || !(exit_load && target_pick[slot]);
        target_aborted_q[slot] <= record_here ? regs_intake_chan_cmd.abort_jobs[s1_chan] :
            target_aborted_q[slot] || regs_intake_chan_cmd.abort_jobs[target_chan_q[slot]];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        target_tag_q[slot]  <= '0;
        target_chan_q[slot] <= '0;
      end else if (record_here) begin
        target_tag_q[slot]  <= s1_req.tag;
        target_chan_q[slot] <= s1_chan;
      end
    end

    assign target_leave[slot] = target_valid_q[slot] && (target_aborted_q[slot] ||
        regs_intake_chan_cmd.abort_jobs[target_chan_q[slot]] ||
        (xor_slot_status[slot].state != STRIPE_OPEN));
  end

  assign target_pick = target_leave & ~(target_leave - STRIPES'(1));

  // targets refused at the lookup stage, in acceptance order
  ugr_intake_queue #(
      .WIDTH(REFUSED_W)
  ) u_refused (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (refuse),
      .push_data ({s1_chan, s1_req.tag}),
      .pop       (refused_pop),
      .head_valid(refused_head_valid),
      .head_data (refused_head),
      .count     (refused_count)
  );

  // One stripe job at a time is staged for the admission decision. It is loaded only while the
  // stage is empty, so the decision never feeds back into the pick.
  assign exit_load   = !exit_valid_q && ((target_leave != '0) || refused_head_valid);
  assign refused_pop = exit_load && (target_leave == '0);

  always_comb begin
    exit_tag = refused_head.tag;
    exit_chan = refused_head.chan;
    exit_kind = EXIT_REFUSED;
    exit_aborted = abort_q[refused_head.tag] || regs_intake_chan_cmd.abort_jobs[refused_head.chan];
    for (int slot = STRIPES - 1; slot >= 0; slot--) begin
      if (target_leave[slot]) begin
        exit_tag = target_tag_q[slot];
        exit_chan = target_chan_q[slot];
        exit_aborted = target_aborted_q[slot] ||
            regs_intake_chan_cmd.abort_jobs[target_chan_q[slot]];
        if (xor_slot_status[slot].state != STRIPE_READY) begin
          exit_kind = EXIT_REFUSED;
        end else if (xor_slot_status[slot].failed == '0) begin
          exit_kind = EXIT_REBUILD;
        end else begin
          exit_kind = EXIT_PLANE;
        end
      end
    end
  end

  assign exit_en = exit_load || exit_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_valid_q   <= 1'b0;
      exit_tag_q     <= '0;
      exit_chan_q    <= '0;
      exit_kind_q    <= EXIT_REFUSED;
      exit_aborted_q <= 1'b0;
    end else if (exit_en) begin
      if (exit_load) begin
        exit_valid_q   <= 1'b1;
        exit_tag_q     <= exit_tag;
        exit_chan_q    <= exit_chan;
        exit_kind_q    <= exit_kind;
        exit_aborted_q <= exit_aborted;
      end else begin
        exit_valid_q   <= !exit_take;
        exit_aborted_q <= exit_aborted_q || regs_intake_chan_cmd.abort_jobs[exit_chan_q];
      end
    end
  end

  // planes per slot, settled long before a slot becomes active
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_need
    logic [  NEED_SUM_W-1:0] sum;
    logic [PLANE_SEGS_W-1:0] need;

    assign sum  = NEED_SUM_W'(code_slot_cfg[slot].cols) + NEED_SUM_W'(SEG_ROUND);
    assign need = PLANE_SEGS_W'(sum >> SEG_SHIFT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        need_q[slot] <= '0;
      end else if (need != need_q[slot]) begin
        need_q[slot] <= need;
      end
    end
  end

  always_comb begin
    need_active = need_q[0];
    room_active = room_q[0];
    for (int slot = 1; slot < NUM_SLOTS; slot++) begin
      if (regs_epoch_active.slot == slot_t'(slot)) begin
        need_active = need_q[slot];
        room_active = room_q[slot];
      end
    end
  end

  // Room is compared a cycle ahead for every slot. The free count then shows a reservation
  // three cycles after its decision, so a normal admission blocks the next two decisions.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_room
    logic room_next;

    assign room_next = sbuf_intake_free_segs >= SEG_COUNT_W'(need_q[slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_q[slot] <= 1'b0;
      end else if (room_next != room_q[slot]) begin
        room_q[slot] <= room_next;
      end
    end
  end

  assign normal_recent_en = reserve_go || (normal_recent_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normal_recent_q <= '0;
    end else if (normal_recent_en) begin
      normal_recent_q <= {normal_recent_q[0], reserve_go};
    end
  end

  assign room = regs_epoch_valid && room_active && (normal_recent_q == '0);

  // Acceptance order over all channels, one channel id per waiting job, oldest at position 0.
  // An abort turns the entries of its channel into holes. Each cycle without a normal admission
  // closes the first hole, so holes never hold the list above one entry per tag.
  assign order_head_valid = order_valid_q[0];
  assign order_head_chan = order_chan_q[0];

  for (genvar entry = 0; entry < NUM_TAGS; entry++) begin : g_order_hole
    assign order_kept[entry] = order_valid_q[entry] &&
        !regs_intake_chan_cmd.abort_jobs[order_chan_q[entry]];
    assign order_hole[entry] = (TAG_W + 1)'(entry) < order_count_q && !order_valid_q[entry];
  end

  // prefix or in log depth: entry i sees a hole at or below i
  always_comb begin
    order_hole_seen = order_hole;
    for (int step = 1; step < NUM_TAGS; step = step * 2) begin
      order_hole_seen = order_hole_seen | (order_hole_seen << step);
    end
  end

  assign order_pop = normal && !admit_aborted && !exit_first;
  assign order_close = !order_pop && order_hole_seen[NUM_TAGS-1];
  assign order_push = queued;
  assign order_push_at = order_count_q - (TAG_W + 1)'(order_pop || order_close);

  for (genvar entry = 0; entry < NUM_TAGS; entry++) begin : g_order
    logic  shift;
    logic  write;
    logic  next_valid;
    chan_t next_chan;
    logic  entry_en;

    assign shift = order_pop || (order_close && order_hole_seen[entry]);
    assign write = order_push && (order_push_at == (TAG_W + 1)'(entry));

    if (entry == NUM_TAGS - 1) begin : g_last
      assign next_valid = write ? !regs_intake_chan_cmd.abort_jobs[s1_chan] :
          !shift && order_kept[entry];
      assign next_chan = write ? s1_chan : order_chan_q[entry];
    end else begin : g_inner
      assign next_valid = write ? !regs_intake_chan_cmd.abort_jobs[s1_chan] :
          shift ? order_kept[entry+1] : order_kept[entry];
      assign next_chan = write ? s1_chan : shift ? order_chan_q[entry+1] : order_chan_q[entry];
    end

    assign entry_en = write || shift || (order_valid_q[entry] && !order_kept[entry]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_valid_q[entry] <= 1'b0;
        order_chan_q[entry]  <= '0;
      end else if (entry_en) begin
        order_valid_q[entry] <= next_valid;
        order_chan_q[entry]  <= next_chan;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (order_push || order_pop || order_close) begin
      order_count_q <= order_push_at + (TAG_W + 1)'(order_push);
    end
  end

  // aborted heads go first and need neither room nor an epoch; normal jobs go oldest first
  assign aborted_heads = head_valid & head_aborted;

  always_comb begin
    aborted_chan = '0;
    for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
      if (aborted_heads[chan]) aborted_chan = chan_t'(chan);
    end
  end

  // A stripe job that needs a plane goes ahead of the normal head, so that the normal stream
  // cannot starve it of room. Every other stripe job takes a cycle left free by both queues.
  assign normal = order_head_valid && head_valid[order_head_chan] &&
      !head_aborted[order_head_chan] && room;
  assign admit_aborted = aborted_heads != '0;
  assign exit_plane = (exit_kind_q == EXIT_PLANE) && !exit_aborted_q;
  assign exit_first = exit_valid_q && exit_plane && room;
  assign exit_ready = exit_valid_q && (exit_plane ? room :
      exit_aborted_q || (exit_kind_q == EXIT_REFUSED) || regs_epoch_valid);
  assign admit = admit_aborted || normal || exit_ready;
  assign from_queue = admit_aborted || (normal && !exit_first);
  assign exit_take = admit && !from_queue;
  assign reserve_go = order_pop || (exit_take && exit_plane);
  assign queue_chan = admit_aborted ? aborted_chan : order_head_chan;
  assign admit_chan = from_queue ? queue_chan : exit_chan_q;
  assign admit_tag_id = from_queue ? head[queue_chan] : exit_tag_q;

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_pop
    assign pop[chan] = from_queue && (queue_chan == chan_t'(chan));
  end

  always_comb begin
    admit_tag = '0;
    admit_tag[admit_tag_id] = admit;
  end

  // The admission outputs are registered, and the epoch is taken when they leave, in the cycle
  // of the live-count pulse to ugr_regs, so a swap can never fall between the capture and the count.
  // Every legal code needs the same number of segments, so the room found at the decision still
  // holds for the epoch taken a cycle later.
  assign out_en = admit || out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_aborted_q <= 1'b0;
      out_refused_q <= 1'b0;
      out_rebuild_q <= 1'b0;
      out_tag_q     <= '0;
      out_chan_q    <= '0;
    end else if (out_en) begin
      out_valid_q   <= admit;
      out_aborted_q <= admit_aborted || (exit_take && exit_aborted_q);
      out_refused_q <= exit_take && !exit_aborted_q && (exit_kind_q == EXIT_REFUSED);
      out_rebuild_q <= exit_take && !exit_aborted_q && (exit_kind_q == EXIT_REBUILD);
      out_tag_q     <= admit_tag_id;
      out_chan_q    <= admit_chan;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (out_valid_q) begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  assign intake_seq_admit_valid = out_valid_q;
  assign intake_seq_admit_job = '{
          req: {out_tag_q, fields_rdata},
          chan: out_chan_q,
          epoch: regs_epoch_active,
          age: age_q,
          aborted: out_aborted_q,
          stripe_refused: out_refused_q,
          rebuild: out_rebuild_q
      };
  assign intake_regs_admit_valid = out_valid_q && !out_aborted_q && !out_refused_q;
  assign intake_regs_admit_slot = regs_epoch_active.slot;
  assign intake_sbuf_reserve_valid = intake_regs_admit_valid && !out_rebuild_q;
  assign intake_sbuf_reserve = '{tag: out_tag_q, segs: need_active};

  // channel state; abort implies quiesce, enable clears both
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
    logic [NUM_TAGS-1:0] mine;

    assign chan_state_en[chan] = regs_intake_chan_cmd.enable[chan] ||
        regs_intake_chan_cmd.quiesce[chan] || regs_intake_chan_cmd.abort_jobs[chan];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enabled_q[chan]   <= 1'b0;
        quiescing_q[chan] <= 1'b0;
        aborting_q[chan]  <= 1'b0;
      end else if (chan_state_en[chan]) begin
        enabled_q[chan] <= regs_intake_chan_cmd.enable[chan];
        quiescing_q[chan] <= !regs_intake_chan_cmd.enable[chan];
        aborting_q[chan]  <= !regs_intake_chan_cmd.enable[chan] &&
            (regs_intake_chan_cmd.abort_jobs[chan] || aborting_q[chan]);
      end
    end

    for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_mine
      assign mine[tag] = inflight_q[tag] && (tag_chan_q[tag] == chan_t'(chan));
    end

    assign chan_busy[chan] = (mine != '0) || (s1_valid && (s1_chan == chan_t'(chan)));

    assign intake_regs_chan_state[chan] = '{
            enabled: enabled_q[chan],
            quiescing: quiescing_q[chan],
            aborting: aborting_q[chan],
            idle: !chan_busy[chan]
        };
  end

  // counts and sizes of the slots are read by ugr_seq and ugr_xor, not here
  logic unused_status;
  assign unused_status = ^{xor_slot_status, refused_count};

  // flush goes straight on to the sequencer
  assign flush_en = (regs_intake_chan_cmd.flush != '0) || (flush_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else if (flush_en) begin
      flush_q <= regs_intake_chan_cmd.flush;
    end
  end

  assign intake_seq_flush = flush_q;

endmodule
