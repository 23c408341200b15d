module ugr_intake_epoch_fv
  import ugr_pkg::*;
  import ugr_fv_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // request ports and channel commands
    input logic      [NUM_CHANS-1:0] req_valid,
    input req_t      [NUM_CHANS-1:0] req_data,
    input chan_cmd_t                 regs_intake_chan_cmd,

    // sense-buffer pool
    input logic [SEG_COUNT_W-1:0] sbuf_intake_free_segs,

    // completions: a live job leaves its slot, a finished job frees its tag
    input logic     live_dec_valid,
    input tag_t     live_dec_tag,
    input tag_vec_t out_intake_tag_free,

    // stripe slots are left free
    input stripe_status_vec_t xor_slot_status,

    // commit
    input logic                  apb_epoch_commit,
    input logic                  tables_epoch_copy_done,
    input logic                  compile_done,
    input code_err_e             compile_error,
    input logic      [COL_W-1:0] compile_cols
);

  localparam int unsigned SEG_ROUND = SEG_LINES - 1;
  localparam int unsigned SEG_SHIFT = $clog2(SEG_LINES);
  localparam int unsigned COLS_MIN = ROWS_MIN + INFO_COLS;
  localparam int unsigned ACCEPT_WAIT_MAX = NUM_CHANS;
  localparam int unsigned ADMIT_WAIT_BASE = 3;
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned GROUP_ALL = 0;
  localparam int unsigned GROUP_ORDER = 1;
  localparam int unsigned GROUP_PROGRESS = 2;
  localparam int unsigned GROUP_EPOCH = 3;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Two watched tags are kept by flops without reset or enable, so the solver picks any pair at
  // the start and it then stays fixed.
  tag_t first_tag;
  tag_t second_tag;

  always_ff @(posedge clk) begin
    first_tag  <= first_tag;
    second_tag <= second_tag;
  end

  // units under proof
  logic            [NUM_CHANS-1:0] req_ready;
  epoch_t                          regs_epoch_active;
  logic                            regs_epoch_valid;
  code_cfg_vec_t                   code_slot_cfg;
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
  logic                            out_regs_live_dec_valid;
  slot_t                           out_regs_live_dec_slot;
  logic                            code_regs_compile_done;
  code_err_e                       code_regs_compile_error;
  logic                            epoch_copying;
  logic                            epoch_swap;
  slot_t                           epoch_slot_draining;
  slot_t                           epoch_slot_staging;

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

  ugr_regs_epoch u_epoch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_epoch_commit        (apb_epoch_commit),
      .epoch_busy              (),
      .epoch_copying           (epoch_copying),
      .epoch_waiting           (),
      .epoch_error             (),
      .epoch_cause             (),
      .epoch_done_pulse        (),
      .epoch_error_pulse       (),
      .epoch_tables_copy_start (),
      .epoch_tables_copy_slot  (),
      .tables_epoch_copy_done  (tables_epoch_copy_done),
      .regs_code_compile_valid (),
      .regs_code_compile_slot  (),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .intake_regs_admit_valid (intake_regs_admit_valid),
      .intake_regs_admit_slot  (intake_regs_admit_slot),
      .out_regs_live_dec_valid (out_regs_live_dec_valid),
      .out_regs_live_dec_slot  (out_regs_live_dec_slot),
      .epoch_active            (regs_epoch_active),
      .epoch_valid             (regs_epoch_valid),
      .epoch_slot_draining     (epoch_slot_draining),
      .epoch_slot_staging      (epoch_slot_staging),
      .epoch_drain_number      (),
      .epoch_drain_live        (),
      .epoch_live              (),
      .epoch_swap              (epoch_swap),
      .apb_epoch_retired_number('0),
      .epoch_retired           ()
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

  assign out_regs_live_dec_valid = live_dec_valid;
  assign out_regs_live_dec_slot  = tag_slot[live_dec_tag];

  // compile results land in the staging slot together with the done pulse, as in ugr_code
  logic [NUM_SLOTS-1:0][COL_W-1:0] cols_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_regs_compile_done  <= 1'b0;
      code_regs_compile_error <= CODE_ERR_NONE;
      cols_q                  <= '0;
    end else begin
      code_regs_compile_done  <= compile_done;
      code_regs_compile_error <= compile_error;
      if (compile_done && (compile_error == CODE_ERR_NONE)) begin
        cols_q[epoch_slot_staging] <= compile_cols;
      end
    end
  end

  always_comb begin
    code_slot_cfg = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      code_slot_cfg[slot].cols = cols_q[slot];
    end
  end

  // segments of a plane for the active slot
  logic [PLANE_SEGS_W-1:0] plane_segs;
  logic [         COL_W:0] plane_cols;

  assign plane_cols = (COL_W + 1)'(cols_q[regs_epoch_active.slot]) + (COL_W + 1)'(SEG_ROUND);
  assign plane_segs = PLANE_SEGS_W'(plane_cols >> SEG_SHIFT);

  // environment
  logic [  NUM_CHANS-1:0] req_held_q;
  req_t [  NUM_CHANS-1:0] req_data_q;
  logic                   init_done_q;
  logic [SEG_COUNT_W-1:0] free_floor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held_q   <= '0;
      req_data_q   <= '0;
      init_done_q  <= 1'b0;
      free_floor_q <= '0;
    end else begin
      req_held_q <= req_valid & ~req_ready;
      req_data_q <= req_data;
      init_done_q <= top_init_done;
      free_floor_q <= sbuf_intake_free_segs -
          (intake_sbuf_reserve_valid ? SEG_COUNT_W'(intake_sbuf_reserve.segs) : '0);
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

      // initialization ends once
      if (init_done_q) assume (top_init_done);

      // one channel command register is written per cycle
      assume ($countones(
          {
            regs_intake_chan_cmd.enable != '0,
            regs_intake_chan_cmd.quiesce != '0,
            regs_intake_chan_cmd.abort_jobs != '0,
            regs_intake_chan_cmd.flush != '0
          }
      ) <= 1);

      // the free count shows a reservation in the next cycle and otherwise only grows
      assume (32'(sbuf_intake_free_segs) <= NUM_SEGS);
      assume (sbuf_intake_free_segs >= free_floor_q);

      // a completion is queued only for a live job, and a tag is freed only after its
      // completion has been queued
      if (live_dec_valid) assume (tag_state[live_dec_tag] == TAG_LIVE);
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (out_intake_tag_free[tag]) assume (tag_state[tag] == TAG_DONE);
      end

      // ugr_code compiles only during a commit, and the code has 16 to 20 block rows
      if (compile_done) begin
        assume (epoch_copying);
        assume ((32'(compile_cols) >= COLS_MIN) && (32'(compile_cols) <= COLS_MAX));
      end
    end
  end

  // Targets wait for their stripe slot, out of the acceptance order, so the order and progress
  // properties are about the other jobs.
  tag_vec_t target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
    end else if (accept && !accept_dup) begin
      target_q[accept_req.tag] <= accept_req.stripe.role == ROLE_TARGET;
    end
  end

  // tags by state
  tag_vec_t normal_waiting;
  tag_vec_t aborted_waiting;
  tag_vec_t live_in_draining;
  tag_vec_t live_in_staging;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_sets
    assign normal_waiting[tag] = (tag_state[tag] == TAG_WAITING) && !tag_abort[tag] &&
        !target_q[tag];
    assign aborted_waiting[tag] = (tag_state[tag] == TAG_WAITING) && tag_abort[tag];
    assign live_in_draining[tag] = (tag_state[tag] == TAG_LIVE) &&
        (tag_slot[tag] == epoch_slot_draining);
    assign live_in_staging[tag] = (tag_state[tag] == TAG_LIVE) &&
        (tag_slot[tag] == epoch_slot_staging);
  end

  // waiting times for the progress properties
  logic [NUM_CHANS-1:0][WAIT_W-1:0] accept_wait_q;
  logic [   WAIT_W-1:0]             admit_wait_q;
  logic [   WAIT_W-1:0]             admit_budget_q;
  logic                             admit_may_go;
  logic                             normal_admit;
  logic                             first_older_q;
  tag_t                             admit_tag;

  assign admit_tag = intake_seq_admit_job.req.tag;
  assign normal_admit = intake_seq_admit_valid && !intake_seq_admit_job.aborted &&
      !intake_seq_admit_job.stripe_refused;
  assign admit_may_go = (normal_waiting != '0) && regs_epoch_valid &&
      (regs_intake_chan_cmd == '0) && (sbuf_intake_free_segs >= SEG_COUNT_W'(plane_segs)) &&
      !normal_admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_wait_q  <= '0;
      admit_wait_q   <= '0;
      admit_budget_q <= '0;
      first_older_q  <= 1'b0;
    end else begin
      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (req_valid[chan] && !req_ready[chan] && enabled[chan] && top_init_done &&
            (regs_intake_chan_cmd == '0)) begin
          accept_wait_q[chan] <= accept_wait_q[chan] + WAIT_W'(1);
        end else begin
          accept_wait_q[chan] <= '0;
        end
      end

      if (admit_may_go) begin
        admit_wait_q <= admit_wait_q + WAIT_W'(1);
        if (admit_wait_q == '0) begin
          admit_budget_q <= WAIT_W'(ADMIT_WAIT_BASE) + WAIT_W'($countones(aborted_waiting));
        end
      end else begin
        admit_wait_q <= '0;
      end

      if (accept && !accept_dup && (accept_req.tag == second_tag)) begin
        first_older_q <= tag_state[first_tag] == TAG_WAITING;
      end else if ((tag_state[first_tag] != TAG_WAITING) ||
                   (tag_state[second_tag] != TAG_WAITING)) begin
        first_older_q <= 1'b0;
      end
    end
  end

  // admissions are numbered from zero after reset
  age_t next_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_age_q <= '0;
    end else if (intake_seq_admit_valid) begin
      next_age_q <= next_age_q + AGE_W'(1);
    end
  end

  logic checking;

  assign checking = rst_n;

  // Order, progress, and epochs with planes are checked in separate runs because the bounded
  // check of the groups together is several times slower than the three apart.
  if ((GROUP == GROUP_ALL) || (GROUP == GROUP_ORDER)) begin : g_order
    always_comb begin
      if (checking && normal_admit && !target_q[first_tag] && !target_q[second_tag]) begin
        ugr_intake_fv_order :
        assert (!((admit_tag == second_tag) && first_older_q &&
                  (tag_state[first_tag] == TAG_WAITING) && !tag_abort_past[first_tag]));
      end
    end
  end

  if ((GROUP == GROUP_ALL) || (GROUP == GROUP_PROGRESS)) begin : g_progress
    for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
      always_comb begin
        if (checking) begin
          ugr_intake_fv_accept_progress : assert (32'(accept_wait_q[chan]) < ACCEPT_WAIT_MAX);
        end
      end
    end

    always_comb begin
      if (checking) begin
        ugr_intake_fv_admit_progress :
        assert ((admit_wait_q == '0) || (admit_wait_q <= admit_budget_q));
        if (intake_seq_admit_valid) begin
          ugr_intake_fv_admit_age : assert (intake_seq_admit_job.age == next_age_q);
        end
      end
    end
  end

  if ((GROUP == GROUP_ALL) || (GROUP == GROUP_EPOCH)) begin : g_epoch
    always_comb begin
      if (checking) begin
        // a normal admission takes the epoch of the cycle it is counted live and reserves a
        // plane for that epoch, which the pool holds
        ugr_intake_fv_admit_live :
        assert ((intake_regs_admit_valid == normal_admit) &&
                (intake_sbuf_reserve_valid == (normal_admit && !intake_seq_admit_job.rebuild)));
        if (normal_admit) begin
          ugr_intake_fv_admit_epoch :
          assert (regs_epoch_valid && (intake_seq_admit_job.epoch == regs_epoch_active) &&
                  (intake_regs_admit_slot == regs_epoch_active.slot));
        end
        if (intake_sbuf_reserve_valid) begin
          ugr_intake_fv_reserve :
          assert ((intake_sbuf_reserve.tag == admit_tag) &&
                  (intake_sbuf_reserve.segs == plane_segs) &&
                  (sbuf_intake_free_segs >= SEG_COUNT_W'(intake_sbuf_reserve.segs)));
        end

        // live jobs never sit in a slot that is staged or retired
        ugr_intake_fv_staging_empty :
        assert ((live_in_staging == '0) &&
                !(intake_regs_admit_valid && (intake_regs_admit_slot == epoch_slot_staging)));
        if (epoch_swap) begin
          ugr_intake_fv_swap_retired :
          assert ((live_in_draining == '0) &&
                  !(intake_regs_admit_valid && (intake_regs_admit_slot == epoch_slot_draining)));
        end
      end
    end
  end

  // reachability of the cases that meet, each in the run whose properties it exercises
  if (GROUP == GROUP_ALL) begin : g_cover
    always_comb begin
      if (checking) begin
        ugr_intake_fv_cover_dup_of_live :
        cover (intake_regs_dup_tag && (tag_state[lookup_req.tag] == TAG_LIVE));
        ugr_intake_fv_cover_aborted :
        cover (intake_seq_admit_valid && intake_seq_admit_job.aborted);
        ugr_intake_fv_cover_reuse :
        cover (accept && !accept_dup && (accept_req.tag == first_tag) && (next_age_q > AGE_W'(1)));
        ugr_intake_fv_cover_older_first :
        cover (normal_admit && (admit_tag == first_tag) && first_older_q);
        ugr_intake_fv_cover_admit_wait : cover (admit_wait_q == WAIT_W'(2));
      end
    end
  end

  if (GROUP == GROUP_EPOCH) begin : g_cover_epoch
    always_comb begin
      if (checking) begin
        ugr_intake_fv_cover_swap_admit : cover (normal_admit && epoch_swap);
      end
    end
  end

endmodule
