module ugr_regs_chk
  import ugr_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            top_init_done,
    input logic               [APB_ADDR_W-1:0]             apb_paddr,
    input logic                                            apb_psel,
    input logic                                            apb_penable,
    input logic                                            apb_pwrite,
    input logic               [APB_DATA_W-1:0]             apb_pwdata,
    input logic                                            apb_pready,
    input logic                                            apb_pslverr,
    input logic                                            regs_code_shadow_valid,
    input code_shadow_req_t                                regs_code_shadow_req,
    input logic                                            code_regs_shadow_ready,
    input logic                                            seq_regs_retry_valid,
    input slot_t                                           seq_regs_retry_slot,
    input logic                                            llr_regs_table_valid,
    input slot_t                                           llr_regs_table_slot,
    input logic                                            intake_regs_admit_valid,
    input slot_t                                           intake_regs_admit_slot,
    input logic                                            out_regs_live_dec_valid,
    input slot_t                                           out_regs_live_dec_slot,
    input logic                                            wr_commit,
    input logic                                            apb_tables_retry_write,
    input logic                                            apb_tables_llr_write,
    input logic                                            apb_tables_retry_cfg_write,
    input logic                                            apb_tables_llr_cfg_write,
    input logic                                            epoch_busy,
    input logic                                            epoch_copying,
    input logic                                            epoch_tables_copy_start,
    input slot_t                                           epoch_tables_copy_slot,
    input logic                                            tables_epoch_copy_done,
    input slot_t                                           regs_code_compile_slot,
    input logic                                            code_regs_compile_done,
    input code_err_e                                       code_regs_compile_error,
    input logic                                            epoch_error_pulse,
    input logic               [   EPOCH_W-1:0]             epoch_drain_number,
    input logic                                            regs_code_compile_valid,
    input logic                                            epoch_waiting,
    input logic                                            epoch_swap,
    input epoch_t                                          epoch_active,
    input logic                                            epoch_valid,
    input slot_t                                           epoch_slot_draining,
    input slot_t                                           epoch_slot_staging,
    input logic               [ NUM_SLOTS-1:0][LIVE_W-1:0] epoch_live,
    input logic               [    LIVE_W-1:0]             epoch_drain_live,
    input logic               [   EPOCH_W-1:0]             retired_number,
    input logic                                            epoch_retired,
    input logic                                            regs_track_clear,
    input logic                                            regs_verify_stat_valid,
    input logic                                            apb_pwrite_ok,
    input stripe_status_vec_t                              xor_slot_status,
    input logic                                            regs_xor_open_valid,
    input stripe_open_t                                    regs_xor_open,
    input logic               [   STRIPES-1:0]             regs_xor_close,
    input logic               [   STRIPES-1:0]             intake_regs_stripe_held,
    input llr_row_t                                        regs_llr_table_row,
    input logic               [   PRIOR_W-1:0]             regs_llr_prior,
    input logic                                            apb_tables_llr_prior_write,
    input logic                                            tables_init_done,
    input logic                                            cal_apply_running,
    input logic                                            cal_busy,
    input logic                                            cal_regs_llr_wr_valid,
    input logic                                            regs_cal_apply_valid,
    input logic                                            regs_cal_clear_valid,
    input logic                                            regs_cal_samples_clear,
    input logic                                            regs_cal_bin_rd_valid,
    input cal_bin_rd_t                                     regs_cal_bin_rd,
    input logic                                            cal_regs_bin_rd_ready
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

  // apb manager rules
  ugr_regs_apb_setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);

  ugr_regs_apb_enable_needs_select :
  assert property (apb_penable |-> apb_psel);

  ugr_regs_apb_hold :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      {apb_paddr, apb_pwrite, apb_pwdata}
  ));

  // apb subordinate rules
  ugr_regs_apb_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);

  ugr_regs_apb_error_with_ready :
  assert property (apb_pslverr |-> apb_pready);

  ugr_regs_apb_held_in_init :
  assert property (!top_init_done |-> !apb_pready);

  ugr_regs_code_hold :
  assert property (regs_code_shadow_valid && !code_regs_shadow_ready |=> regs_code_shadow_valid &&
      $stable(
      regs_code_shadow_req
  ));

  // no shadow write in a copy
  ugr_regs_no_shadow_write_in_copy :
  assert property ((apb_tables_retry_write || apb_tables_llr_write || apb_tables_retry_cfg_write ||
                    apb_tables_llr_cfg_write || (regs_code_shadow_valid &&
                    regs_code_shadow_req.write)) |-> !epoch_copying);

  // slot roles
  ugr_regs_roles_distinct :
  assert property ((epoch_active.slot != epoch_slot_draining) &&
                   (epoch_active.slot != epoch_slot_staging) &&
                   (epoch_slot_draining != epoch_slot_staging));

  ugr_regs_roles_in_range :
  assert property (32'(epoch_active.slot) < NUM_SLOTS && 32'(epoch_slot_draining) < NUM_SLOTS &&
                   32'(epoch_slot_staging) < NUM_SLOTS);

  ugr_regs_staging_has_no_jobs :
  assert property (epoch_live[epoch_slot_staging] == '0);

  ugr_regs_retry_read_slot :
  assert property (seq_regs_retry_valid |-> 32'(seq_regs_retry_slot) < NUM_SLOTS);

  ugr_regs_llr_read_slot :
  assert property (llr_regs_table_valid |-> 32'(llr_regs_table_slot) < NUM_SLOTS);

  ugr_regs_admit_to_active :
  assert property (intake_regs_admit_valid |-> epoch_valid &&
      (intake_regs_admit_slot == epoch_active.slot));

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_live
    ugr_regs_live_bounded :
    assert property (32'(epoch_live[slot]) <= NUM_TAGS);

    ugr_regs_live_no_underflow :
    assert property ($past(epoch_live[slot]) == '0 |-> epoch_live[slot] != '1);
  end

  // swaps and epoch numbers
  ugr_regs_swap_when_waiting :
  assert property (epoch_swap |-> epoch_waiting);

  ugr_regs_epoch_step :
  assert property (epoch_swap |=> epoch_valid && (epoch_active.number == $past(
      epoch_active.number
  ) + EPOCH_W'(1)));

  ugr_regs_epoch_stable :
  assert property (!epoch_swap |=> $stable(epoch_active) && $stable(epoch_valid));

  logic swapped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swapped_q <= 1'b0;
    end else if (wr_commit || epoch_swap) begin
      swapped_q <= epoch_swap;
    end
  end

  ugr_regs_one_swap_per_commit :
  assert property (epoch_swap |-> !swapped_q);

  // reference live counts
  logic [NUM_SLOTS-1:0][LIVE_W-1:0] ghost_live_q;
  logic                             ghost_live_en;
  logic                             drain_empty;
  logic                             commit_write;

  assign ghost_live_en = intake_regs_admit_valid || out_regs_live_dec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_live_q <= '0;
    end else if (ghost_live_en) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        ghost_live_q[slot] <= ghost_live_q[slot] +
            LIVE_W'(intake_regs_admit_valid && (intake_regs_admit_slot == slot_t'(slot))) -
            LIVE_W'(out_regs_live_dec_valid && (out_regs_live_dec_slot == slot_t'(slot)));
      end
    end
  end

  assign drain_empty = ghost_live_q[epoch_slot_draining] == '0;

  // A completion may be queued in the cycle of its own admission.
  ugr_regs_live_dec_of_live :
  assert property (out_regs_live_dec_valid |-> (ghost_live_q[out_regs_live_dec_slot] != '0) ||
                   (intake_regs_admit_valid &&
                    (intake_regs_admit_slot == out_regs_live_dec_slot)));

  ugr_regs_live_counts :
  assert property (epoch_live == $past(ghost_live_q));

  ugr_regs_swap_retired :
  assert property (epoch_swap |-> drain_empty && !(intake_regs_admit_valid &&
                                                   (intake_regs_admit_slot == epoch_slot_draining)));

  ugr_regs_staging_idle :
  assert property ((ghost_live_q[epoch_slot_staging] == '0) &&
                   !(intake_regs_admit_valid && (intake_regs_admit_slot == epoch_slot_staging)));

  // drain and retired against live jobs
  ugr_regs_drain_shows_live :
  assert property ((ghost_live_q[epoch_slot_draining] != '0) |-> epoch_drain_live != '0);

  ugr_regs_retired_not_live :
  assert property (epoch_retired |-> (retired_number != epoch_active.number) &&
                   !((retired_number == epoch_drain_number) &&
                     (ghost_live_q[epoch_slot_draining] != '0)));

  ugr_regs_swap_rotates :
  assert property (epoch_swap |=> (epoch_active.slot == $past(
      epoch_slot_staging
  )) && (epoch_slot_draining == $past(
      epoch_active.slot
  )) && (epoch_slot_staging == $past(
      epoch_slot_draining
  )));

  // swap progress
  ugr_regs_swap_progress :
  assert property (epoch_waiting && !epoch_swap && drain_empty |=> epoch_swap);

  // commit refusal and start
  assign commit_write = apb_psel && apb_penable && apb_pready && apb_pwrite &&
      (apb_paddr[APB_ADDR_W-1:2] == UGR_REG_COMMIT[APB_ADDR_W-1:2]) &&
      apb_pwdata[UGR_COMMIT_REQUEST_LSB];

  ugr_regs_commit_refused_busy :
  assert property (commit_write && epoch_busy |-> apb_pslverr && !wr_commit);

  ugr_regs_commit_start :
  assert property (epoch_tables_copy_start == $past(wr_commit && !epoch_busy));

  ugr_regs_compile_with_copy :
  assert property (regs_code_compile_valid == epoch_tables_copy_start);

  ugr_regs_drain_number :
  assert property (epoch_swap |=> epoch_drain_number == $past(epoch_active.number));

  ugr_regs_copy_into_staging :
  assert property ((epoch_tables_copy_slot == epoch_slot_staging) &&
                   (regs_code_compile_slot == epoch_slot_staging));

  // reference commit sequence
  typedef enum logic [1:0] {
    MODEL_IDLE,
    MODEL_COPY,
    MODEL_WAIT
  } model_commit_e;

  model_commit_e model_commit_q;
  logic          model_copy_q;
  logic          model_compile_q;
  code_err_e     model_error_q;
  logic          model_commit_en;

  assign model_commit_en = wr_commit || (model_commit_q != MODEL_IDLE) || model_copy_q ||
      model_compile_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_commit_q  <= MODEL_IDLE;
      model_copy_q    <= 1'b0;
      model_compile_q <= 1'b0;
      model_error_q   <= CODE_ERR_NONE;
    end else if (model_commit_en) begin
      case (model_commit_q)
        MODEL_IDLE: begin
          if (wr_commit) model_commit_q <= MODEL_COPY;
          model_copy_q    <= 1'b0;
          model_compile_q <= 1'b0;
          model_error_q   <= CODE_ERR_NONE;
        end
        MODEL_COPY: begin
          model_copy_q    <= model_copy_q || tables_epoch_copy_done;
          model_compile_q <= model_compile_q || code_regs_compile_done;
          if (code_regs_compile_done) model_error_q <= code_regs_compile_error;
          if (model_copy_q && model_compile_q) begin
            model_commit_q <= (model_error_q == CODE_ERR_NONE) ? MODEL_WAIT : MODEL_IDLE;
          end
        end
        default: begin
          if (epoch_swap) model_commit_q <= MODEL_IDLE;
        end
      endcase
    end
  end

  ugr_regs_commit_sequence :
  assert property ((epoch_busy == (model_commit_q != MODEL_IDLE)) &&
                   (epoch_copying == (model_commit_q == MODEL_COPY)) &&
                   (epoch_waiting == (model_commit_q == MODEL_WAIT)));

  // single-cycle requests
  ugr_regs_track_clear_pulse :
  assert property (regs_track_clear |=> !regs_track_clear);

  ugr_regs_stat_pulse :
  assert property (regs_verify_stat_valid |=> !regs_verify_stat_valid);

  // stripe opens and closes
  ugr_regs_stripe_open_by_write :
  assert property (regs_xor_open_valid |-> apb_pwrite_ok);

  ugr_regs_stripe_close_by_write :
  assert property ((regs_xor_close != '0) |-> apb_pwrite_ok && !regs_xor_open_valid);

  ugr_regs_stripe_open_free :
  assert property (regs_xor_open_valid |->
      (xor_slot_status[regs_xor_open.slot].state == STRIPE_FREE) &&
      (xor_slot_status[regs_xor_open.slot].live == '0) &&
      !xor_slot_status[regs_xor_open.slot].binding && (regs_xor_open.expected != '0));

  // No request presented in the cycle before the access names the generation of the new opening.
  // ugr_intake compares with the generation of that cycle, which must still be the slot's.
  ugr_regs_stripe_open_not_held :
  assert property (regs_xor_open_valid |-> !intake_regs_stripe_held[regs_xor_open.slot]);

  for (genvar slot = 0; slot < STRIPES; slot++) begin : g_open_generation
    ugr_regs_stripe_open_generation_settled :
    assert property (regs_xor_open_valid && (regs_xor_open.slot == stripe_slot_t'(slot)) |->
        $stable(
        xor_slot_status[slot].generation
    ));
  end

  // llr row and prior change only as a read returns
  ugr_regs_llr_row_held :
  assert property (!$past(
      llr_regs_table_valid, LLR_RD_LATENCY
  ) |-> $stable(
      regs_llr_table_row
  ) && $stable(
      regs_llr_prior
  ));

  // calibration apply against the commit copy and apb writes to the llr shadow
  ugr_regs_cal_apply_without_copy :
  assert property (cal_apply_running |-> !epoch_copying);

  ugr_regs_cal_apply_without_llr_write :
  assert property (cal_apply_running |-> !apb_tables_llr_write && !apb_tables_llr_cfg_write &&
                   !apb_tables_llr_prior_write);

  ugr_regs_cal_row_without_copy :
  assert property (cal_regs_llr_wr_valid |-> !epoch_copying && tables_init_done);

  ugr_regs_cal_row_in_apply :
  assert property (cal_regs_llr_wr_valid |-> cal_busy);

  ugr_regs_cal_commit_refused :
  assert property (commit_write && cal_apply_running |-> apb_pslverr && !wr_commit);

  ugr_regs_cal_apply_start :
  assert property (regs_cal_apply_valid |-> cal_apply_running && !$past(
      cal_apply_running
  ) && !$past(
      epoch_copying
  ));

  ugr_regs_cal_pulses :
  assert property ((regs_cal_apply_valid || regs_cal_clear_valid || regs_cal_samples_clear) |=>
                   !regs_cal_apply_valid && !regs_cal_clear_valid && !regs_cal_samples_clear);

  ugr_regs_cal_bin_hold :
  assert property (regs_cal_bin_rd_valid && !cal_regs_bin_rd_ready |=> regs_cal_bin_rd_valid &&
      $stable(
      regs_cal_bin_rd
  ));

  ugr_regs_error_keeps_epoch :
  assert property (epoch_error_pulse |-> epoch_copying && !epoch_swap &&
                   (model_error_q != CODE_ERR_NONE));

endmodule

bind ugr_regs ugr_regs_chk u_ugr_regs_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .top_init_done             (top_init_done),
    .apb_paddr                 (apb_paddr),
    .apb_psel                  (apb_psel),
    .apb_penable               (apb_penable),
    .apb_pwrite                (apb_pwrite),
    .apb_pwdata                (apb_pwdata),
    .apb_pready                (apb_pready),
    .apb_pslverr               (apb_pslverr),
    .regs_code_shadow_valid    (regs_code_shadow_valid),
    .regs_code_shadow_req      (regs_code_shadow_req),
    .code_regs_shadow_ready    (code_regs_shadow_ready),
    .seq_regs_retry_valid      (seq_regs_retry_valid),
    .seq_regs_retry_slot       (seq_regs_retry_req.slot),
    .llr_regs_table_valid      (llr_regs_table_valid),
    .llr_regs_table_slot       (llr_regs_table_req.slot),
    .intake_regs_admit_valid   (intake_regs_admit_valid),
    .intake_regs_admit_slot    (intake_regs_admit_slot),
    .out_regs_live_dec_valid   (out_regs_live_dec_valid),
    .out_regs_live_dec_slot    (out_regs_live_dec_slot),
    .wr_commit                 (wr_commit),
    .apb_tables_retry_write    (apb_tables_retry_write),
    .apb_tables_llr_write      (apb_tables_llr_write),
    .apb_tables_retry_cfg_write(apb_tables_retry_cfg_write),
    .apb_tables_llr_cfg_write  (apb_tables_llr_cfg_write),
    .epoch_busy                (epoch_busy),
    .epoch_copying             (epoch_copying),
    .epoch_tables_copy_start   (epoch_tables_copy_start),
    .epoch_tables_copy_slot    (epoch_tables_copy_slot),
    .tables_epoch_copy_done    (tables_epoch_copy_done),
    .regs_code_compile_slot    (regs_code_compile_slot),
    .code_regs_compile_done    (code_regs_compile_done),
    .code_regs_compile_error   (code_regs_compile_error),
    .epoch_error_pulse         (epoch_error_pulse),
    .epoch_drain_number        (epoch_drain_number),
    .regs_code_compile_valid   (regs_code_compile_valid),
    .epoch_waiting             (epoch_waiting),
    .epoch_swap                (epoch_swap),
    .epoch_active              (epoch_active),
    .epoch_valid               (epoch_valid),
    .epoch_slot_draining       (epoch_slot_draining),
    .epoch_slot_staging        (epoch_slot_staging),
    .epoch_live                (epoch_live),
    .epoch_drain_live          (epoch_drain_live),
    .retired_number            (retired_epoch_q),
    .epoch_retired             (retired_flag),
    .regs_track_clear          (regs_track_clear),
    .regs_verify_stat_valid    (regs_verify_stat_valid),
    .apb_pwrite_ok             (apb_pready && apb_pwrite && !apb_pslverr),
    .xor_slot_status           (xor_slot_status),
    .regs_xor_open_valid       (regs_xor_open_valid),
    .regs_xor_open             (regs_xor_open),
    .regs_xor_close            (regs_xor_close),
    .intake_regs_stripe_held   (intake_regs_stripe_held),
    .regs_llr_table_row        (regs_llr_table_row),
    .regs_llr_prior            (regs_llr_prior),
    .apb_tables_llr_prior_write(apb_tables_llr_prior_write),
    .tables_init_done          (tables_init_done),
    .cal_apply_running         (cal_apply_running),
    .cal_busy                  (cal_regs_status.busy),
    .cal_regs_llr_wr_valid     (cal_regs_llr_wr_valid),
    .regs_cal_apply_valid      (regs_cal_apply_valid),
    .regs_cal_clear_valid      (regs_cal_clear_valid),
    .regs_cal_samples_clear    (regs_cal_samples_clear),
    .regs_cal_bin_rd_valid     (regs_cal_bin_rd_valid),
    .regs_cal_bin_rd           (regs_cal_bin_rd),
    .cal_regs_bin_rd_ready     (cal_regs_bin_rd_ready)
);
