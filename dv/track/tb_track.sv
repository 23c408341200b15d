module tb_track;
  import ugr_pkg::*;

  localparam int unsigned WALK_CYCLES = HIST_SETS;
  localparam int unsigned WALK_SLACK = 8;
  localparam int unsigned RANDOM_CYCLES = 600000;
  localparam int unsigned LOOKUP_LATENCY_MAX = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // dut
  logic          [HIST_GROUP_SHIFT_W-1:0] group_shift = '0;
  est_cfg_vec_t                           est_cfg = '0;
  code_cfg_vec_t                          slot_cfg = '0;
  logic                                   clear = 1'b0;
  logic                                   clear_busy;
  logic                                   init_done;
  logic                                   lookup_valid = 1'b0;
  logic                                   lookup_ready;
  hist_lookup_t                           lookup = '0;
  logic                                   lookup_rsp_valid;
  hist_rsp_t                              lookup_rsp;
  logic                                   update_valid = 1'b0;
  logic                                   update_ready;
  hist_update_t                           update = '0;
  logic                                   observe_valid = 1'b0;
  est_observe_t                           observe = '0;
  logic                                   est_valid = 1'b0;
  logic                                   est_ready;
  est_req_t                               est = '0;
  logic                                   est_rsp_valid;
  est_rsp_t                               est_rsp;

  ugr_track u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .track_init_done           (init_done),
      .regs_track_group_shift    (group_shift),
      .regs_track_est_cfg        (est_cfg),
      .code_slot_cfg             (slot_cfg),
      .regs_track_clear          (clear),
      .track_regs_clear_busy     (clear_busy),
      .seq_track_lookup_valid    (lookup_valid),
      .track_seq_lookup_ready    (lookup_ready),
      .seq_track_lookup          (lookup),
      .track_seq_lookup_rsp_valid(lookup_rsp_valid),
      .track_seq_lookup_rsp      (lookup_rsp),
      .seq_track_update_valid    (update_valid),
      .track_seq_update_ready    (update_ready),
      .seq_track_update          (update),
      .seq_track_observe_valid   (observe_valid),
      .seq_track_observe         (observe),
      .seq_track_est_valid       (est_valid),
      .track_seq_est_ready       (est_ready),
      .seq_track_est             (est),
      .track_seq_est_rsp_valid   (est_rsp_valid),
      .track_seq_est_rsp         (est_rsp)
  );

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_track error at %0t: %s", $time, message);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endfunction

  // reference history, written from the algorithm text
  typedef struct {
    bit       valid;
    int       key;
    offsets_t offsets;
    int       rank;
  } ref_way_t;

  ref_way_t history[HIST_SETS][HIST_WAYS];

  function automatic int group_of(int block, int shift);
    return block >> shift;
  endfunction

  function automatic int key_of(int die, int block, int ptype, int shift);
    return (die << 14) | (ptype << 12) | group_of(block, shift);
  endfunction

  function automatic int set_of(int die, int block, int ptype, int shift);
    return (group_of(block, shift) % 1024) ^ (((die << 2) | ptype) << 5);
  endfunction

  function automatic void ref_clear();
    for (int s = 0; s < HIST_SETS; s++) begin
      for (int w = 0; w < HIST_WAYS; w++) begin
        history[s][w].valid = 0;
        history[s][w].key = 0;
        history[s][w].offsets = '0;
        history[s][w].rank = w;
      end
    end
  endfunction

  function automatic void make_most_recent(int s, int way);
    int old_rank = history[s][way].rank;
    for (int w = 0; w < HIST_WAYS; w++) begin
      if (history[s][w].rank < old_rank) history[s][w].rank++;
    end
    history[s][way].rank = 0;
  endfunction

  function automatic int find_way(int s, int key);
    for (int w = 0; w < HIST_WAYS; w++) begin
      if (history[s][w].valid && history[s][w].key == key) return w;
    end
    return -1;
  endfunction

  int evictions = 0;

  function automatic void ref_update(int die, int block, int ptype, int shift, offsets_t offsets);
    int s = set_of(die, block, ptype, shift);
    int key = key_of(die, block, ptype, shift);
    int way = find_way(s, key);
    if (way < 0) begin
      for (int w = HIST_WAYS - 1; w >= 0; w--) begin
        if (!history[s][w].valid) way = w;
      end
    end
    if (way < 0) begin
      for (int w = 0; w < HIST_WAYS; w++) begin
        if (history[s][w].rank == HIST_WAYS - 1) way = w;
      end
      evictions++;
    end
    history[s][way].valid = 1;
    history[s][way].key = key;
    history[s][way].offsets = offsets;
    make_most_recent(s, way);
  endfunction

  function automatic bit ref_lookup(int die, int block, int ptype, int shift,
                                    output offsets_t offsets);
    int s = set_of(die, block, ptype, shift);
    int way = find_way(s, key_of(die, block, ptype, shift));
    offsets = '0;
    if (way < 0) return 0;
    offsets = history[s][way].offsets;
    make_most_recent(s, way);
    return 1;
  endfunction

  // reference estimator: every observation of the job is kept, and the best two are found at the
  // request
  typedef struct {
    offsets_t offsets;
    int       ones;
    int       syn;
  } ref_obs_t;

  ref_obs_t observations[NUM_TAGS][$];

  int est_with_second = 0;
  int est_ties = 0;
  int est_excess_sign[3];
  int est_limited = 0;
  int est_saturated_high = 0;
  int est_saturated_low = 0;
  int est_empty = 0;
  int est_floor_negative = 0;

  function automatic int floor_div8(int value);
    if (value >= 0) return value / 8;
    return -((-value + 7) / 8);
  endfunction

  function automatic offsets_t ref_estimate(int tag, int slot, int ptype);
    offsets_t result = '0;
    int best = -1;
    int second = -1;
    int count = observations[tag].size();
    int excess;
    int ones_move;
    int sign;
    int gain_ones = int'(est_cfg[slot][ptype].gain_ones);
    int gain_syn = int'(est_cfg[slot][ptype].gain_syn);
    int limit = int'(est_cfg[slot][ptype].limit);
    if (count == 0) begin
      est_empty++;
      return result;
    end
    for (int i = 0; i < count; i++) begin
      if (best < 0 || observations[tag][i].syn < observations[tag][best].syn) best = i;
    end
    for (int i = 0; i < count; i++) begin
      if (i == best) continue;
      if (observations[tag][i].syn == observations[tag][best].syn) est_ties++;
      if (second < 0 || observations[tag][i].syn < observations[tag][second].syn) second = i;
    end
    if (second >= 0) est_with_second++;
    excess = observations[tag][best].ones - 128 * int'(slot_cfg[slot].cols);
    sign   = excess > 0 ? 1 : excess < 0 ? -1 : 0;
    est_excess_sign[sign+1]++;
    ones_move = ((excess < 0 ? -excess : excess) * gain_ones) / 256;
    for (int k = 0; k < NUM_LEVELS; k++) begin
      int b = int'(observations[tag][best].offsets[k]);
      int syn_move = 0;
      int total;
      int level;
      if (second >= 0) begin
        int spread = (b - int'(observations[tag][second].offsets[k])) * gain_syn;
        syn_move = floor_div8(spread);
        if (spread < 0 && spread % 8 != 0) est_floor_negative++;
      end
      total = syn_move + (k % 2 == 0 ? -1 : 1) * sign * ones_move;
      if (total > limit || total < -limit) est_limited++;
      if (total > limit) total = limit;
      if (total < -limit) total = -limit;
      level = b + total;
      if (level > 127) begin
        level = 127;
        est_saturated_high++;
      end
      if (level < -128) begin
        level = -128;
        est_saturated_low++;
      end
      result[k] = offset_t'(level);
    end
    return result;
  endfunction

  // requests waiting to be driven
  typedef struct {
    bit           is_update;
    hist_lookup_t lookup;
    hist_update_t update;
    int           must_hit;
  } hist_item_t;

  hist_item_t   lookup_queue [$];
  hist_item_t   update_queue [$];
  est_observe_t observe_queue[$];
  est_req_t     est_queue    [$];

  // expected responses
  typedef struct {
    hist_rsp_t rsp;
    int        must_hit;
    int        cycle;
  } lookup_expect_t;

  lookup_expect_t lookup_expected            [        $];
  est_rsp_t       est_expected               [        $];
  int             lookup_must_hit = -1;

  // coverage of the reference
  int             lookups_hit = 0;
  int             lookups_missed = 0;
  int             lookups_in_clear = 0;
  int             updates_dropped = 0;
  int             updates_done = 0;
  int             same_set_close = 0;
  int             update_lookup_together = 0;
  int             est_checked = 0;
  int             lookups_checked = 0;
  int             clears = 0;
  int             last_set_cycle             [HIST_SETS];
  int             cycle = 0;
  int             reset_cycle = 0;
  int             offered_cycles = 0;
  int             accepted_ops = 0;
  int             lookup_latency_max = 0;

  // monitor: apply every accepted request to the reference in acceptance order
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      lookup_expected.delete();
      est_expected.delete();
      if (lookup_ready || update_ready || est_ready) fail("a request port is ready in reset");
    end else begin
      automatic bit lookup_fire = lookup_valid && lookup_ready;
      automatic bit update_fire = update_valid && update_ready;
      automatic int shift = int'(group_shift);

      if (lookup_valid && update_valid) update_lookup_together++;
      if (lookup_valid || update_valid) offered_cycles++;
      if (lookup_fire || update_fire) accepted_ops++;
      if (lookup_fire && update_fire) fail("lookup and update taken in one cycle");
      if (update_valid && lookup_ready) fail("lookup ready while an update is offered");

      if (est_valid && est_ready) begin
        est_rsp_t expected;
        expected.tag = est.tag;
        expected.offsets = ref_estimate(int'(est.tag), int'(est.slot), int'(est.ptype));
        est_expected.push_back(expected);
      end

      if (update_fire) begin
        automatic int s = set_of(int'(update.die), int'(update.block), int'(update.ptype), shift);
        if (clear_busy) begin
          updates_dropped++;
        end else begin
          if (cycle - last_set_cycle[s] <= 3) same_set_close++;
          last_set_cycle[s] = cycle;
          ref_update(int'(update.die), int'(update.block), int'(update.ptype), shift,
                     update.offsets);
          updates_done++;
        end
      end

      if (lookup_fire) begin
        lookup_expect_t expected;
        automatic int   s = set_of(int'(lookup.die), int'(lookup.block), int'(lookup.ptype), shift);
        expected.rsp.tag = lookup.tag;
        expected.must_hit = lookup_must_hit;
        expected.cycle = cycle;
        if (clear_busy) begin
          expected.rsp.hit = 0;
          expected.rsp.offsets = '0;
          lookups_in_clear++;
        end else begin
          offsets_t offsets;
          if (cycle - last_set_cycle[s] <= 3) same_set_close++;
          last_set_cycle[s] = cycle;
          expected.rsp.hit =
              ref_lookup(int'(lookup.die), int'(lookup.block), int'(lookup.ptype), shift, offsets);
          expected.rsp.offsets = offsets;
          if (expected.rsp.hit) lookups_hit++;
          else lookups_missed++;
        end
        lookup_expected.push_back(expected);
        observations[lookup.tag].delete();
      end

      if (clear) begin
        ref_clear();
        clears++;
      end

      if (observe_valid) begin
        ref_obs_t item;
        if (observe.first) observations[observe.tag].delete();
        item.offsets = observe.offsets;
        item.ones = int'(observe.ones);
        item.syn = int'(observe.syndrome_weight);
        observations[observe.tag].push_back(item);
      end

      if (lookup_rsp_valid) begin
        if (lookup_expected.size() == 0) begin
          fail("lookup response without a lookup");
        end else begin
          automatic lookup_expect_t expected = lookup_expected.pop_front();
          if (lookup_rsp !== expected.rsp) begin
            fail($sformatf(
                 "lookup of tag %0d: got hit %0d offsets %h, expected hit %0d offsets %h",
                 expected.rsp.tag,
                 lookup_rsp.hit,
                 lookup_rsp.offsets,
                 expected.rsp.hit,
                 expected.rsp.offsets
                 ));
          end
          if (expected.must_hit >= 0 && int'(lookup_rsp.hit) != expected.must_hit) begin
            fail($sformatf(
                 "directed lookup of tag %0d: hit %0d, the algorithm gives %0d",
                 expected.rsp.tag,
                 lookup_rsp.hit,
                 expected.must_hit
                 ));
          end
          lookups_checked++;
          if (cycle - expected.cycle > lookup_latency_max) begin
            lookup_latency_max = cycle - expected.cycle;
          end
        end
      end

      if (est_rsp_valid) begin
        if (est_expected.size() == 0) begin
          fail("estimate without a request");
        end else begin
          automatic est_rsp_t expected = est_expected.pop_front();
          if (est_rsp !== expected) begin
            fail($sformatf(
                 "estimate of tag %0d: got %h, expected %h",
                 expected.tag,
                 est_rsp.offsets,
                 expected.offsets
                 ));
          end
          est_checked++;
        end
      end
    end
  end

  // drivers: new requests are put up after the falling edge
  bit lookup_taken;
  bit update_taken;
  bit est_taken;

  always @(posedge clk) begin
    lookup_taken <= lookup_valid && lookup_ready;
    update_taken <= update_valid && update_ready;
    est_taken <= est_valid && est_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      update_valid <= 1'b0;
      est_valid <= 1'b0;
      observe_valid <= 1'b0;
    end else begin
      if (!lookup_valid || lookup_taken) begin
        lookup_valid <= 1'b0;
        if (lookup_queue.size() != 0) begin
          automatic hist_item_t item = lookup_queue.pop_front();
          lookup_valid <= 1'b1;
          lookup <= item.lookup;
          lookup_must_hit <= item.must_hit;
        end
      end
      if (!update_valid || update_taken) begin
        update_valid <= 1'b0;
        if (update_queue.size() != 0) begin
          automatic hist_item_t item = update_queue.pop_front();
          update_valid <= 1'b1;
          update <= item.update;
        end
      end
      if (!est_valid || est_taken) begin
        est_valid <= 1'b0;
        if (est_queue.size() != 0) begin
          est_valid <= 1'b1;
          est <= est_queue.pop_front();
        end
      end
      observe_valid <= 1'b0;
      if (observe_queue.size() != 0) begin
        observe_valid <= 1'b1;
        observe <= observe_queue.pop_front();
      end
    end
  end

  task automatic tick(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // The driver takes one item per queue per cycle, so a queued gap is an idle cycle.
  task automatic wait_drained();
    while (lookup_queue.size() != 0 || update_queue.size() != 0 || est_queue.size() != 0 ||
           observe_queue.size() != 0 || lookup_valid || update_valid || est_valid) begin
      tick();
    end
    tick(12);
  endtask

  function automatic hist_item_t make_lookup(int tag, int die, int block, int ptype,
                                             int must_hit = -1);
    hist_item_t item;
    item.is_update = 0;
    item.lookup = '{
        tag: tag_t'(tag),
        die: DIE_W'(die),
        block: BLOCK_W'(block),
        ptype: PTYPE_W'(ptype)
    };
    item.update = '0;
    item.must_hit = must_hit;
    return item;
  endfunction

  function automatic offsets_t random_offsets();
    offsets_t offsets;
    for (int k = 0; k < NUM_LEVELS; k++) begin
      case ($urandom_range(
          0, 5
      ))
        0: offsets[k] = 8'sh7F;
        1: offsets[k] = -8'sh80;
        default: offsets[k] = offset_t'($urandom);
      endcase
    end
    return offsets;
  endfunction

  function automatic hist_item_t make_update(int die, int block, int ptype, offsets_t offsets);
    hist_item_t item;
    item.is_update = 1;
    item.lookup = '0;
    item.update = '{
        die: DIE_W'(die),
        block: BLOCK_W'(block),
        ptype: PTYPE_W'(ptype),
        offsets: offsets
    };
    item.must_hit = -1;
    return item;
  endfunction

  // a key of set s: group bits above the set index are free, so are block bits below the shift
  typedef struct {
    int die;
    int block;
    int ptype;
  } key_fields_t;

  function automatic key_fields_t key_in_set(int s, int shift);
    key_fields_t fields;
    int group_w = shift >= BLOCK_W ? 0 : BLOCK_W - shift;
    for (int tries = 0; tries < 1000; tries++) begin
      int group;
      fields.die = $urandom_range(0, NUM_DIES - 1);
      fields.ptype = $urandom_range(0, NUM_PTYPES - 1);
      group = s ^ (((fields.die << 2) | fields.ptype) << 5);
      if (group_w > 10) group |= $urandom_range(0, (1 << (group_w - 10)) - 1) << 10;
      if (group < (1 << group_w)) begin
        fields.block = ((group << shift) | $urandom_range(0, (1 << shift) - 1)) % (1 << BLOCK_W);
        return fields;
      end
    end
    fields.block = $urandom_range(0, (1 << BLOCK_W) - 1);
    return fields;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    lookup_queue.delete();
    update_queue.delete();
    est_queue.delete();
    observe_queue.delete();
    for (int t = 0; t < NUM_TAGS; t++) observations[t].delete();
    ref_clear();
    tick(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  task automatic wait_init();
    while (!init_done) begin
      tick();
      if (cycle - reset_cycle > WALK_CYCLES + WALK_SLACK) begin
        fail("post-reset walk did not end");
        break;
      end
    end
    if (cycle - reset_cycle < WALK_CYCLES) begin
      fail($sformatf("post-reset walk took only %0d cycles", cycle - reset_cycle));
    end
  endtask

  // settings
  task automatic random_settings();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_cfg[slot].cols = COL_W'($urandom_range(ROWS_MIN, ROWS_MAX) + INFO_COLS);
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        est_cfg[slot][ptype].gain_ones = EST_GAIN_W'($urandom_range(0, 3) == 0 ? 15 : $urandom);
        est_cfg[slot][ptype].gain_syn  = EST_GAIN_W'($urandom_range(0, 3) == 0 ? 15 : $urandom);
        case ($urandom_range(
            0, 5
        ))
          0: est_cfg[slot][ptype].limit = 8'd0;
          1: est_cfg[slot][ptype].limit = 8'd255;
          2: est_cfg[slot][ptype].limit = 8'd1;
          default: est_cfg[slot][ptype].limit = OFFSET_W'($urandom);
        endcase
      end
    end
  endtask

  // directed: fill, reorder and evict one set
  task automatic directed_lru();
    key_fields_t keys[6];
    int s = $urandom_range(0, HIST_SETS - 1);
    int shift = int'(group_shift);
    for (int i = 0; i < 6; i++) begin
      bit distinct;
      do begin
        keys[i]  = key_in_set(s, shift);
        distinct = 1;
        for (int j = 0; j < i; j++) begin
          if (key_of(
                  keys[i].die, keys[i].block, keys[i].ptype, shift
              ) == key_of(
                  keys[j].die, keys[j].block, keys[j].ptype, shift
              ))
            distinct = 0;
        end
      end while (!distinct);
    end

    // A to D fill the four ways, a lookup of A leaves B least recent, and E takes B's way
    for (int i = 0; i < 4; i++) begin
      update_queue.push_back(make_update(keys[i].die, keys[i].block, keys[i].ptype, random_offsets()
                             ));
      wait_drained();
    end
    lookup_queue.push_back(make_lookup(1, keys[0].die, keys[0].block, keys[0].ptype, 1));
    wait_drained();
    update_queue.push_back(make_update(keys[4].die, keys[4].block, keys[4].ptype, random_offsets()
                           ));
    wait_drained();
    lookup_queue.push_back(make_lookup(2, keys[1].die, keys[1].block, keys[1].ptype, 0));
    lookup_queue.push_back(make_lookup(3, keys[0].die, keys[0].block, keys[0].ptype, 1));
    lookup_queue.push_back(make_lookup(4, keys[2].die, keys[2].block, keys[2].ptype, 1));
    lookup_queue.push_back(make_lookup(5, keys[3].die, keys[3].block, keys[3].ptype, 1));
    lookup_queue.push_back(make_lookup(6, keys[4].die, keys[4].block, keys[4].ptype, 1));
    wait_drained();

    // the lookups leave recency E, D, C, A, so F evicts A
    update_queue.push_back(make_update(keys[5].die, keys[5].block, keys[5].ptype, random_offsets()
                           ));
    wait_drained();
    lookup_queue.push_back(make_lookup(7, keys[0].die, keys[0].block, keys[0].ptype, 0));
    lookup_queue.push_back(make_lookup(8, keys[5].die, keys[5].block, keys[5].ptype, 1));
    lookup_queue.push_back(make_lookup(9, keys[4].die, keys[4].block, keys[4].ptype, 1));
    wait_drained();

    // back to back on the set: an update and a lookup offered together, then each order
    update_queue.push_back(make_update(keys[1].die, keys[1].block, keys[1].ptype, random_offsets()
                           ));
    lookup_queue.push_back(make_lookup(10, keys[1].die, keys[1].block, keys[1].ptype, 1));
    wait_drained();
    for (int i = 0; i < 6; i++) begin
      lookup_queue.push_back(make_lookup(11 + i, keys[i].die, keys[i].block, keys[i].ptype));
      update_queue.push_back(make_update(
                             keys[5-i].die, keys[5-i].block, keys[5-i].ptype, random_offsets()));
    end
    wait_drained();
    for (int i = 0; i < 6; i++) begin
      lookup_queue.push_back(make_lookup(20 + i, keys[i].die, keys[i].block, keys[i].ptype));
    end
    wait_drained();
  endtask

  // directed: one job's observations with known corner values
  task automatic directed_estimates();
    int tag = 5;
    est_observe_t item;
    est_req_t request;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int ptype = 0; ptype < NUM_PTYPES; ptype++) begin
        est_cfg[slot][ptype] = '{gain_ones: 4'd15, gain_syn: 4'd15, limit: 8'd255};
      end
      slot_cfg[slot].cols = COL_W'(ROWS_MIN + INFO_COLS + slot);
    end
    request = '{tag: tag_t'(tag), slot: '0, ptype: '0};

    // no observation yet
    lookup_queue.push_back(make_lookup(tag, 0, 0, 0));
    wait_drained();
    est_queue.push_back(request);
    wait_drained();

    // balanced page, one observation
    item = '0;
    item.tag = tag_t'(tag);
    item.first = 1'b1;
    item.offsets = {8'sd10, -8'sd10, 8'sd3, -8'sd3};
    item.ones = BIT_COUNT_W'(128 * int'(slot_cfg[0].cols));
    item.syndrome_weight = 13'd100;
    observe_queue.push_back(item);
    wait_drained();
    est_queue.push_back(request);
    wait_drained();

    // an equal weight stays second, then odd negative spreads and a ones surplus
    item.first   = 1'b0;
    item.offsets = {8'sd11, -8'sd13, 8'sd4, -8'sd1};
    observe_queue.push_back(item);
    item.offsets = {8'sd9, 8'sd0, -8'sd7, 8'sd2};
    item.ones = item.ones + 16'd300;
    item.syndrome_weight = 13'd99;
    observe_queue.push_back(item);
    wait_drained();
    est_queue.push_back(request);
    wait_drained();

    // saturation at both ends with the full ones range
    item.offsets = {8'sh7F, -8'sh80, 8'sh7F, -8'sh80};
    item.ones = 16'hFFFF;
    item.syndrome_weight = 13'd0;
    observe_queue.push_back(item);
    item.offsets = {-8'sh80, 8'sh7F, -8'sh80, 8'sh7F};
    item.ones = 16'd0;
    item.syndrome_weight = 13'd1;
    observe_queue.push_back(item);
    wait_drained();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      request.slot = slot_t'(slot);
      est_queue.push_back(request);
    end
    wait_drained();
    item.ones = 16'd0;
    item.syndrome_weight = 13'd0;
    item.first = 1'b1;
    observe_queue.push_back(item);
    wait_drained();
    est_queue.push_back(request);
    wait_drained();
  endtask

  // random traffic over a few sets and tags, so requests of one set and one tag meet in flight
  int hot_sets[4];
  int hot_tags[4];

  function automatic int pick_tag();
    return $urandom_range(0, 3) != 0 ? hot_tags[$urandom_range(0, 3)] : $urandom_range(0, 63);
  endfunction

  function automatic key_fields_t pick_key();
    key_fields_t fields;
    int shift = int'(group_shift);
    if ($urandom_range(0, 7) != 0) return key_in_set(hot_sets[$urandom_range(0, 3)], shift);
    fields.die   = $urandom_range(0, NUM_DIES - 1);
    fields.ptype = $urandom_range(0, NUM_PTYPES - 1);
    fields.block = $urandom_range(0, (1 << BLOCK_W) - 1);
    return fields;
  endfunction

  function automatic est_observe_t random_observation();
    est_observe_t item;
    int cols = int'(slot_cfg[$urandom_range(0, NUM_SLOTS-1)].cols);
    item.tag = tag_t'(pick_tag());
    item.first = $urandom_range(0, 9) == 0;
    item.offsets = random_offsets();
    case ($urandom_range(
        0, 7
    ))
      0: item.ones = 16'd0;
      1: item.ones = 16'hFFFF;
      2: item.ones = BIT_COUNT_W'(128 * cols);
      3: item.ones = BIT_COUNT_W'(128 * cols + $urandom_range(0, 20) - 10);
      default: item.ones = BIT_COUNT_W'($urandom_range(0, 256 * cols));
    endcase
    item.syndrome_weight = $urandom_range(0, 9) == 0 ? 13'h1FFF :
        SYN_WEIGHT_W'($urandom_range(0, 6));
    return item;
  endfunction

  task automatic random_traffic(int cycles, int clear_every);
    // per-cycle chances in percent
    int lookup_rate = $urandom_range(20, 90);
    int update_rate = $urandom_range(20, 90);
    int observe_rate = $urandom_range(10, 80);
    int est_rate = $urandom_range(10, 60);
    for (int i = 0; i < 4; i++) begin
      hot_sets[i] = $urandom_range(0, HIST_SETS - 1);
      hot_tags[i] = $urandom_range(0, NUM_TAGS - 1);
    end
    for (int c = 0; c < cycles; c++) begin
      key_fields_t fields;
      if (lookup_queue.size() < 2 && $urandom_range(0, 99) < lookup_rate) begin
        fields = pick_key();
        lookup_queue.push_back(make_lookup(
                               $urandom_range(
                                   0, 15
                               ) == 0 ? pick_tag() : $urandom_range(
                                   0, NUM_TAGS - 1
                               ),
                               fields.die,
                               fields.block,
                               fields.ptype
                               ));
      end
      if (update_queue.size() < 2 && $urandom_range(0, 99) < update_rate) begin
        fields = pick_key();
        update_queue.push_back(make_update(fields.die, fields.block, fields.ptype, random_offsets()
                               ));
      end
      if (observe_queue.size() < 2 && $urandom_range(0, 99) < observe_rate) begin
        observe_queue.push_back(random_observation());
      end
      if (est_queue.size() < 2 && $urandom_range(0, 99) < est_rate) begin
        est_queue.push_back('{tag: tag_t'(pick_tag()),
                            slot: slot_t'($urandom_range(0, NUM_SLOTS - 1)),
                            ptype: PTYPE_W'($urandom_range(0, NUM_PTYPES - 1))});
      end
      if (clear_every != 0 && $urandom_range(0, clear_every - 1) == 0) begin
        clear <= 1'b1;
      end else begin
        clear <= 1'b0;
      end
      tick();
    end
    clear <= 1'b0;
  endtask

  // a clear walks every set and then leaves the history empty
  task automatic directed_clear();
    int busy_cycles = 0;
    clear <= 1'b1;
    tick();
    clear <= 1'b0;
    while (clear_busy) begin
      tick();
      busy_cycles++;
      if (busy_cycles > WALK_CYCLES + WALK_SLACK) begin
        fail("clear did not end");
        break;
      end
    end
    if (busy_cycles < WALK_CYCLES) fail($sformatf("clear took only %0d cycles", busy_cycles));
  endtask

  // accepted history requests per offered cycle, with the history empty so that lookups miss
  task automatic measure_rate(bit updates, int count, int needed_percent);
    int offered_before;
    int accepted_before;
    int percent;
    wait_drained();
    offered_before  = offered_cycles;
    accepted_before = accepted_ops;
    for (int i = 0; i < count; i++) begin
      key_fields_t fields = pick_key();
      if (updates) begin
        update_queue.push_back(make_update(fields.die, fields.block, fields.ptype, random_offsets()
                               ));
      end else begin
        lookup_queue.push_back(make_lookup(i % NUM_TAGS, fields.die, fields.block, fields.ptype));
      end
    end
    wait_drained();
    percent = 100 * (accepted_ops - accepted_before) / (offered_cycles - offered_before);
    $display("tb_track: %s back to back: %0d requests in %0d cycles",
             updates ? "updates" : "lookups", accepted_ops - accepted_before,
             offered_cycles - offered_before);
    if (percent < needed_percent) begin
      fail($sformatf(
           "%s accepted at %0d%% of cycles, below %0d%%",
           updates ? "updates" : "lookups",
           percent,
           needed_percent
           ));
    end
  endtask

  // directed: a clear pulse at every position of a burst of hits and updates over three sets, so
  // that the request just ahead is mostly of another set and the ram data is used
  task automatic directed_clear_in_traffic();
    int shift = int'(group_shift);
    for (int delay = 0; delay < 8; delay++) begin
      key_fields_t keys[3][4];
      for (int set_index = 0; set_index < 3; set_index++) begin
        int s = $urandom_range(0, HIST_SETS - 1);
        for (int i = 0; i < 4; i++) begin
          keys[set_index][i] = key_in_set(s, shift);
          update_queue.push_back(make_update(
                                 keys[set_index][i].die,
                                 keys[set_index][i].block,
                                 keys[set_index][i].ptype,
                                 random_offsets()
                                 ));
        end
      end
      wait_drained();
      for (int i = 0; i < 24; i++) begin
        key_fields_t fields = keys[i%3][(i/3)%4];
        lookup_queue.push_back(make_lookup(i, fields.die, fields.block, fields.ptype));
        if (i % 4 == 1) begin
          fields = keys[(i+1)%3][i%4];
          update_queue.push_back(make_update(
                                 fields.die, fields.block, fields.ptype, random_offsets()));
        end
      end
      tick(delay + 2);
      clear <= 1'b1;
      tick();
      clear <= 1'b0;
      wait_drained();
      while (clear_busy) tick();
    end
  endtask

  // counters that must have moved
  task automatic check_reached(string name, int count);
    $display("tb_track: %-28s %0d", name, count);
    if (count == 0) fail($sformatf("%s never happened", name));
  endtask

  initial begin
    ref_clear();
    random_settings();
    group_shift = '0;

    // requests in the first cycle after reset meet the post-reset walk
    #1;
    reset_dut();
    lookup_queue.push_back(make_lookup(0, 1, 2, 3));
    update_queue.push_back(make_update(1, 2, 3, random_offsets()));
    lookup_queue.push_back(make_lookup(0, 1, 2, 3, 0));
    wait_init();
    wait_drained();

    for (int pass = 0; pass < 3; pass++) begin
      group_shift = HIST_GROUP_SHIFT_W'(pass == 0 ? 0 : $urandom_range(0, 4));
      directed_lru();
    end
    directed_estimates();
    directed_clear();
    directed_clear_in_traffic();
    for (int i = 0; i < 4; i++) directed_lru();
    directed_clear_in_traffic();
    measure_rate(0, 1000, 100);
    measure_rate(1, 1000, 49);
    wait_drained();

    // random traffic, then with clears, then a reset in the middle of it
    for (int phase = 0; phase < 6; phase++) begin
      random_settings();
      group_shift = HIST_GROUP_SHIFT_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : 0);
      random_traffic(RANDOM_CYCLES / 6, phase % 2 == 1 ? 3000 : 0);
      wait_drained();
    end
    random_traffic(500, 0);
    reset_dut();
    random_traffic(200, 0);
    wait_init();
    random_traffic(5000, 0);
    wait_drained();

    if (lookup_expected.size() != 0 || est_expected.size() != 0) begin
      fail($sformatf(
           "%0d lookups and %0d estimates never answered",
           lookup_expected.size(),
           est_expected.size()
           ));
    end
    $display("tb_track: longest lookup latency %0d cycles", lookup_latency_max);
    if (lookup_latency_max > LOOKUP_LATENCY_MAX) fail("lookup latency above its bound");
    check_reached("lookups checked", lookups_checked);
    check_reached("estimates checked", est_checked);
    check_reached("lookup hits", lookups_hit);
    check_reached("lookup misses", lookups_missed);
    check_reached("updates applied", updates_done);
    check_reached("evictions", evictions);
    check_reached("lookups during a clear", lookups_in_clear);
    check_reached("updates dropped by a clear", updates_dropped);
    check_reached("clears", clears);
    check_reached("same set within 3 cycles", same_set_close);
    check_reached("update and lookup together", update_lookup_together);
    check_reached("estimates with a second", est_with_second);
    check_reached("estimates of no observation", est_empty);
    check_reached("syndrome weight ties", est_ties);
    check_reached("ones excess below zero", est_excess_sign[0]);
    check_reached("ones excess zero", est_excess_sign[1]);
    check_reached("ones excess above zero", est_excess_sign[2]);
    check_reached("negative spread floored", est_floor_negative);
    check_reached("moves at the limit", est_limited);
    check_reached("levels clamped to 127", est_saturated_high);
    check_reached("levels clamped to -128", est_saturated_low);

    if (errors == 0) $display("tb_track: PASS");
    else $display("tb_track: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_track: FAIL time limit");
    $finish;
  end

endmodule
