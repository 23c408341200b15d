module ugr_seq_read
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [NUM_CHANS-1:0] flush_now,
    input tag_vec_t      [ NUM_TAGS-1:0] elders,
    input tag_vec_t                      intake_abort_vec,
    input code_cfg_vec_t                 code_slot_cfg,
    input soft_cfg_vec_t                 regs_seq_soft_cfg,

    // job state
    input tag_vec_t                                     in_rd_want,
    input tag_vec_t                                     in_rd_out,
    input tag_vec_t    [NUM_CHANS-1:0]                  on_chan,
    input chan_t       [ NUM_TAGS-1:0]                  chan_q,
    input slot_t       [ NUM_TAGS-1:0]                  slot_q,
    input logic        [ NUM_TAGS-1:0][    PTYPE_W-1:0] ptype_q,
    input seq_esc_t    [ NUM_TAGS-1:0]                  esc_q,
    input logic        [ NUM_TAGS-1:0][      GEN_W-1:0] gen_q,
    input logic        [ NUM_TAGS-1:0][    STEPS_W-1:0] steps_q,
    input tag_vec_t                                     dec_bank_q,
    input tag_vec_t                                     timed_out_q,
    input seq_cancel_e [ NUM_TAGS-1:0]                  cancel_q,
    input tag_vec_t                                     read_allow,
    input tag_vec_t                                     observed_q,
    input logic        [ NUM_TAGS-1:0][SOFT_SLOT_W-1:0] soft_slot_q,

    // history and estimate offsets
    input logic     hist_wr_valid,
    input tag_t     hist_wr_tag,
    input offsets_t hist_wr_offsets,
    input logic     est_wr_valid,
    input tag_t     est_wr_tag,
    input offsets_t est_wr_offsets,

    // request fields written at admission
    input logic      admit_real,
    input tag_t      admit_tag,
    input seq_addr_t admit_addr,

    // retry table
    output logic          seq_regs_retry_valid,
    output retry_rd_req_t seq_regs_retry_req,
    input  offsets_t      regs_seq_retry_offsets,

    // events for the job state
    output tag_vec_t               grant_hit,
    output logic                   fire_valid,
    output tag_t                   fire_tag,
    output tag_vec_t               fire_hit,
    output tag_vec_t               kill_hit,
    output logic     [  GEN_W-1:0] fire_gen,
    output logic     [STEPS_W-1:0] fire_steps,
    output logic                   fire_bank,
    output offsets_t               fire_offsets,
    output tag_vec_t               accept_hit,
    output tag_vec_t               end_hit,
    output tag_vec_t               end_abort_hit,
    output tag_vec_t               end_abort,
    output tag_vec_t               end_ok,
    output tag_vec_t               cancel_queue_hit,
    output tag_vec_t               cancel_sent_hit,

    // sense buffer
    output logic                       seq_sbuf_read_valid,
    output sbuf_read_t                 seq_sbuf_read,
    input  logic       [NUM_CHANS-1:0] sbuf_seq_read_end_valid,
    input  read_end_t  [NUM_CHANS-1:0] sbuf_seq_read_end,
    input  logic       [NUM_CHANS-1:0] sbuf_seq_flush_done,
    input  tag_vec_t                   sbuf_seq_plane_ready,
    output logic       [NUM_CHANS-1:0] seq_regs_flush_done,
    output logic       [NUM_CHANS-1:0] seq_regs_chan_synced,

    // read ports
    output logic     [NUM_CHANS-1:0] rd_valid,
    input  logic     [NUM_CHANS-1:0] rd_ready,
    output rd_req_t  [NUM_CHANS-1:0] rd_data,
    output logic     [NUM_CHANS-1:0] rd_cancel_valid,
    input  logic     [NUM_CHANS-1:0] rd_cancel_ready,
    output read_id_t [NUM_CHANS-1:0] rd_cancel_id
);

  localparam int unsigned ISSUE_LAST = RETRY_RD_LATENCY;

  typedef struct packed {
    logic  valid;
    logic  kill;
    tag_t  tag;
    chan_t chan;
  } issue_t;

  // Arbitration, oldest job on a channel whose port is free. A job waits until its segment
  // map is filled, because a page landing before it would stall the sense port.
  logic     [NUM_CHANS-1:0] port_free;
  logic     [NUM_CHANS-1:0] synced;
  logic     [NUM_CHANS-1:0] issue_busy;
  logic     [NUM_CHANS-1:0] chan_open;
  tag_vec_t                 req_vec;
  logic                     pick_valid;
  tag_vec_t                 pick;
  tag_t                     pick_tag;
  chan_t                    pick_chan;

  assign chan_open = port_free & synced & ~issue_busy;

  // A cancel can wait at its port after its read has ended, and the generation repeats every
  // four reads, so a read that would carry the id of the cancel waiting on its channel is held
  // until that cancel is taken. The sequencer would otherwise end the new read with it.
  tag_vec_t cancel_wait;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      cancel_wait[t] = rd_cancel_valid[chan_q[t]] && rd_cancel_id[chan_q[t]].tag == TAG_W'(t) &&
          rd_cancel_id[chan_q[t]].gen == gen_q[t] + GEN_W'(1);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      req_vec[t] = in_rd_want[t] && read_allow[t] && !intake_abort_vec[t] &&
          !cancel_wait[t] && sbuf_seq_plane_ready[t] && chan_open[chan_q[t]];
    end
  end

  ugr_seq_pick u_pick (
      .req        (req_vec),
      .elders     (elders),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_tag  (pick_tag)
  );

  always_comb begin
    pick_chan = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      pick_chan |= pick[t] ? chan_q[t] : '0;
    end
  end

  assign grant_hit = pick;

  // issue pipeline, long enough to cover the retry table read
  issue_t     [ISSUE_LAST:0] issue_q;
  issue_t                    last;
  tag_t                      retry_tag;
  seq_stage_e                fire_stage;
  seq_addr_t                 fire_addr;
  offsets_t                  fire_hist;
  offsets_t                  fire_est;
  soft_cfg_t                 fire_soft;
  logic                      fire_strobe;
  rd_req_t                   fire_rd;
  logic                      kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q[0] <= '0;
    end else if (pick_valid || issue_q[0].valid) begin
      issue_q[0].valid <= pick_valid;
      issue_q[0].kill  <= flush_now[pick_chan];
      issue_q[0].tag   <= pick_tag;
      issue_q[0].chan  <= pick_chan;
    end
  end

  for (genvar s = 1; s <= ISSUE_LAST; s++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_q[s] <= '0;
      end else if (issue_q[s-1].valid || issue_q[s].valid) begin
        issue_q[s]      <= issue_q[s-1];
        issue_q[s].kill <= issue_q[s-1].kill || flush_now[issue_q[s-1].chan];
      end
    end
  end

  always_comb begin
    issue_busy = '0;
    for (int unsigned s = 0; s <= ISSUE_LAST; s++) begin
      issue_busy |= issue_q[s].valid ? NUM_CHANS'(1) << issue_q[s].chan : '0;
    end
  end

  assign retry_tag                = issue_q[0].tag;
  assign seq_regs_retry_valid     = issue_q[0].valid && esc_q[retry_tag].stage == STAGE_R;
  assign seq_regs_retry_req.slot  = slot_q[retry_tag];
  assign seq_regs_retry_req.ptype = ptype_q[retry_tag];
  assign seq_regs_retry_req.row   = esc_q[retry_tag].row;

  ugr_ram_1r1w #(
      .WIDTH($bits(seq_addr_t)),
      .DEPTH(NUM_TAGS)
  ) u_addr_ram (
      .clk    (clk),
      .rd_en  (issue_q[ISSUE_LAST-1].valid),
      .rd_addr(issue_q[ISSUE_LAST-1].tag),
      .rd_data(fire_addr),
      .wr_en  (admit_real),
      .wr_addr(admit_tag),
      .wr_data(admit_addr)
  );

  ugr_ram_1r1w #(
      .WIDTH($bits(offsets_t)),
      .DEPTH(NUM_TAGS)
  ) u_hist_ram (
      .clk    (clk),
      .rd_en  (issue_q[ISSUE_LAST-1].valid),
      .rd_addr(issue_q[ISSUE_LAST-1].tag),
      .rd_data(fire_hist),
      .wr_en  (hist_wr_valid),
      .wr_addr(hist_wr_tag),
      .wr_data(hist_wr_offsets)
  );

  ugr_ram_1r1w #(
      .WIDTH($bits(offsets_t)),
      .DEPTH(NUM_TAGS)
  ) u_est_ram (
      .clk    (clk),
      .rd_en  (issue_q[ISSUE_LAST-1].valid),
      .rd_addr(issue_q[ISSUE_LAST-1].tag),
      .rd_data(fire_est),
      .wr_en  (est_wr_valid),
      .wr_addr(est_wr_tag),
      .wr_data(est_wr_offsets)
  );

  // A read caught by a flush or an abort before it reached the port was never sent, so it goes
  // back to RD_WANT instead of failing. The abort is taken in the load cycle itself, because a
  // read loaded then is presented in the next.
  assign last        = issue_q[ISSUE_LAST];
  assign kill        = last.kill || flush_now[last.chan] || intake_abort_vec[last.tag];
  assign fire_valid  = last.valid && !kill;
  assign fire_tag    = last.tag;
  assign fire_hit    = tag_bit(fire_valid, fire_tag);
  assign kill_hit    = tag_bit(last.valid && kill, fire_tag);

  assign fire_stage  = esc_q[fire_tag].stage;
  assign fire_gen    = gen_q[fire_tag] + GEN_W'(1);
  assign fire_steps  = (fire_stage == STAGE_H) ? '0 : steps_q[fire_tag] + STEPS_W'(1);
  assign fire_bank   = !dec_bank_q[fire_tag];
  assign fire_soft   = regs_seq_soft_cfg[slot_q[fire_tag]][ptype_q[fire_tag]];
  assign fire_strobe = fire_stage == STAGE_S;

  // a job that never reached a decode before stage T has no estimate and reads at zero
  always_comb begin
    case (fire_stage)
      STAGE_H: fire_offsets = fire_hist;
      STAGE_R: fire_offsets = regs_seq_retry_offsets;
      default: fire_offsets = observed_q[fire_tag] ? fire_est : '0;
    endcase
  end

  always_comb begin
    fire_rd         = '0;
    fire_rd.cmd     = RD_READ;
    fire_rd.id.gen  = fire_gen;
    fire_rd.id.tag  = fire_tag;
    fire_rd.die     = fire_addr.die;
    fire_rd.plane   = fire_addr.plane;
    fire_rd.block   = fire_addr.block;
    fire_rd.page    = fire_addr.page;
    fire_rd.ptype   = ptype_q[fire_tag];
    fire_rd.offsets = fire_offsets;
    fire_rd.cols    = code_slot_cfg[slot_q[fire_tag]].cols;
    fire_rd.strobes = fire_strobe ? {fire_soft.pairs, 1'b0} : STROBE_W'(1);
    fire_rd.step    = fire_strobe ? fire_soft.step : '0;
  end

  // ugr_sbuf learns of the read when it is placed at the port, at most one per cycle
  always_comb begin
    seq_sbuf_read           = '0;
    seq_sbuf_read.id        = fire_rd.id;
    seq_sbuf_read.chan      = last.chan;
    seq_sbuf_read.strobes   = fire_rd.strobes;
    seq_sbuf_read.cols      = fire_rd.cols;
    seq_sbuf_read.to_soft   = fire_strobe;
    seq_sbuf_read.soft_slot = soft_slot_q[fire_tag];
  end

  assign seq_sbuf_read_valid = fire_valid;

  // channel ports
  logic     [NUM_CHANS-1:0] read_load_valid;
  logic     [NUM_CHANS-1:0] accept_valid;
  tag_t     [NUM_CHANS-1:0] accept_tag;
  logic     [NUM_CHANS-1:0] accept_flushed;
  logic     [NUM_CHANS-1:0] cancel_free;
  logic     [NUM_CHANS-1:0] cancel_load_valid;
  read_id_t [NUM_CHANS-1:0] cancel_load_id;
  logic     [NUM_CHANS-1:0] cancel_accept_valid;
  read_id_t [NUM_CHANS-1:0] cancel_accept_id;

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_port
    assign read_load_valid[c] = fire_valid && last.chan == CHAN_W'(c);

    ugr_seq_port u_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .flush_now          (flush_now[c]),
        .flush_marker       (sbuf_seq_flush_done[c]),
        .flush_done         (seq_regs_flush_done[c]),
        .synced             (synced[c]),
        .read_load_valid    (read_load_valid[c]),
        .read_load          (fire_rd),
        .port_free          (port_free[c]),
        .rd_valid           (rd_valid[c]),
        .rd_ready           (rd_ready[c]),
        .rd_data            (rd_data[c]),
        .read_accept_valid  (accept_valid[c]),
        .read_accept_tag    (accept_tag[c]),
        .read_accept_flushed(accept_flushed[c]),
        .cancel_load_valid  (cancel_load_valid[c]),
        .cancel_load_id     (cancel_load_id[c]),
        .cancel_free        (cancel_free[c]),
        .rd_cancel_valid    (rd_cancel_valid[c]),
        .rd_cancel_ready    (rd_cancel_ready[c]),
        .rd_cancel_id       (rd_cancel_id[c]),
        .cancel_accept_valid(cancel_accept_valid[c]),
        .cancel_accept_id   (cancel_accept_id[c])
    );
  end

  assign seq_regs_chan_synced = synced;

  // Accepted reads, read ends and flushes. A read taken from a port after a flush of its
  // channel ends at once and fails.
  tag_vec_t flushed_accept;
  tag_vec_t sbuf_end;
  tag_vec_t sbuf_end_ok;
  tag_vec_t sbuf_end_aborted;
  tag_vec_t flush_hit;
  tag_vec_t flush_port_hit;

  always_comb begin
    accept_hit       = '0;
    flushed_accept   = '0;
    sbuf_end         = '0;
    sbuf_end_ok      = '0;
    sbuf_end_aborted = '0;
    flush_port_hit   = '0;
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      accept_hit |= tag_bit(accept_valid[c] && !accept_flushed[c], accept_tag[c]);
      flushed_accept |= tag_bit(accept_valid[c] && accept_flushed[c], accept_tag[c]);
      flush_port_hit |= tag_bit(
          flush_now[c] && rd_valid[c] && rd_data[c].cmd == RD_READ, rd_data[c].id.tag
      );
      sbuf_end |= tag_bit(sbuf_seq_read_end_valid[c], sbuf_seq_read_end[c].tag);
      sbuf_end_ok |= tag_bit(
          sbuf_seq_read_end_valid[c] && sbuf_seq_read_end[c].result == READ_OK,
          sbuf_seq_read_end[c].tag
      );
      sbuf_end_aborted |= tag_bit(
          sbuf_seq_read_end_valid[c] && sbuf_seq_read_end[c].aborted, sbuf_seq_read_end[c].tag
      );
    end
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      flush_hit[t] = in_rd_out[t] && flush_now[chan_q[t]];
    end
  end

  // ends of reads that are not outstanding come too late and are ignored
  assign end_hit = (sbuf_end & in_rd_out) | flush_hit | flushed_accept;
  assign end_ok = sbuf_end_ok & in_rd_out & ~flush_hit;

  // a read held at the port takes its abort bit in the cycle of the flush and ends when taken
  assign end_abort_hit = (sbuf_end & in_rd_out) | flush_hit | flush_port_hit;

  // A failed end from the sense buffer carries the abort bit of its end beat, which was taken
  // several cycles before the end arrives here. Any other end takes the present bit.
  tag_vec_t sbuf_end_failed;

  assign sbuf_end_failed = sbuf_end & ~sbuf_end_ok & in_rd_out;
  assign end_abort = (sbuf_end_failed & sbuf_end_aborted) | (~sbuf_end_failed & intake_abort_vec);

  // cancels, one per channel and cycle
  tag_vec_t cancel_want;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      cancel_want[t] = in_rd_out[t] && (intake_abort_vec[t] || timed_out_q[t]) &&
          cancel_q[t] == CANCEL_NONE;
    end
  end

  always_comb begin
    cancel_queue_hit = '0;
    cancel_sent_hit  = '0;
    for (int unsigned c = 0; c < NUM_CHANS; c++) begin
      tag_vec_t cancel_pick;
      tag_t     cancel_tag;
      tag_t     sent_tag;
      cancel_pick           = first_set(cancel_want & on_chan[c]);
      cancel_tag            = tag_of(cancel_pick);
      cancel_load_valid[c]  = cancel_free[c] && cancel_pick != '0;
      cancel_load_id[c].gen = gen_q[cancel_tag];
      cancel_load_id[c].tag = cancel_tag;
      cancel_queue_hit |= cancel_load_valid[c] ? cancel_pick : '0;

      // A cancel taken after its read ended changes nothing, since no read of its id is granted
      // on its channel while it waits. A read of that id on another channel is not its read.
      sent_tag = cancel_accept_id[c].tag;
      cancel_sent_hit |= tag_bit(
          cancel_accept_valid[c] && in_rd_out[sent_tag] && chan_q[sent_tag] == CHAN_W'(c) &&
                                 cancel_q[sent_tag] == CANCEL_QUEUED &&
                                 gen_q[sent_tag] == cancel_accept_id[c].gen,
          sent_tag
      );
    end
  end

endmodule
