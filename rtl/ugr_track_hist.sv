module ugr_track_hist
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_open,

    output logic init_done,

    input  logic [HIST_GROUP_SHIFT_W-1:0] group_shift,
    input  logic                          clear_req,
    output logic                          clear_busy,

    input  logic         lookup_valid,
    output logic         lookup_ready,
    input  hist_lookup_t lookup,

    output logic      rsp_valid,
    output hist_rsp_t rsp,

    input  logic         update_valid,
    output logic         update_ready,
    input  hist_update_t update
);

  localparam int unsigned KEY_W = DIE_W + PTYPE_W + BLOCK_W;
  localparam int unsigned RANK_W = $clog2(HIST_WAYS);
  localparam int unsigned WAY_W = $clog2(HIST_WAYS);
  localparam int unsigned WORD_W = LINE_W;
  localparam int unsigned SET_HIGH_W = DIE_W + PTYPE_W;
  localparam int unsigned SET_LOW_W = HIST_SET_W - SET_HIGH_W;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [HIST_SET_W-1:0] set_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [WAY_W-1:0] way_t;

  typedef struct packed {
    logic     valid;
    key_t     key;
    offsets_t offsets;
  } entry_t;

  // a set padded to one line
  localparam int unsigned SPARE_W = WORD_W - HIST_WAYS * ($bits(entry_t) + RANK_W);

  typedef struct packed {
    logic [SPARE_W-1:0]     spare;
    rank_t [HIST_WAYS-1:0]  rank;
    entry_t [HIST_WAYS-1:0] way;
  } set_word_t;

  typedef enum logic {
    OP_LOOKUP = 1'b0,
    OP_UPDATE = 1'b1
  } op_kind_e;

  // an op taken while a clear runs misses (lookup) or is dropped (update)
  typedef struct packed {
    op_kind_e kind;
    logic     during_clear;
    tag_t     tag;
    key_t     key;
    set_t     set;
    offsets_t offsets;
  } op_t;

  function automatic set_word_t cleared_word();
    set_word_t word;
    word = '0;
    for (int w = 0; w < HIST_WAYS; w++) begin
      word.rank[w] = rank_t'(w);
    end
    return word;
  endfunction

  localparam set_word_t CLEARED_WORD = cleared_word();

  // acceptance
  logic                      can_accept;
  logic                      accept_update;
  logic                      accept_lookup;
  logic      [    DIE_W-1:0] accept_die;
  logic      [  BLOCK_W-1:0] accept_block;
  logic      [  PTYPE_W-1:0] accept_ptype;
  logic      [  BLOCK_W-1:0] accept_group;
  op_t                       accept_op;

  // pipeline
  logic                      valid_s1;
  op_t                       op_s1;
  logic                      read_s1;
  logic                      advance_s1;
  logic                      valid_s2;
  op_t                       op_s2;
  logic                      forward_s4_s2;
  logic                      forward_s5_s2;
  logic                      valid_s3;
  op_t                       op_s3;
  set_word_t                 word_s3;
  logic                      forward_s4_s3;
  logic                      forward_s5_s3;
  logic                      valid_s4;
  logic                      normal_s4;
  set_t                      set_s4;
  set_word_t                 word_s4;
  logic                      write_s4;
  set_word_t                 word_s5;

  // compare
  set_word_t                 base;
  logic      [HIST_WAYS-1:0] match;
  logic                      hit;
  way_t                      hit_way;
  logic                      any_invalid;
  way_t                      invalid_way;
  way_t                      oldest_way;
  way_t                      touched_way;
  rank_t                     touched_rank;
  set_word_t                 next_word;
  logic                      next_write;

  // clear walk
  logic                      walk_pending;
  logic                      walking;
  set_t                      walk_set;
  logic                      normal_in_flight;

  // ram port
  logic                      ram_en;
  logic                      ram_we;
  set_t                      ram_addr;
  logic      [   WORD_W-1:0] ram_wdata;
  logic      [   WORD_W-1:0] ram_rdata;

  // acceptance, updates first
  assign advance_s1 = valid_s1 && (op_s1.during_clear || !write_s4);
  assign can_accept = ports_open && (!valid_s1 || advance_s1);
  assign update_ready = can_accept;
  assign lookup_ready = can_accept && !update_valid;
  assign accept_update = update_valid && can_accept;
  assign accept_lookup = lookup_valid && lookup_ready;

  assign accept_die = accept_update ? update.die : lookup.die;
  assign accept_block = accept_update ? update.block : lookup.block;
  assign accept_ptype = accept_update ? update.ptype : lookup.ptype;
  assign accept_group = accept_block >> group_shift;

  always_comb begin
    accept_op = '0;
    accept_op.kind = accept_update ? OP_UPDATE : OP_LOOKUP;
    accept_op.during_clear = clear_busy;
    accept_op.tag = lookup.tag;
    accept_op.key = {accept_die, accept_ptype, accept_group};
    accept_op.set = accept_group[HIST_SET_W-1:0] ^ {accept_die, accept_ptype, SET_LOW_W'(0)};
    accept_op.offsets = accept_update ? update.offsets : '0;
  end

  // stage 1: set read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (can_accept) begin
      valid_s1 <= accept_update || accept_lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_update || accept_lookup) begin
      op_s1 <= accept_op;
    end
  end

  assign read_s1 = valid_s1 && !op_s1.during_clear && !write_s4;

  // stage 2: ram output, forwarding decided against the ops ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance_s1 || valid_s2) begin
      valid_s2 <= advance_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s1) begin
      op_s2 <= op_s1;
      forward_s4_s2 <= valid_s2 && !op_s2.during_clear && op_s2.set == op_s1.set;
      forward_s5_s2 <= valid_s3 && !op_s3.during_clear && op_s3.set == op_s1.set;
    end
  end

  // stage 3: compare and replace
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (valid_s2 || valid_s3) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      op_s3 <= op_s2;
      forward_s4_s3 <= forward_s4_s2;
      forward_s5_s3 <= forward_s5_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && !op_s2.during_clear) begin
      word_s3 <= set_word_t'(ram_rdata);
    end
  end

  // The two ops ahead may write this set after it was read, so their words replace the ram data.
  assign base = forward_s4_s3 ? word_s4 : forward_s5_s3 ? word_s5 : word_s3;

  always_comb begin
    for (int w = 0; w < HIST_WAYS; w++) begin
      match[w] = base.way[w].valid && base.way[w].key == op_s3.key;
    end
  end

  always_comb begin
    hit_way = '0;
    invalid_way = '0;
    any_invalid = 1'b0;
    oldest_way = '0;
    for (int w = HIST_WAYS - 1; w >= 0; w--) begin
      if (match[w]) begin
        hit_way = way_t'(w);
      end
      if (!base.way[w].valid) begin
        invalid_way = way_t'(w);
        any_invalid = 1'b1;
      end
      if (base.rank[w] == rank_t'(HIST_WAYS - 1)) begin
        oldest_way = way_t'(w);
      end
    end
  end

  assign hit = |match;
  assign touched_way = hit ? hit_way : any_invalid ? invalid_way : oldest_way;
  assign touched_rank = base.rank[touched_way];

  always_comb begin
    next_word  = base;
    next_write = 1'b0;
    if (op_s3.kind == OP_UPDATE || hit) begin
      for (int w = 0; w < HIST_WAYS; w++) begin
        if (way_t'(w) == touched_way) begin
          next_word.rank[w] = '0;
        end else if (base.rank[w] < touched_rank) begin
          next_word.rank[w] = base.rank[w] + 1'b1;
        end
      end
    end
    if (op_s3.kind == OP_UPDATE) begin
      next_word.way[touched_way] = '{valid: 1'b1, key: op_s3.key, offsets: op_s3.offsets};
      next_write = 1'b1;
    end else if (hit && touched_rank != '0) begin
      next_write = 1'b1;
    end
  end

  // stage 4: write back and respond
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      write_s4 <= 1'b0;
    end else if (valid_s3 || valid_s4) begin
      valid_s4 <= valid_s3;
      write_s4 <= valid_s3 && !op_s3.during_clear && next_write;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      normal_s4 <= !op_s3.during_clear;
      set_s4 <= op_s3.set;
      word_s4 <= next_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else if (valid_s3 || rsp_valid) begin
      rsp_valid <= valid_s3 && op_s3.kind == OP_LOOKUP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
    end else if (valid_s3 && op_s3.kind == OP_LOOKUP) begin
      rsp.tag <= op_s3.tag;
      rsp.hit <= hit && !op_s3.during_clear;
      rsp.offsets <= hit && !op_s3.during_clear ? base.way[hit_way].offsets : '0;
    end
  end

  // stage 5: the word written last cycle
  always_ff @(posedge clk) begin
    if (valid_s4 && normal_s4) begin
      word_s5 <= word_s4;
    end
  end

  // clear walk, also run after reset
  assign normal_in_flight = (valid_s1 && !op_s1.during_clear) || (valid_s2 && !op_s2.during_clear) ||
      (valid_s3 && !op_s3.during_clear) || (valid_s4 && normal_s4);
  assign clear_busy = walk_pending || walking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pending <= 1'b0;
      walking <= 1'b1;
      walk_set <= '0;
      init_done <= 1'b0;
    end else if (clear_req || walk_pending || walking) begin
      if (walking) begin
        walk_set <= walk_set + 1'b1;
        if (walk_set == set_t'(HIST_SETS - 1)) begin
          walking   <= 1'b0;
          init_done <= 1'b1;
        end
      end else if (walk_pending) begin
        if (!normal_in_flight) begin
          walk_pending <= 1'b0;
          walking <= 1'b1;
          walk_set <= '0;
        end
      end else begin
        walk_pending <= 1'b1;
      end
    end
  end

  // one ram access per cycle: walk, write back or read
  assign ram_en = walking || write_s4 || read_s1;
  assign ram_we = walking || write_s4;
  assign ram_addr = walking ? walk_set : write_s4 ? set_s4 : op_s1.set;
  assign ram_wdata = walking ? CLEARED_WORD : word_s4;

  ugr_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(HIST_SETS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
