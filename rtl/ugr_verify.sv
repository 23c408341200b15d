module ugr_verify
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoded codewords
    input  logic      [BF_ENGINES-1:0] bf_verify_dec_valid,
    input  dec_pair_t [BF_ENGINES-1:0] bf_verify_dec,
    output logic      [BF_ENGINES-1:0] verify_bf_dec_ready,
    input  logic                       ms_verify_dec_valid,
    input  dec_pair_t                  ms_verify_dec,
    output logic                       verify_ms_dec_ready,

    // stripe rebuilds and members
    input  logic      xor_verify_dec_valid,
    input  dec_pair_t xor_verify_dec,
    output logic      verify_xor_dec_ready,
    output logic      verify_xor_pair_valid,
    output dec_pair_t verify_xor_pair,

    // decoded pairs to the calibration
    output logic      verify_cal_pair_valid,
    output dec_pair_t verify_cal_pair,

    // code
    input  code_cfg_vec_t code_slot_cfg,
    output logic          verify_code_valid,
    output code_col_req_t verify_code_req,
    input  pair_list_t    code_verify_list,

    // output slots
    input  logic      [OUT_SLOTS-1:0] out_verify_slot_free,
    output logic                      verify_out_alloc_valid,
    output out_slot_t                 verify_out_alloc_slot,
    output logic                      verify_out_wr_valid,
    output out_wr_t                   verify_out_wr,

    // verdicts
    output logic     verify_seq_verdict_valid,
    output verdict_t verify_seq_verdict,
    input  logic     seq_verify_verdict_ready,

    // per-die statistics
    input  logic                     seq_verify_stat_valid,
    input  stat_event_t              seq_verify_stat,
    input  logic                     regs_verify_stat_valid,
    input  stat_req_t                regs_verify_stat_req,
    output logic        [STAT_W-1:0] verify_regs_stat_rdata
);

  // decode engines of ugr_bf, the ugr_ms drain, then the ugr_xor rebuild
  localparam int unsigned DECODERS = BF_ENGINES + 1;
  localparam int unsigned INPUTS = DECODERS + 1;
  localparam int unsigned INPUT_MS = BF_ENGINES;
  localparam int unsigned INPUT_XOR = DECODERS;
  localparam int unsigned INPUT_W = $clog2(INPUTS);
  localparam int unsigned REBUILD_WAIT_W = $clog2(REBUILD_WAIT_MAX + 1);
  localparam int unsigned INFO_LAST_PAIR = (INFO_COLS - 1) / 2;
  localparam int unsigned VERDICTS = 2;
  localparam int unsigned VERDICT_COUNT_W = $clog2(VERDICTS + 1);
  localparam int unsigned AGE_WINDOW = NUM_TAGS;
  localparam int unsigned LIST_STAGE = 2;

  if (CODE_LIST_LATENCY != LIST_STAGE) begin : g_bad_latency
    $error("ugr_verify expects its column lists in stage %0d", LIST_STAGE);
  end

  logic      [INPUTS-1:0] in_valid;
  dec_pair_t [INPUTS-1:0] in_pair;
  logic      [INPUTS-1:0] in_ready;

  assign in_valid = {xor_verify_dec_valid, ms_verify_dec_valid, bf_verify_dec_valid};
  assign in_pair = {xor_verify_dec, ms_verify_dec, bf_verify_dec};
  assign verify_bf_dec_ready = in_ready[BF_ENGINES-1:0];
  assign verify_ms_dec_ready = in_ready[INPUT_MS];
  assign verify_xor_dec_ready = in_ready[INPUT_XOR];

  // job a is older than job b when b - a is 1 to 63 modulo 128
  function automatic logic older(age_t a, age_t b);
    age_t distance;
    distance = b - a;
    return distance != '0 && distance < AGE_W'(AGE_WINDOW);
  endfunction

  // oldest waiting decoded codeword, lower input on a tie
  logic [DECODERS-1:0] wins;
  logic [ INPUT_W-1:0] decoder_pick;

  always_comb begin
    for (int i = 0; i < DECODERS; i++) begin
      wins[i] = in_valid[i];
      for (int j = 0; j < DECODERS; j++) begin
        if (j != i && in_valid[j]) begin
          if (j < i) wins[i] &= older(in_pair[i].age, in_pair[j].age);
          else wins[i] &= !older(in_pair[j].age, in_pair[i].age);
        end
      end
    end
    decoder_pick = '0;
    for (int i = DECODERS - 1; i >= 0; i--) begin
      if (wins[i]) decoder_pick = INPUT_W'(i);
    end
  end

  // rebuild after the decoders, unless it has waited too long
  logic                           rebuild_hold_q;
  out_slot_t                      rebuild_slot_q;
  logic      [REBUILD_WAIT_W-1:0] rebuild_wait_q;
  logic                           rebuild_urgent;
  logic                           rebuild_wins;
  logic      [       INPUT_W-1:0] pick;

  assign rebuild_urgent = rebuild_wait_q == REBUILD_WAIT_W'(REBUILD_WAIT_MAX);
  assign rebuild_wins = in_valid[INPUT_XOR] && !rebuild_hold_q &&
      (!(|in_valid[DECODERS-1:0]) || rebuild_urgent);
  assign pick = rebuild_wins ? INPUT_W'(INPUT_XOR) : decoder_pick;

  // lowest free output slot
  logic      slot_found;
  out_slot_t slot_pick;

  always_comb begin
    slot_found = |out_verify_slot_free;
    slot_pick  = '0;
    for (int slot = OUT_SLOTS - 1; slot >= 0; slot--) begin
      if (out_verify_slot_free[slot]) slot_pick = OUT_SLOT_W'(slot);
    end
  end

  // start and slot claim
  logic                            active_q;
  logic      [        INPUT_W-1:0] source_q;
  out_slot_t                       out_slot_q;
  logic      [VERDICT_COUNT_W-1:0] outstanding_q;
  logic                            start;
  logic                            take;
  pair_t                           beat_pair;
  logic                            beat_last;
  logic                            take_last;
  logic                            active_en;

  assign start = !active_q && (|wins || rebuild_wins) && slot_found &&
      outstanding_q < VERDICT_COUNT_W'(VERDICTS);
  assign beat_pair = in_pair[source_q].pair;
  assign beat_last = in_pair[source_q].last;
  assign take = active_q && in_valid[source_q];
  assign take_last = take && beat_last;
  assign active_en = start || take_last;

  always_comb begin
    for (int i = 0; i < INPUTS; i++) begin
      in_ready[i] = active_q && source_q == INPUT_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else if (active_en) active_q <= start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q   <= '0;
      out_slot_q <= '0;
    end else if (start) begin
      source_q   <= pick;
      out_slot_q <= slot_pick;
    end
  end

  assign verify_out_alloc_valid = start;
  assign verify_out_alloc_slot  = slot_pick;

  // cycles the first pair of a rebuild has waited
  logic rebuild_start;
  logic rebuild_waiting;
  logic rebuild_wait_en;

  assign rebuild_start = start && rebuild_wins;
  assign rebuild_waiting = in_valid[INPUT_XOR] && !rebuild_start &&
      !(active_q && source_q == INPUT_W'(INPUT_XOR));
  assign rebuild_wait_en = rebuild_waiting ? !rebuild_urgent : rebuild_wait_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rebuild_wait_q <= '0;
    else if (rebuild_wait_en) rebuild_wait_q <= rebuild_waiting ? rebuild_wait_q + 1'b1 : '0;
  end

  // A rebuild holds its output slot until ugr_out frees it, which is after the verdict, so the
  // hold outlasts the stream. ugr_out shows the claim from the next cycle on.
  logic rebuild_hold_en;

  assign rebuild_hold_en = rebuild_start || (rebuild_hold_q && out_verify_slot_free[rebuild_slot_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_hold_q <= 1'b0;
      rebuild_slot_q <= '0;
    end else if (rebuild_hold_en) begin
      rebuild_hold_q <= rebuild_start;
      if (rebuild_start) rebuild_slot_q <= slot_pick;
    end
  end

  // member pairs to ugr_xor as they are taken
  assign verify_xor_pair_valid = take && in_pair[source_q].stripe.member;
  assign verify_xor_pair = in_pair[source_q];

  // decoder pairs to ugr_cal as they are taken, rebuilds left out
  assign verify_cal_pair_valid = take && source_q != INPUT_W'(INPUT_XOR);
  assign verify_cal_pair = in_pair[source_q];

  // column lists arrive with s2
  assign verify_code_valid = take;
  assign verify_code_req = '{slot: in_pair[source_q].slot, pair: beat_pair};

  // s1: pair taken
  logic        s1_valid_q;
  logic        s1_first_q;
  logic        s1_last_q;
  pair_t       s1_pair_q;
  pair_valid_t s1_cols_valid_q;
  pair_data_t  s1_data_q;
  tag_t        s1_tag_q;
  out_slot_t   s1_out_slot_q;
  logic        s1_zero_page_q;
  logic        s1_converged_q;

  // The flags take part in the enable, so that a flag never outlives its valid bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else if (take || s1_valid_q || s1_first_q || s1_last_q) begin
      s1_valid_q <= take;
      s1_first_q <= take && beat_pair == '0;
      s1_last_q  <= take && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_pair_q       <= beat_pair;
      s1_cols_valid_q <= in_pair[source_q].cols_valid;
      s1_data_q       <= in_pair[source_q].data;
      s1_tag_q        <= in_pair[source_q].tag;
      s1_out_slot_q   <= out_slot_q;
      s1_zero_page_q  <= in_pair[source_q].stripe.crc_zero_page;
      s1_converged_q  <= in_pair[source_q].converged;
    end
  end

  // information columns to the output slot
  logic s1_info;
  logic s1_crc_final;

  assign s1_info = s1_pair_q <= PAIR_W'(INFO_LAST_PAIR);
  assign s1_crc_final = s1_pair_q == PAIR_W'(INFO_LAST_PAIR);
  assign verify_out_wr_valid = s1_valid_q && s1_info;
  assign verify_out_wr = '{
          slot: s1_out_slot_q,
          pair: s1_pair_q,
          cols_valid: {s1_pair_q < PAIR_W'(INFO_LAST_PAIR), 1'b1},
          data: s1_data_q
      };

  // crc of the information bytes
  logic crc_ok;

  ugr_verify_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (s1_valid_q && s1_info),
      .in_first    (s1_first_q),
      .in_final    (s1_crc_final),
      .in_zero_page(s1_zero_page_q),
      .in_data     (s1_data_q),
      .crc_ok      (crc_ok)
  );

  // s2: syndrome recheck
  logic        s2_valid_q;
  logic        s2_first_q;
  logic        s2_last_q;
  pair_valid_t s2_cols_valid_q;
  pair_data_t  s2_data_q;
  logic        syndrome_done;
  logic        syndrome_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else if (|{s1_valid_q, s1_first_q, s1_last_q, s2_valid_q, s2_first_q, s2_last_q}) begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_cols_valid_q <= s1_cols_valid_q;
      s2_data_q       <= s1_data_q;
    end
  end

  ugr_verify_syndrome u_syndrome (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (s2_valid_q),
      .in_first     (s2_first_q),
      .in_last      (s2_last_q),
      .in_cols_valid(s2_cols_valid_q),
      .in_data      (s2_data_q),
      .in_list      (code_verify_list),
      .done         (syndrome_done),
      .syndrome_ok  (syndrome_ok)
  );

  // verdict identity
  tag_t      verdict_tag_q;
  out_slot_t verdict_slot_q;
  logic      verdict_converged_q;
  logic      verdict_id_en;

  assign verdict_id_en = s1_valid_q && s1_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_tag_q       <= '0;
      verdict_slot_q      <= '0;
      verdict_converged_q <= 1'b0;
    end else if (verdict_id_en) begin
      verdict_tag_q       <= s1_tag_q;
      verdict_slot_q      <= s1_out_slot_q;
      verdict_converged_q <= s1_converged_q;
    end
  end

  // verdict queue, sized with the start credit so it never overflows
  logic                           pop;
  verdict_t                       verdict;
  logic     [VERDICT_COUNT_W-1:0] queue_count;

  assign pop = verify_seq_verdict_valid && seq_verify_verdict_ready;
  assign verdict = '{
          tag: verdict_tag_q,
          syndrome_ok: syndrome_ok,
          crc_ok: crc_ok,
          success: verdict_converged_q && syndrome_ok && crc_ok,
          out_slot: verdict_slot_q
      };

  ugr_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(VERDICTS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (syndrome_done),
      .push_data (verdict),
      .head_valid(verify_seq_verdict_valid),
      .head_data (verify_seq_verdict),
      .pop       (pop),
      .count     (queue_count)
  );

  // verdict credits
  logic outstanding_en;
  assign outstanding_en = start || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else if (outstanding_en) begin
      outstanding_q <= outstanding_q + VERDICT_COUNT_W'(start) - VERDICT_COUNT_W'(pop);
    end
  end

  ugr_verify_stats u_stats (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_verify_stat_valid (seq_verify_stat_valid),
      .seq_verify_stat       (seq_verify_stat),
      .regs_verify_stat_valid(regs_verify_stat_valid),
      .regs_verify_stat_req  (regs_verify_stat_req),
      .verify_regs_stat_rdata(verify_regs_stat_rdata)
  );

endmodule
