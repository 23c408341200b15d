module ugr_regs_epoch_fv
  import ugr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    apb_epoch_commit,
    input logic                    tables_epoch_copy_done,
    input logic                    code_regs_compile_done,
    input code_err_e               code_regs_compile_error,
    input logic                    intake_regs_admit_valid,
    input slot_t                   intake_regs_admit_slot,
    input logic                    out_regs_live_dec_valid,
    input slot_t                   out_regs_live_dec_slot,
    input logic      [EPOCH_W-1:0] apb_epoch_retired_number
);

  localparam int unsigned SWAP_WAIT_MAX = 2;

  typedef logic [NUM_SLOTS-1:0][LIVE_W-1:0] live_vec_t;

  // outputs of the unit under proof
  logic                    epoch_busy;
  logic                    epoch_copying;
  logic                    epoch_waiting;
  logic                    epoch_error;
  code_err_e               epoch_cause;
  logic                    epoch_done_pulse;
  logic                    epoch_error_pulse;
  logic                    epoch_tables_copy_start;
  slot_t                   epoch_tables_copy_slot;
  logic                    regs_code_compile_valid;
  slot_t                   regs_code_compile_slot;
  epoch_t                  epoch_active;
  logic                    epoch_valid;
  slot_t                   epoch_slot_draining;
  slot_t                   epoch_slot_staging;
  logic      [EPOCH_W-1:0] epoch_drain_number;
  logic      [ LIVE_W-1:0] epoch_drain_live;
  live_vec_t               epoch_live;
  logic                    epoch_swap;
  logic                    epoch_retired;

  ugr_regs_epoch u_epoch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_epoch_commit        (apb_epoch_commit),
      .epoch_busy              (epoch_busy),
      .epoch_copying           (epoch_copying),
      .epoch_waiting           (epoch_waiting),
      .epoch_error             (epoch_error),
      .epoch_cause             (epoch_cause),
      .epoch_done_pulse        (epoch_done_pulse),
      .epoch_error_pulse       (epoch_error_pulse),
      .epoch_tables_copy_start (epoch_tables_copy_start),
      .epoch_tables_copy_slot  (epoch_tables_copy_slot),
      .tables_epoch_copy_done  (tables_epoch_copy_done),
      .regs_code_compile_valid (regs_code_compile_valid),
      .regs_code_compile_slot  (regs_code_compile_slot),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .intake_regs_admit_valid (intake_regs_admit_valid),
      .intake_regs_admit_slot  (intake_regs_admit_slot),
      .out_regs_live_dec_valid (out_regs_live_dec_valid),
      .out_regs_live_dec_slot  (out_regs_live_dec_slot),
      .epoch_active            (epoch_active),
      .epoch_valid             (epoch_valid),
      .epoch_slot_draining     (epoch_slot_draining),
      .epoch_slot_staging      (epoch_slot_staging),
      .epoch_drain_number      (epoch_drain_number),
      .epoch_drain_live        (epoch_drain_live),
      .epoch_live              (epoch_live),
      .epoch_swap              (epoch_swap),
      .apb_epoch_retired_number(apb_epoch_retired_number),
      .epoch_retired           (epoch_retired)
  );

  // A second copy sees only the commit requests that arrive while the first is idle. Equal
  // outputs then show that a request during a busy commit changes nothing.
  logic                    quiet_busy;
  logic                    quiet_copying;
  logic                    quiet_waiting;
  logic                    quiet_error;
  code_err_e               quiet_cause;
  logic                    quiet_done_pulse;
  logic                    quiet_error_pulse;
  logic                    quiet_copy_start;
  slot_t                   quiet_copy_slot;
  logic                    quiet_compile_valid;
  slot_t                   quiet_compile_slot;
  epoch_t                  quiet_active;
  logic                    quiet_valid;
  slot_t                   quiet_draining;
  slot_t                   quiet_staging;
  logic      [EPOCH_W-1:0] quiet_drain_number;
  logic      [ LIVE_W-1:0] quiet_drain_live;
  live_vec_t               quiet_live;
  logic                    quiet_swap;
  logic                    quiet_retired;

  ugr_regs_epoch u_quiet (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_epoch_commit        (apb_epoch_commit && !epoch_busy),
      .epoch_busy              (quiet_busy),
      .epoch_copying           (quiet_copying),
      .epoch_waiting           (quiet_waiting),
      .epoch_error             (quiet_error),
      .epoch_cause             (quiet_cause),
      .epoch_done_pulse        (quiet_done_pulse),
      .epoch_error_pulse       (quiet_error_pulse),
      .epoch_tables_copy_start (quiet_copy_start),
      .epoch_tables_copy_slot  (quiet_copy_slot),
      .tables_epoch_copy_done  (tables_epoch_copy_done),
      .regs_code_compile_valid (quiet_compile_valid),
      .regs_code_compile_slot  (quiet_compile_slot),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .intake_regs_admit_valid (intake_regs_admit_valid),
      .intake_regs_admit_slot  (intake_regs_admit_slot),
      .out_regs_live_dec_valid (out_regs_live_dec_valid),
      .out_regs_live_dec_slot  (out_regs_live_dec_slot),
      .epoch_active            (quiet_active),
      .epoch_valid             (quiet_valid),
      .epoch_slot_draining     (quiet_draining),
      .epoch_slot_staging      (quiet_staging),
      .epoch_drain_number      (quiet_drain_number),
      .epoch_drain_live        (quiet_drain_live),
      .epoch_live              (quiet_live),
      .epoch_swap              (quiet_swap),
      .apb_epoch_retired_number(apb_epoch_retired_number),
      .epoch_retired           (quiet_retired)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // jobs live per slot at the ports, and the same counts one cycle later as the unit shows them
  live_vec_t            ghost_live_q;
  live_vec_t            ghost_counted_q;
  logic      [LIVE_W:0] ghost_total;

  always_comb begin
    ghost_total = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      ghost_total = ghost_total + (LIVE_W + 1)'(ghost_live_q[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_live_q <= '0;
      ghost_counted_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        ghost_live_q[slot] <= ghost_live_q[slot] +
            LIVE_W'(intake_regs_admit_valid && (intake_regs_admit_slot == slot_t'(slot))) -
            LIVE_W'(out_regs_live_dec_valid && (out_regs_live_dec_slot == slot_t'(slot)));
      end
      ghost_counted_q <= ghost_live_q;
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      // ugr_intake admits only with a valid epoch and a free tag, and reports the slot active in
      // the cycle of the admission
      if (intake_regs_admit_valid) begin
        assume (epoch_valid);
        assume (intake_regs_admit_slot == epoch_active.slot);
        assume (32'(ghost_total) < NUM_TAGS);
      end

      // ugr_out decrements only the slot of a live job, which may be one admitted in the same cycle
      if (out_regs_live_dec_valid) begin
        assume (32'(out_regs_live_dec_slot) < NUM_SLOTS);
        assume ((ghost_live_q[out_regs_live_dec_slot] != '0) ||
                (intake_regs_admit_valid && (intake_regs_admit_slot == out_regs_live_dec_slot)));
      end
    end
  end

  // commit sequence as specified: copy and compile in either order, then wait for the retire
  typedef enum logic [1:0] {
    GHOST_IDLE,
    GHOST_COPY,
    GHOST_WAIT
  } ghost_commit_e;

  ghost_commit_e       ghost_commit_q;
  logic                ghost_copy_q;
  logic                ghost_compile_q;
  code_err_e           ghost_error_q;
  logic                ghost_copy_seen;
  logic                ghost_compile_seen;
  code_err_e           ghost_error;
  logic          [1:0] swap_wait_q;

  assign ghost_copy_seen    = ghost_copy_q || tables_epoch_copy_done;
  assign ghost_compile_seen = ghost_compile_q || code_regs_compile_done;
  assign ghost_error        = code_regs_compile_done ? code_regs_compile_error : ghost_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_commit_q  <= GHOST_IDLE;
      ghost_copy_q    <= 1'b0;
      ghost_compile_q <= 1'b0;
      ghost_error_q   <= CODE_ERR_NONE;
    end else begin
      case (ghost_commit_q)
        GHOST_IDLE: begin
          if (apb_epoch_commit) begin
            ghost_commit_q <= GHOST_COPY;
          end
          ghost_copy_q    <= 1'b0;
          ghost_compile_q <= 1'b0;
          ghost_error_q   <= CODE_ERR_NONE;
        end
        GHOST_COPY: begin
          ghost_copy_q    <= ghost_copy_seen;
          ghost_compile_q <= ghost_compile_seen;
          ghost_error_q   <= ghost_error;
          if (ghost_copy_q && ghost_compile_q) begin
            ghost_commit_q <= (ghost_error_q == CODE_ERR_NONE) ? GHOST_WAIT : GHOST_IDLE;
          end
        end
        default: begin
          if (ghost_counted_q[epoch_slot_draining] == '0) begin
            ghost_commit_q <= GHOST_IDLE;
          end
        end
      endcase
    end
  end

  // state of the previous cycle
  logic   past_valid_q;
  logic   start_q;
  logic   swap_q;
  epoch_t active_q;
  logic   valid_q;
  slot_t  draining_q;
  slot_t  staging_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      start_q      <= 1'b0;
      swap_q       <= 1'b0;
      active_q     <= '0;
      valid_q      <= 1'b0;
      draining_q   <= '0;
      staging_q    <= '0;
    end else begin
      past_valid_q <= 1'b1;
      start_q      <= apb_epoch_commit && !epoch_busy;
      swap_q       <= epoch_swap;
      active_q     <= epoch_active;
      valid_q      <= epoch_valid;
      draining_q   <= epoch_slot_draining;
      staging_q    <= epoch_slot_staging;
    end
  end

  // cycles a waiting commit has seen its draining epoch without a live job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_wait_q <= '0;
    end else if (epoch_waiting && !epoch_swap && (ghost_live_q[epoch_slot_draining] == '0)) begin
      swap_wait_q <= swap_wait_q + 2'd1;
    end else begin
      swap_wait_q <= '0;
    end
  end

  // properties
  logic checking;

  assign checking = rst_n;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_live
    always_comb begin
      if (checking) begin
        ugr_epoch_fv_live_count : assert (epoch_live[slot] == ghost_counted_q[slot]);
        ugr_epoch_fv_live_bounded : assert (32'(epoch_live[slot]) <= NUM_TAGS);
      end
    end
  end

  always_comb begin
    if (checking) begin
      // slot roles
      ugr_epoch_fv_roles_distinct :
      assert ((epoch_active.slot != epoch_slot_draining) &&
              (epoch_active.slot != epoch_slot_staging) &&
              (epoch_slot_draining != epoch_slot_staging));
      ugr_epoch_fv_roles_in_range :
      assert (32'(epoch_active.slot) < NUM_SLOTS && 32'(epoch_slot_draining) < NUM_SLOTS &&
              32'(epoch_slot_staging) < NUM_SLOTS);

      // epoch number and rotation
      if (swap_q) begin
        ugr_epoch_fv_step :
        assert (epoch_valid && (epoch_active.number == active_q.number + EPOCH_W'(1)));
        ugr_epoch_fv_rotate :
        assert ((epoch_active.slot == staging_q) && (epoch_slot_draining == active_q.slot) &&
                (epoch_slot_staging == draining_q));
        ugr_epoch_fv_drain_number : assert (epoch_drain_number == active_q.number);
      end else if (past_valid_q) begin
        ugr_epoch_fv_stable :
        assert ((epoch_active == active_q) && (epoch_valid == valid_q) &&
                (epoch_slot_draining == draining_q) && (epoch_slot_staging == staging_q));
      end

      // swaps only retire an epoch without live jobs
      if (epoch_swap) begin
        ugr_epoch_fv_swap_waiting : assert (epoch_waiting);
        ugr_epoch_fv_swap_retired :
        assert ((ghost_live_q[epoch_slot_draining] == '0) &&
                !(intake_regs_admit_valid && (intake_regs_admit_slot == epoch_slot_draining)));
      end

      // no epoch reads as drained or retired while a job of it is live at the ports
      ugr_epoch_fv_drain_shows_live :
      assert ((ghost_live_q[epoch_slot_draining] == '0) || (epoch_drain_live != '0));
      if (epoch_retired) begin
        ugr_epoch_fv_retired_not_live :
        assert ((apb_epoch_retired_number != epoch_active.number) &&
                !((apb_epoch_retired_number == epoch_drain_number) &&
                  (ghost_live_q[epoch_slot_draining] != '0)));
      end

      // live counts
      ugr_epoch_fv_staging_empty :
      assert ((epoch_live[epoch_slot_staging] == '0) &&
              (ghost_live_q[epoch_slot_staging] == '0) &&
              !(intake_regs_admit_valid && (intake_regs_admit_slot == epoch_slot_staging)));

      // commit sequence
      ugr_epoch_fv_commit_state :
      assert ((epoch_busy == (ghost_commit_q != GHOST_IDLE)) &&
              (epoch_copying == (ghost_commit_q == GHOST_COPY)) &&
              (epoch_waiting == (ghost_commit_q == GHOST_WAIT)));
      ugr_epoch_fv_copy_slot :
      assert ((epoch_tables_copy_slot == epoch_slot_staging) &&
              (regs_code_compile_slot == epoch_slot_staging));
      ugr_epoch_fv_copy_start :
      assert ((epoch_tables_copy_start == start_q) && (regs_code_compile_valid == start_q));
      if (epoch_error_pulse) begin
        ugr_epoch_fv_error_keeps_epoch :
        assert (!epoch_swap && epoch_copying && (ghost_error_q != CODE_ERR_NONE));
      end

      // a waiting commit swaps within two cycles of its draining epoch emptying
      ugr_epoch_fv_swap_progress : assert (swap_wait_q < 2'(SWAP_WAIT_MAX));

      // a commit request during a busy commit changes nothing
      ugr_epoch_fv_busy_request_ignored :
      assert ((epoch_busy == quiet_busy) && (epoch_copying == quiet_copying) &&
              (epoch_waiting == quiet_waiting) && (epoch_error == quiet_error) &&
              (epoch_cause == quiet_cause) && (epoch_done_pulse == quiet_done_pulse) &&
              (epoch_error_pulse == quiet_error_pulse) &&
              (epoch_tables_copy_start == quiet_copy_start) &&
              (epoch_tables_copy_slot == quiet_copy_slot) &&
              (regs_code_compile_valid == quiet_compile_valid) &&
              (regs_code_compile_slot == quiet_compile_slot) && (epoch_active == quiet_active) &&
              (epoch_valid == quiet_valid) && (epoch_slot_draining == quiet_draining) &&
              (epoch_slot_staging == quiet_staging) &&
              (epoch_drain_number == quiet_drain_number) &&
              (epoch_drain_live == quiet_drain_live) && (epoch_live == quiet_live) &&
              (epoch_swap == quiet_swap) && (epoch_retired == quiet_retired));
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      ugr_epoch_fv_cover_third_swap : cover (epoch_swap && (epoch_active.number == EPOCH_W'(2)));
      ugr_epoch_fv_cover_last_job : cover (epoch_swap && (swap_wait_q == 2'd1));
      ugr_epoch_fv_cover_busy_request : cover (apb_epoch_commit && epoch_waiting);
      ugr_epoch_fv_cover_error : cover (epoch_error_pulse && valid_q);
      ugr_epoch_fv_cover_admit_at_swap : cover (epoch_swap && intake_regs_admit_valid);
    end
  end

endmodule
