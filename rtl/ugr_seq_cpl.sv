module ugr_seq_cpl
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tag_vec_t [NUM_TAGS-1:0] elders,
    input tag_vec_t                intake_abort_vec,
    input epoch_t                  regs_epoch_active,

    // job state
    input tag_vec_t                                in_waiting,
    input tag_vec_t                                in_cpl_want,
    input cpl_status_e [NUM_TAGS-1:0]              status_q,
    input chan_t       [NUM_TAGS-1:0]              chan_q,
    input slot_t       [NUM_TAGS-1:0]              slot_q,
    input logic        [NUM_TAGS-1:0][PTYPE_W-1:0] ptype_q,
    input logic        [NUM_TAGS-1:0][STEPS_W-1:0] steps_q,
    input out_slot_t   [NUM_TAGS-1:0]              out_slot_q,
    input tag_vec_t                                admitted_q,
    input tag_vec_t                                issued_q,
    input tag_vec_t                                iss_bank_q,
    input tag_vec_t                                decoded_q,
    input tag_vec_t                                dec_bank_q,
    input tag_vec_t                                sense_error_q,
    input tag_vec_t                                slot_valid_q,
    input tag_vec_t                                write_data_q,

    // stripe state
    input tag_vec_t has_role,
    input tag_vec_t break_slot,
    input tag_vec_t stripe_error,
    input tag_vec_t assisted_q,
    input tag_vec_t rebuild_q,

    // report fields written along the way
    input logic                         admit_valid,
    input logic                         admit_real,
    input tag_t                         admit_tag,
    input logic           [  DIE_W-1:0] admit_die,
    input logic           [BLOCK_W-1:0] admit_block,
    input logic           [EPOCH_W-1:0] admit_epoch,
    input logic                         read_fire_valid,
    input tag_t                         read_fire_tag,
    input logic                         read_fire_bank,
    input offsets_t                     read_fire_offsets,
    input logic                         stats_valid,
    input tag_t                         stats_tag,
    input seq_dec_stats_t               stats,
    input logic                         calibrated_valid,
    input tag_t                         calibrated_tag,

    // events for the job state
    output tag_vec_t grant_hit,
    output tag_vec_t out_fire_hit,

    // completion commands and release of the sense buffer
    output logic     seq_out_cmd_valid,
    output out_cmd_t seq_out_cmd,
    input  logic     out_seq_cmd_ready,
    output logic     seq_sbuf_release_valid,
    output tag_t     seq_sbuf_release_tag,

    // stripe end events and errors
    output logic        seq_xor_end_valid,
    output stripe_end_t seq_xor_end,
    output logic        seq_regs_stripe_error,

    // history update and statistics
    output logic         seq_track_update_valid,
    input  logic         track_seq_update_ready,
    output hist_update_t seq_track_update,
    output logic         seq_verify_stat_valid,
    output stat_event_t  seq_verify_stat
);

  localparam int unsigned OFFSETS_W = NUM_LEVELS * OFFSET_W;
  localparam int unsigned OFFSET_BANKS = 2;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
  } key_t;

  typedef struct packed {
    tag_t               tag;
    cpl_status_e        status;
    chan_t              chan;
    slot_t              slot;
    logic [PTYPE_W-1:0] ptype;
    logic               admitted;
    logic [STEPS_W-1:0] steps;
    logic               sense_error;
    logic               slot_valid;
    logic               write_data;
    out_slot_t          out_slot;
    logic               offsets_valid;
    logic               stats_valid;
    logic               plane;
    logic               stripe_end;
    logic               break_slot;
    logic               stripe_error;
    logic               parity_assist;
    logic               calibrated;
  } ctx_t;

  tag_vec_t                       req_vec;
  logic                           pick_valid;
  tag_vec_t                       pick;
  tag_t                           pick_tag;
  logic                           idle;
  logic                           c1_valid_q;
  tag_t                           c1_tag_q;
  logic                           c1_abort_q;
  logic                           c1_aborted;
  logic                           c1_bank;
  ctx_t                           c1_ctx;
  logic                           c2_valid_q;
  ctx_t                           c2_ctx_q;
  logic           [  EPOCH_W-1:0] c2_epoch;
  logic           [OFFSETS_W-1:0] c2_offsets;
  key_t                           c2_key;
  key_t                           admit_key;
  logic                           c2_update;
  seq_dec_stats_t                 c2_stats;
  out_cmd_t                       c2_cmd;
  logic                           out_valid_q;
  out_cmd_t                       out_cmd_q;
  logic                           out_fire;
  logic                           release_valid_q;
  tag_t                           release_tag_q;
  logic           [    DIE_W-1:0] out_die_q;
  logic                           out_plane_q;
  logic                           out_end_q;
  logic                           out_break_q;
  logic                           update_valid_q;
  hist_update_t                   update_q;
  logic                           update_fire;
  logic                           stat_valid_q;
  stat_event_t                    stat_q;
  tag_vec_t                       calibrated_q;

  // a waiting job of an aborted channel completes at once
  assign req_vec = in_cpl_want | (in_waiting & intake_abort_vec);

  ugr_seq_pick u_pick (
      .req        (req_vec),
      .elders     (elders),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_tag  (pick_tag)
  );

  // one completion in flight is plenty at one job per codeword time
  assign idle      = !c1_valid_q && !c2_valid_q && !out_valid_q && !update_valid_q;
  assign grant_hit = idle ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_tag_q   <= '0;
      c1_abort_q <= 1'b0;
    end else if (c1_valid_q || (idle && pick_valid)) begin
      c1_valid_q <= idle && pick_valid;
      c1_tag_q   <= pick_tag;
      c1_abort_q <= |(pick & ~in_cpl_want);
    end
  end

  // An aborted job reports its last read issued, any other job the read of its last decode.
  assign c1_aborted = c1_abort_q || status_q[c1_tag_q] == CPL_ABORTED;
  assign c1_bank    = c1_aborted ? iss_bank_q[c1_tag_q] : dec_bank_q[c1_tag_q];

  always_comb begin
    c1_ctx.tag           = c1_tag_q;
    c1_ctx.status        = c1_aborted ? CPL_ABORTED : status_q[c1_tag_q];
    c1_ctx.chan          = chan_q[c1_tag_q];
    c1_ctx.slot          = slot_q[c1_tag_q];
    c1_ctx.ptype         = ptype_q[c1_tag_q];
    c1_ctx.admitted      = admitted_q[c1_tag_q];
    c1_ctx.steps         = steps_q[c1_tag_q];
    c1_ctx.sense_error   = sense_error_q[c1_tag_q];
    c1_ctx.slot_valid    = slot_valid_q[c1_tag_q];
    c1_ctx.write_data    = write_data_q[c1_tag_q];
    c1_ctx.out_slot      = out_slot_q[c1_tag_q];
    c1_ctx.offsets_valid = c1_aborted ? issued_q[c1_tag_q] : decoded_q[c1_tag_q];
    c1_ctx.stats_valid   = !c1_aborted && decoded_q[c1_tag_q];
    c1_ctx.plane         = !rebuild_q[c1_tag_q];
    c1_ctx.stripe_end    = has_role[c1_tag_q];
    c1_ctx.break_slot    = !c1_aborted && break_slot[c1_tag_q];
    c1_ctx.stripe_error  = !c1_aborted && stripe_error[c1_tag_q];
    c1_ctx.parity_assist = assisted_q[c1_tag_q];
    c1_ctx.calibrated    = calibrated_q[c1_tag_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
      c2_ctx_q   <= '0;
    end else if (c1_valid_q || c2_valid_q) begin
      c2_valid_q <= c1_valid_q;
      c2_ctx_q   <= c1_ctx;
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(EPOCH_W),
      .DEPTH(NUM_TAGS)
  ) u_epoch_ram (
      .clk    (clk),
      .rd_en  (c1_valid_q),
      .rd_addr(c1_tag_q),
      .rd_data(c2_epoch),
      .wr_en  (admit_real),
      .wr_addr(admit_tag),
      .wr_data(admit_epoch)
  );

  // Two offset entries per job keep the read of the last decode apart from later reads that
  // failed, since each is reported in a different case.
  ugr_ram_1r1w #(
      .WIDTH(OFFSETS_W),
      .DEPTH(NUM_TAGS * OFFSET_BANKS)
  ) u_offsets_ram (
      .clk    (clk),
      .rd_en  (c1_valid_q),
      .rd_addr({c1_tag_q, c1_bank}),
      .rd_data(c2_offsets),
      .wr_en  (read_fire_valid),
      .wr_addr({read_fire_tag, read_fire_bank}),
      .wr_data(read_fire_offsets)
  );

  ugr_ram_1r1w #(
      .WIDTH($bits(seq_dec_stats_t)),
      .DEPTH(NUM_TAGS)
  ) u_stats_ram (
      .clk    (clk),
      .rd_en  (c1_valid_q),
      .rd_addr(c1_tag_q),
      .rd_data(c2_stats),
      .wr_en  (stats_valid),
      .wr_addr(stats_tag),
      .wr_data(stats)
  );

  assign admit_key.die   = admit_die;
  assign admit_key.block = admit_block;

  // a job aborted before admission still counts in the statistics of its die
  ugr_ram_1r1w #(
      .WIDTH($bits(key_t)),
      .DEPTH(NUM_TAGS)
  ) u_key_ram (
      .clk    (clk),
      .rd_en  (c1_valid_q),
      .rd_addr(c1_tag_q),
      .rd_data(c2_key),
      .wr_en  (admit_valid),
      .wr_addr(admit_tag),
      .wr_data(admit_key)
  );

  // calibrated flag, raised by ugr_cal while the verdict is in stage v1
  tag_vec_t admit_hit;
  tag_vec_t calibrated_hit;

  assign admit_hit      = tag_bit(admit_valid, admit_tag);
  assign calibrated_hit = tag_bit(calibrated_valid, calibrated_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calibrated_q <= '0;
    end else if (admit_valid || calibrated_valid) begin
      calibrated_q <= (calibrated_q & ~admit_hit) | calibrated_hit;
    end
  end

  // a job that was never admitted reports the epoch active now
  always_comb begin
    c2_cmd                         = '0;
    c2_cmd.cpl.tag                 = c2_ctx_q.tag;
    c2_cmd.cpl.status              = c2_ctx_q.status;
    c2_cmd.cpl.corrected_bits      = c2_ctx_q.stats_valid ? c2_stats.corrected_bits : '0;
    c2_cmd.cpl.iterations          = c2_ctx_q.stats_valid ? c2_stats.iterations : '0;
    c2_cmd.cpl.steps               = c2_ctx_q.steps;
    c2_cmd.cpl.final_offsets       = c2_ctx_q.offsets_valid ? offsets_t'(c2_offsets) : '0;
    c2_cmd.cpl.epoch               = c2_ctx_q.admitted ? c2_epoch : regs_epoch_active.number;
    c2_cmd.cpl.flags.sense_error   = c2_ctx_q.sense_error;
    c2_cmd.cpl.flags.stripe_error  = c2_ctx_q.stripe_error;
    c2_cmd.cpl.flags.parity_assist = c2_ctx_q.parity_assist;
    c2_cmd.cpl.flags.calibrated    = c2_ctx_q.calibrated;
    c2_cmd.chan                    = c2_ctx_q.chan;
    c2_cmd.epoch_slot              = c2_ctx_q.slot;
    c2_cmd.admitted                = c2_ctx_q.admitted;
    c2_cmd.slot_valid              = c2_ctx_q.slot_valid;
    c2_cmd.write_data              = c2_ctx_q.write_data;
    c2_cmd.out_slot                = c2_ctx_q.out_slot;
  end

  assign out_fire     = out_valid_q && out_seq_cmd_ready;
  assign out_fire_hit = tag_bit(out_fire, out_cmd_q.cpl.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_cmd_q   <= '0;
      out_die_q   <= '0;
      out_plane_q <= 1'b0;
      out_end_q   <= 1'b0;
      out_break_q <= 1'b0;
    end else if (c2_valid_q || out_fire) begin
      out_valid_q <= c2_valid_q;
      out_cmd_q   <= c2_cmd;
      out_die_q   <= c2_key.die;
      out_plane_q <= c2_ctx_q.plane;
      out_end_q   <= c2_ctx_q.stripe_end;
      out_break_q <= c2_ctx_q.break_slot;
    end
  end

  assign seq_out_cmd_valid      = out_valid_q;
  assign seq_out_cmd            = out_cmd_q;

  // stripe end and error, in the cycle of the handshake
  assign seq_xor_end_valid      = out_fire && out_end_q;
  assign seq_xor_end.tag        = out_cmd_q.cpl.tag;
  assign seq_xor_end.break_slot = out_break_q;
  assign seq_regs_stripe_error  = out_fire && out_cmd_q.cpl.flags.stripe_error;

  // the segments go back once the completion has been handed over, except for a rebuild, which
  // reserved none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_tag_q   <= '0;
    end else if (out_fire || release_valid_q) begin
      release_valid_q <= out_fire && out_cmd_q.admitted && out_plane_q;
      release_tag_q   <= out_cmd_q.cpl.tag;
    end
  end

  assign seq_sbuf_release_valid = release_valid_q;
  assign seq_sbuf_release_tag = release_tag_q;

  // the history learns the offsets of every RETRY and SOFT verdict
  assign c2_update = c2_valid_q && c2_ctx_q.admitted &&
      (c2_ctx_q.status == CPL_RETRY || c2_ctx_q.status == CPL_SOFT);
  assign update_fire = update_valid_q && track_seq_update_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_q       <= '0;
    end else if (c2_update || update_fire) begin
      update_valid_q   <= c2_update;
      update_q.die     <= c2_key.die;
      update_q.block   <= c2_key.block;
      update_q.ptype   <= c2_ctx_q.ptype;
      update_q.offsets <= offsets_t'(c2_offsets);
    end
  end

  assign seq_track_update_valid = update_valid_q;
  assign seq_track_update       = update_q;

  // statistics of every completion command, a cycle after its handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= 1'b0;
      stat_q       <= '0;
    end else if (out_fire || stat_valid_q) begin
      stat_valid_q          <= out_fire;
      stat_q.die            <= out_die_q;
      stat_q.status         <= out_cmd_q.cpl.status;
      stat_q.corrected_bits <= out_cmd_q.cpl.corrected_bits;
      stat_q.iterations     <= out_cmd_q.cpl.iterations;
    end
  end

  assign seq_verify_stat_valid = stat_valid_q;
  assign seq_verify_stat       = stat_q;

  // a job aborted before admission reports the epoch number alone
  logic unused_epoch_slot;
  assign unused_epoch_slot = ^regs_epoch_active.slot;

endmodule
