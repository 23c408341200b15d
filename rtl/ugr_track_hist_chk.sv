module ugr_track_hist_chk
  import ugr_pkg::*;
#(
    parameter int unsigned WORD_W = LINE_W,
    parameter int unsigned WAYS = HIST_WAYS,
    parameter int unsigned RANK_W = $clog2(HIST_WAYS),
    parameter int unsigned ENTRY_W = 1 + DIE_W + PTYPE_W + BLOCK_W + NUM_LEVELS * OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    input logic init_done,
    input logic clear_busy,
    input logic walk_pending,
    input logic walking,
    input logic [HIST_SET_W-1:0] walk_set,
    input logic [WORD_W-1:0] cleared_word,

    input logic valid_s1,
    input logic normal_s1,
    input logic read_s1,
    input logic valid_s2,
    input logic normal_s2,
    input logic valid_s3,
    input logic normal_s3,
    input logic [HIST_SET_W-1:0] set_s3,
    input logic valid_s4,
    input logic normal_s4,
    input logic write_s4,

    input logic [WORD_W-1:0] base,
    input logic [WORD_W-1:0] next_word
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

  localparam int unsigned RANKS_LSB = WAYS * ENTRY_W;
  localparam int unsigned KEY_W = DIE_W + PTYPE_W + BLOCK_W;

  typedef logic [WORD_W-1:0] word_t;

  function automatic logic ranks_ordered(word_t word);
    logic [WAYS-1:0] seen;
    seen = '0;
    for (int w = 0; w < WAYS; w++) begin
      seen[word[RANKS_LSB+w*RANK_W+:RANK_W]] = 1'b1;
    end
    return &seen;
  endfunction

  // valid ways never hold one key twice
  function automatic logic keys_unique(word_t word);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < WAYS; a++) begin
      for (int b = a + 1; b < WAYS; b++) begin
        logic [ENTRY_W-1:0] entry_a;
        logic [ENTRY_W-1:0] entry_b;
        entry_a = word[a*ENTRY_W+:ENTRY_W];
        entry_b = word[b*ENTRY_W+:ENTRY_W];
        if (entry_a[ENTRY_W-1] && entry_b[ENTRY_W-1] &&
            entry_a[ENTRY_W-2-:KEY_W] == entry_b[ENTRY_W-2-:KEY_W]) begin
          unique_keys = 1'b0;
        end
      end
    end
    return unique_keys;
  endfunction

  // every set as the ops accepted so far have left it
  word_t                 shadow       [HIST_SETS];
  logic  [HIST_SETS-1:0] shadow_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (walking || (valid_s3 && normal_s3)) begin
      if (walking) begin
        shadow_known[walk_set] <= 1'b1;
      end else begin
        shadow_known[set_s3] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walking) begin
      shadow[walk_set] <= cleared_word;
    end else if (valid_s3 && normal_s3) begin
      shadow[set_s3] <= next_word;
    end
  end

  // a set whose write is still in flight is read through the forwarding paths
  ugr_track_hist_compare_reads_current :
  assert property (valid_s3 && normal_s3 |-> shadow_known[set_s3] && base == shadow[set_s3]);

  ugr_track_hist_ranks_permutation :
  assert property (valid_s3 && normal_s3 |-> ranks_ordered(base) && ranks_ordered(next_word));

  ugr_track_hist_keys_unique :
  assert property (valid_s3 && normal_s3 |-> keys_unique(base) && keys_unique(next_word));

  // one ram access per cycle
  ugr_track_hist_one_ram_access :
  assert property ($onehot0({walking, write_s4, read_s1}));

  // the walk runs alone, over every set in order
  ugr_track_hist_walk_alone :
  assert property (walking |-> !(valid_s1 && normal_s1) && !(valid_s2 && normal_s2) &&
    !(valid_s3 && normal_s3) && !(valid_s4 && normal_s4));

  ugr_track_hist_walk_starts_at_zero :
  assert property ($rose(walking) |-> walk_set == '0);

  ugr_track_hist_walk_steps :
  assert property (walking && $past(
      walking
  ) && $past(
      rst_n
  ) |-> walk_set == $past(
      walk_set
  ) + 1'b1);

  ugr_track_hist_walk_ends_at_last :
  assert property ($fell(walking) |-> $past(walk_set) == HIST_SET_W'(HIST_SETS - 1));

  ugr_track_hist_busy_while_clearing :
  assert property (clear_busy == (walk_pending || walking));

  ugr_track_hist_pending_not_walking :
  assert property (!(walk_pending && walking));

  ugr_track_hist_init_after_walk :
  assert property ($rose(init_done) |-> $fell(walking));

  ugr_track_hist_read_outside_clear :
  assert property (read_s1 |-> valid_s1 && normal_s1);

endmodule

bind ugr_track_hist ugr_track_hist_chk #(
    .WORD_W (WORD_W),
    .WAYS   (HIST_WAYS),
    .RANK_W (RANK_W),
    .ENTRY_W($bits(entry_t))
) u_ugr_track_hist_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .clear_busy  (clear_busy),
    .walk_pending(walk_pending),
    .walking     (walking),
    .walk_set    (walk_set),
    .cleared_word(CLEARED_WORD),
    .valid_s1    (valid_s1),
    .normal_s1   (!op_s1.during_clear),
    .read_s1     (read_s1),
    .valid_s2    (valid_s2),
    .normal_s2   (!op_s2.during_clear),
    .valid_s3    (valid_s3),
    .normal_s3   (!op_s3.during_clear),
    .set_s3      (op_s3.set),
    .valid_s4    (valid_s4),
    .normal_s4   (normal_s4),
    .write_s4    (write_s4),
    .base        (base),
    .next_word   (next_word)
);
