module ugr_xor
  import ugr_pkg::*;
  import ugr_xor_pkg::*;
#(
    parameter int unsigned COLS = COLS_MAX
) (
    input logic clk,
    input logic rst_n,

    // slot view
    output stripe_status_vec_t xor_slot_status,
    output tag_vec_t           xor_seq_bound,

    // open and close
    input logic                       regs_xor_open_valid,
    input stripe_open_t               regs_xor_open,
    input logic         [STRIPES-1:0] regs_xor_close,

    // binds and completions
    input logic         intake_xor_bind_valid,
    input stripe_bind_t intake_xor_bind,
    input logic         seq_xor_end_valid,
    input stripe_end_t  seq_xor_end,

    // member drains and verdicts
    input  code_cfg_vec_t code_slot_cfg,
    input  logic          verify_xor_pair_valid,
    input  dec_pair_t     verify_xor_pair,
    output logic          xor_seq_check_valid,
    output stripe_check_t xor_seq_check,
    input  logic          verify_seq_verdict_valid,
    input  verdict_t      verify_seq_verdict,
    input  logic          seq_verify_verdict_ready,

    // exact rebuild
    input  logic         seq_xor_rebuild_valid,
    input  rebuild_req_t seq_xor_rebuild,
    output logic         xor_seq_rebuild_ready,
    output logic         xor_verify_dec_valid,
    output dec_pair_t    xor_verify_dec,
    input  logic         verify_xor_dec_ready,

    // assisted reads
    input  logic        llr_xor_rd_valid,
    input  xor_rd_req_t llr_xor_rd_req,
    output line_t       xor_llr_rd_data
);

  localparam int unsigned EVEN_DEPTH = (COLS + 1) / 2;
  localparam int unsigned ODD_DEPTH = COLS / 2;
  localparam int unsigned EVEN_ADDR_W = $clog2(EVEN_DEPTH);
  localparam int unsigned ODD_ADDR_W = $clog2(ODD_DEPTH);

  if (XOR_RD_LATENCY != 2) begin : g_bad_latency
    $error(
        "ugr_xor returns assisted reads after two cycles, XOR_RD_LATENCY is %0d", XOR_RD_LATENCY
    );
  end

  xor_slot_t    [ STRIPES-1:0] slot_q;
  xor_slot_t    [ STRIPES-1:0] slot_d;
  logic         [ STRIPES-1:0] slot_en;
  xor_job_t     [NUM_TAGS-1:0] job_q;
  xor_job_t     [NUM_TAGS-1:0] job_d;
  logic         [NUM_TAGS-1:0] job_en;

  // member check at pair 0, in the cycle of the transfer
  tag_t                        member_tag;
  stripe_slot_t                member_index;
  logic         [   COL_W-1:0] member_cols;
  logic                        member_first_pair;
  logic                        member_fits;
  logic                        member_cols_match;
  logic                        check_accept;
  logic                        check_break;

  assign member_tag = verify_xor_pair.tag;
  assign member_index = job_q[member_tag].slot;
  assign member_cols = code_slot_cfg[verify_xor_pair.slot].cols;
  assign member_first_pair = verify_xor_pair_valid && verify_xor_pair.stripe.member &&
      (verify_xor_pair.pair == '0);

  assign member_fits = job_q[member_tag].bound &&
      (job_q[member_tag].role inside {ROLE_MEMBER, ROLE_PARITY}) &&
      (slot_q[member_index].state == STRIPE_OPEN) &&
      (slot_q[member_index].reserved < slot_q[member_index].expected) &&
      !slot_q[member_index].dies[job_q[member_tag].die];
  assign member_cols_match = !slot_q[member_index].written ||
      (slot_q[member_index].cols == member_cols);
  assign check_accept = member_first_pair && member_fits && member_cols_match;
  assign check_break = member_first_pair && member_fits && !member_cols_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xor_seq_check_valid <= 1'b0;
    end else if (xor_seq_check_valid || member_first_pair) begin
      xor_seq_check_valid <= member_first_pair;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xor_seq_check <= '0;
    end else if (member_first_pair) begin
      xor_seq_check.tag <= member_tag;
      xor_seq_check.stripe_error <= !check_accept;
    end
  end

  // drain being accumulated
  logic         drain_active_q;
  stripe_slot_t drain_slot_q;
  logic         drain_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_slot_q   <= '0;
      drain_first_q  <= 1'b0;
    end else if (member_first_pair) begin
      drain_active_q <= check_accept && !verify_xor_pair.last;
      drain_slot_q   <= member_index;
      drain_first_q  <= !slot_q[member_index].written;
    end else if (verify_xor_pair_valid && verify_xor_pair.last) begin
      drain_active_q <= 1'b0;
    end
  end

  // Later pairs of an accepted member are dropped once its slot leaves open. Only pairs taken
  // while the slot is open are written, which keeps them apart from rebuild and assisted reads.
  logic         acc_valid;
  stripe_slot_t acc_slot;
  logic         acc_first;

  assign acc_slot = member_first_pair ? member_index : drain_slot_q;
  assign acc_first = member_first_pair ? !slot_q[member_index].written : drain_first_q;
  assign acc_valid = member_first_pair ? check_accept :
      (verify_xor_pair_valid && verify_xor_pair.stripe.member && drain_active_q &&
       (slot_q[drain_slot_q].state == STRIPE_OPEN));

  // accumulator read, stage 1
  logic         acc_valid_s1;
  stripe_slot_t acc_slot_s1;
  logic         acc_first_s1;
  pair_t        acc_pair_s1;
  pair_valid_t  acc_cols_valid_s1;
  pair_data_t   acc_data_s1;
  logic         acc_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
    end else if (acc_valid_s1 || acc_valid) begin
      acc_valid_s1 <= acc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_slot_s1       <= '0;
      acc_first_s1      <= 1'b0;
      acc_pair_s1       <= '0;
      acc_cols_valid_s1 <= '0;
    end else if (acc_valid) begin
      acc_slot_s1       <= acc_slot;
      acc_first_s1      <= acc_first;
      acc_pair_s1       <= verify_xor_pair.pair;
      acc_cols_valid_s1 <= verify_xor_pair.cols_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      acc_data_s1 <= verify_xor_pair.data;
    end
  end

  assign acc_read = acc_valid_s1 && !acc_first_s1;

  // write back, stage 2
  logic         wr_valid_s2;
  stripe_slot_t wr_slot_s2;
  logic         wr_first_s2;
  pair_t        wr_pair_s2;
  pair_valid_t  wr_cols_valid_s2;
  pair_data_t   wr_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s2 <= 1'b0;
    end else if (wr_valid_s2 || acc_valid_s1) begin
      wr_valid_s2 <= acc_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_s2       <= '0;
      wr_first_s2      <= 1'b0;
      wr_pair_s2       <= '0;
      wr_cols_valid_s2 <= '0;
    end else if (acc_valid_s1) begin
      wr_slot_s2       <= acc_slot_s1;
      wr_first_s2      <= acc_first_s1;
      wr_pair_s2       <= acc_pair_s1;
      wr_cols_valid_s2 <= acc_cols_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s1) begin
      wr_data_s2 <= acc_data_s1;
    end
  end

  // verdicts
  logic         verdict_take;
  logic         count_valid;
  logic         count_failed;
  stripe_slot_t count_slot;

  assign verdict_take = verify_seq_verdict_valid && seq_verify_verdict_ready;
  assign count_valid = verdict_take && job_q[verify_seq_verdict.tag].bound &&
      job_q[verify_seq_verdict.tag].accepted;
  assign count_slot = job_q[verify_seq_verdict.tag].slot;
  assign count_failed = !verify_seq_verdict.success;

  // completions
  logic         end_valid;
  stripe_slot_t end_slot;

  assign end_valid = seq_xor_end_valid && job_q[seq_xor_end.tag].bound;
  assign end_slot  = job_q[seq_xor_end.tag].slot;

  // slot updates
  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      logic bind_hit;
      logic end_hit;
      logic check_hit;
      logic break_hit;
      logic count_hit;
      logic open_hit;
      logic target_end;

      bind_hit = intake_xor_bind_valid && (intake_xor_bind.slot == STRIPE_W'(s));
      end_hit = end_valid && (end_slot == STRIPE_W'(s));
      check_hit = member_first_pair && member_fits && (member_index == STRIPE_W'(s));
      break_hit = check_break && (member_index == STRIPE_W'(s));
      count_hit = count_valid && (count_slot == STRIPE_W'(s));
      open_hit = regs_xor_open_valid && (regs_xor_open.slot == STRIPE_W'(s));
      target_end = end_hit && slot_q[s].target && (slot_q[s].target_tag == seq_xor_end.tag);

      slot_d[s] = slot_q[s];
      slot_en[s] = bind_hit || end_hit || check_hit || count_hit || open_hit || regs_xor_close[s];

      // live count and target
      if (bind_hit) begin
        slot_d[s].live = slot_d[s].live + 1'b1;
        if (intake_xor_bind.role == ROLE_TARGET) begin
          slot_d[s].target = 1'b1;
          slot_d[s].target_tag = intake_xor_bind.tag;
        end
      end
      if (end_hit) begin
        slot_d[s].live = slot_d[s].live - 1'b1;
      end

      // reservation at the check
      if (check_hit && member_cols_match) begin
        slot_d[s].reserved = slot_q[s].reserved + 1'b1;
        slot_d[s].dies[job_q[member_tag].die] = 1'b1;
        if (!slot_q[s].written) begin
          slot_d[s].written = 1'b1;
          slot_d[s].cols = member_cols;
        end
      end

      // counts at the verdict
      if (count_hit) begin
        slot_d[s].accumulated = slot_q[s].accumulated + 1'b1;
        if (count_failed) begin
          slot_d[s].failed = slot_q[s].failed + 1'b1;
        end
      end

      // state
      if (regs_xor_close[s] || target_end) begin
        slot_d[s].state = STRIPE_FREE;
      end else if (slot_q[s].state == STRIPE_OPEN) begin
        if (break_hit || (end_hit && seq_xor_end.break_slot)) begin
          slot_d[s].state = STRIPE_BROKEN;
        end else if (count_hit && (slot_d[s].accumulated == slot_q[s].expected)) begin
          slot_d[s].state  = STRIPE_READY;
          slot_d[s].sealed = 1'b1;
        end
      end

      // new opening
      if (open_hit) begin
        slot_d[s].state = STRIPE_OPEN;
        slot_d[s].generation = slot_q[s].generation + 1'b1;
        slot_d[s].expected = regs_xor_open.expected;
        slot_d[s].reserved = '0;
        slot_d[s].accumulated = '0;
        slot_d[s].failed = '0;
        slot_d[s].dies = '0;
        slot_d[s].written = 1'b0;
        slot_d[s].cols = '0;
        slot_d[s].target = 1'b0;
        slot_d[s].target_tag = '0;
        slot_d[s].sealed = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int s = 0; s < STRIPES; s++) begin
        if (slot_en[s]) begin
          slot_q[s] <= slot_d[s];
        end
      end
    end
  end

  // job table
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic bind_hit;
      logic end_hit;
      logic check_hit;
      logic count_hit;

      bind_hit  = intake_xor_bind_valid && (intake_xor_bind.tag == TAG_W'(t));
      end_hit   = end_valid && (seq_xor_end.tag == TAG_W'(t));
      check_hit = check_accept && (member_tag == TAG_W'(t));
      count_hit = count_valid && (verify_seq_verdict.tag == TAG_W'(t));

      job_d[t]  = job_q[t];
      job_en[t] = bind_hit || end_hit || check_hit || count_hit;
      if (bind_hit) begin
        job_d[t].bound = 1'b1;
        job_d[t].role = intake_xor_bind.role;
        job_d[t].slot = intake_xor_bind.slot;
        job_d[t].die = intake_xor_bind.die;
        job_d[t].accepted = 1'b0;
      end else if (end_hit) begin
        job_d[t].bound = 1'b0;
        job_d[t].accepted = 1'b0;
      end else if (check_hit) begin
        job_d[t].accepted = 1'b1;
      end else if (count_hit) begin
        job_d[t].accepted = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (job_en[t]) begin
          job_q[t] <= job_d[t];
        end
      end
    end
  end

  // slot view
  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      xor_slot_status[s].state = slot_q[s].state;
      xor_slot_status[s].target = slot_q[s].target;
      xor_slot_status[s].binding = intake_xor_bind_valid && (intake_xor_bind.slot == STRIPE_W'(s));
      xor_slot_status[s].generation = slot_q[s].generation;
      xor_slot_status[s].expected = slot_q[s].expected;
      xor_slot_status[s].accumulated = slot_q[s].accumulated;
      xor_slot_status[s].failed = slot_q[s].failed;
      xor_slot_status[s].cols = slot_q[s].cols;
      xor_slot_status[s].live = slot_q[s].live;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      xor_seq_bound[t] = job_q[t].bound;
    end
  end

  // Fields of the ports that ugr_xor does not need: the drain age and parity flag, and the output
  // slot of a verdict.
  logic unused;
  assign unused = ^{verify_xor_pair.age, verify_xor_pair.stripe.crc_zero_page,
                    verify_seq_verdict.out_slot};

  // exact rebuild
  logic                                  rebuild_rd_en;
  stripe_slot_t                          rebuild_rd_slot;
  pair_t                                 rebuild_rd_pair;
  logic                                  rebuild_rd_odd;
  pair_data_t   [STRIPES-1:0]            ram_rd_data;
  logic         [STRIPES-1:0]            slot_sealed;
  logic         [STRIPES-1:0][COL_W-1:0] slot_cols;

  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      slot_sealed[s] = slot_q[s].sealed;
      slot_cols[s]   = slot_q[s].cols;
    end
  end

  ugr_xor_rebuild u_rebuild (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_xor_rebuild_valid(seq_xor_rebuild_valid),
      .seq_xor_rebuild      (seq_xor_rebuild),
      .xor_seq_rebuild_ready(xor_seq_rebuild_ready),
      .slot_sealed          (slot_sealed),
      .slot_cols            (slot_cols),
      .rebuild_rd_en        (rebuild_rd_en),
      .rebuild_rd_slot      (rebuild_rd_slot),
      .rebuild_rd_pair      (rebuild_rd_pair),
      .rebuild_rd_odd       (rebuild_rd_odd),
      .ram_rebuild_data     (ram_rd_data),
      .xor_verify_dec_valid (xor_verify_dec_valid),
      .xor_verify_dec       (xor_verify_dec),
      .verify_xor_dec_ready (verify_xor_dec_ready)
  );

  // assisted reads
  logic         assist_valid_s1;
  stripe_slot_t assist_slot_s1;
  logic         assist_odd_s1;
  pair_t        assist_pair;

  assign assist_pair = pair_t'(llr_xor_rd_req.col >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assist_valid_s1 <= 1'b0;
    end else if (assist_valid_s1 || llr_xor_rd_valid) begin
      assist_valid_s1 <= llr_xor_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assist_slot_s1 <= '0;
      assist_odd_s1  <= 1'b0;
    end else if (llr_xor_rd_valid) begin
      assist_slot_s1 <= llr_xor_rd_req.slot;
      assist_odd_s1  <= llr_xor_rd_req.col[0];
    end
  end

  always_ff @(posedge clk) begin
    if (assist_valid_s1) begin
      xor_llr_rd_data <= ram_rd_data[assist_slot_s1][assist_odd_s1];
    end
  end

  // accumulator RAMs, even and odd columns of each slot
  logic [STRIPES-1:0] acc_rd_even;
  logic [STRIPES-1:0] acc_rd_odd;
  logic [STRIPES-1:0] rebuild_rd_even;
  logic [STRIPES-1:0] rebuild_rd_odd_slot;
  logic [STRIPES-1:0] assist_rd_even;
  logic [STRIPES-1:0] assist_rd_odd;
  logic [STRIPES-1:0] acc_wr_even;
  logic [STRIPES-1:0] acc_wr_odd;

  for (genvar s = 0; s < STRIPES; s++) begin : g_slot
    logic                    even_rd_en;
    logic  [EVEN_ADDR_W-1:0] even_rd_addr;
    line_t                   even_wr_data;
    logic                    odd_rd_en;
    logic  [ ODD_ADDR_W-1:0] odd_rd_addr;
    line_t                   odd_wr_data;

    assign acc_rd_even[s] = acc_read && (acc_slot_s1 == STRIPE_W'(s)) && acc_cols_valid_s1[0];
    assign acc_rd_odd[s] = acc_read && (acc_slot_s1 == STRIPE_W'(s)) && acc_cols_valid_s1[1];
    assign rebuild_rd_even[s] = rebuild_rd_en && (rebuild_rd_slot == STRIPE_W'(s));
    assign rebuild_rd_odd_slot[s] = rebuild_rd_even[s] && rebuild_rd_odd;
    assign assist_rd_even[s] = llr_xor_rd_valid && (llr_xor_rd_req.slot == STRIPE_W'(s)) &&
        !llr_xor_rd_req.col[0];
    assign assist_rd_odd[s] = llr_xor_rd_valid && (llr_xor_rd_req.slot == STRIPE_W'(s)) &&
        llr_xor_rd_req.col[0];
    assign acc_wr_even[s] = wr_valid_s2 && (wr_slot_s2 == STRIPE_W'(s)) && wr_cols_valid_s2[0];
    assign acc_wr_odd[s] = wr_valid_s2 && (wr_slot_s2 == STRIPE_W'(s)) && wr_cols_valid_s2[1];

    // the three readers of a slot never meet, so the address is picked by priority
    assign even_rd_en = acc_rd_even[s] || rebuild_rd_even[s] || assist_rd_even[s];
    assign odd_rd_en = acc_rd_odd[s] || rebuild_rd_odd_slot[s] || assist_rd_odd[s];

    always_comb begin
      if (acc_rd_even[s] || acc_rd_odd[s]) begin
        even_rd_addr = EVEN_ADDR_W'(acc_pair_s1);
        odd_rd_addr  = ODD_ADDR_W'(acc_pair_s1);
      end else if (rebuild_rd_even[s]) begin
        even_rd_addr = EVEN_ADDR_W'(rebuild_rd_pair);
        odd_rd_addr  = ODD_ADDR_W'(rebuild_rd_pair);
      end else begin
        even_rd_addr = EVEN_ADDR_W'(assist_pair);
        odd_rd_addr  = ODD_ADDR_W'(assist_pair);
      end
    end

    assign even_wr_data = wr_first_s2 ? wr_data_s2[0] : (ram_rd_data[s][0] ^ wr_data_s2[0]);
    assign odd_wr_data  = wr_first_s2 ? wr_data_s2[1] : (ram_rd_data[s][1] ^ wr_data_s2[1]);

    ugr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(EVEN_DEPTH)
    ) u_even (
        .clk    (clk),
        .rd_en  (even_rd_en),
        .rd_addr(even_rd_addr),
        .rd_data(ram_rd_data[s][0]),
        .wr_en  (acc_wr_even[s]),
        .wr_addr(EVEN_ADDR_W'(wr_pair_s2)),
        .wr_data(even_wr_data)
    );

    ugr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(ODD_DEPTH)
    ) u_odd (
        .clk    (clk),
        .rd_en  (odd_rd_en),
        .rd_addr(odd_rd_addr),
        .rd_data(ram_rd_data[s][1]),
        .wr_en  (acc_wr_odd[s]),
        .wr_addr(ODD_ADDR_W'(wr_pair_s2)),
        .wr_data(odd_wr_data)
    );
  end

endmodule
