module ugr_cal_fv
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // every input is left free apart from the rules below
    input cal_cfg_t                       regs_cal_cfg,
    input logic                           regs_cal_apply_valid,
    input logic          [NUM_PTYPES-1:0] regs_cal_apply_mask,
    input logic                           regs_cal_clear_valid,
    input logic          [NUM_PTYPES-1:0] regs_cal_clear_mask,
    input logic                           regs_cal_samples_clear,
    input soft_cfg_t     [NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg,
    input epoch_t                         regs_epoch_active,
    input soft_cfg_vec_t                  regs_seq_soft_cfg,
    input logic                           regs_cal_bin_rd_valid,
    input cal_bin_rd_t                    regs_cal_bin_rd,
    input logic                           seq_ms_req_valid,
    input logic                           ms_seq_req_ready,
    input ms_req_t                        seq_ms_req,
    input logic                           llr_cal_col_valid,
    input cal_col_t                       llr_cal_col,
    input logic                           verify_cal_pair_valid,
    input dec_pair_t                      verify_cal_pair,
    input logic                           verify_seq_verdict_valid,
    input verdict_t                       verify_seq_verdict,
    input logic                           seq_out_cmd_valid,
    input logic                           out_seq_cmd_ready,
    input out_cmd_t                       seq_out_cmd
);

  // four columns keep the region memory small
  localparam int unsigned COLS = 4;

  // states of the counts in ugr_cal
  localparam logic [1:0] COUNTS_FREE = 2'd0;
  localparam logic [1:0] COUNTS_WAIT = 2'd1;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // unit under proof
  logic                            cal_init_done;
  cal_status_t                     cal_regs_status;
  cal_record_vec_t                 cal_regs_record;
  logic                            cal_regs_bin_rd_ready;
  logic                            cal_regs_bin_rvalid;
  logic            [CAL_BIN_W-1:0] cal_regs_bin_rdata;
  logic                            cal_regs_llr_wr_valid;
  cal_llr_wr_t                     cal_regs_llr_wr;
  logic                            cal_seq_calibrated_valid;
  tag_t                            cal_seq_calibrated_tag;

  ugr_cal #(
      .COLS(COLS)
  ) u_cal (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cal_init_done           (cal_init_done),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_cal_apply_valid    (regs_cal_apply_valid),
      .regs_cal_apply_mask     (regs_cal_apply_mask),
      .regs_cal_clear_valid    (regs_cal_clear_valid),
      .regs_cal_clear_mask     (regs_cal_clear_mask),
      .regs_cal_samples_clear  (regs_cal_samples_clear),
      .regs_cal_shadow_soft_cfg(regs_cal_shadow_soft_cfg),
      .regs_epoch_active       (regs_epoch_active),
      .regs_seq_soft_cfg       (regs_seq_soft_cfg),
      .cal_regs_status         (cal_regs_status),
      .cal_regs_record         (cal_regs_record),
      .regs_cal_bin_rd_valid   (regs_cal_bin_rd_valid),
      .regs_cal_bin_rd         (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready   (cal_regs_bin_rd_ready),
      .cal_regs_bin_rvalid     (cal_regs_bin_rvalid),
      .cal_regs_bin_rdata      (cal_regs_bin_rdata),
      .cal_regs_llr_wr_valid   (cal_regs_llr_wr_valid),
      .cal_regs_llr_wr         (cal_regs_llr_wr),
      .seq_ms_req_valid        (seq_ms_req_valid),
      .ms_seq_req_ready        (ms_seq_req_ready),
      .seq_ms_req              (seq_ms_req),
      .llr_cal_col_valid       (llr_cal_col_valid),
      .llr_cal_col             (llr_cal_col),
      .verify_cal_pair_valid   (verify_cal_pair_valid),
      .verify_cal_pair         (verify_cal_pair),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_out_cmd_valid       (seq_out_cmd_valid),
      .out_seq_cmd_ready       (out_seq_cmd_ready),
      .seq_out_cmd             (seq_out_cmd),
      .cal_seq_calibrated_valid(cal_seq_calibrated_valid),
      .cal_seq_calibrated_tag  (cal_seq_calibrated_tag)
  );

  // environment: columns and pairs inside the region memory
  always_comb begin
    if (rst_n) begin
      assume (32'(llr_cal_col.col) < COLS);
      assume (32'(verify_cal_pair.pair) < (COLS + 1) / 2);
      if (verify_cal_pair.cols_valid[1]) begin
        assume (32'(verify_cal_pair.pair) < COLS / 2);
      end

      // the next drain comes a load and an iteration after the verdict of the last one
      assume (!(u_cal.pair_first && u_cal.counts_state_q != COUNTS_FREE));

      // and the previous addition has its row written before the next drain reaches the counts
      assume (!(u_cal.count_restart && u_cal.hand_pending_q && !u_cal.hand_stages_q[0] &&
          !u_cal.hand));
      assume (!(u_cal.add_take && u_cal.hand_pending_q));
    end
  end

  // history of the sample being counted, and additions decided but not yet sent
  logic       added_q;
  logic [1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q <= 1'b0;
      owed_q  <= '0;
    end else begin
      if (u_cal.pair_first) begin
        added_q <= 1'b0;
      end else if (u_cal.add_take) begin
        added_q <= 1'b1;
      end
      owed_q <= owed_q + 2'(u_cal.add_take) - 2'(u_cal.add_fire);
    end
  end

  always_comb begin
    if (rst_n) begin
      // one sample in flight
      ugr_cal_fv_one_sample : assert (!(u_cal.sample_take && u_cal.held_q));
      ugr_cal_fv_drain_held : assert (!u_cal.drain_q || u_cal.held_q);

      // no region write while a sample is counted
      ugr_cal_fv_no_write_while_counting :
      assert (!(u_cal.region_we && (u_cal.drain_q || u_cal.pair_read)));

      // added at most once, only after a good verdict of its tag
      ugr_cal_fv_added_after_success :
      assert (!u_cal.add_take || (verify_seq_verdict_valid && u_cal.verdict_success &&
          (verify_seq_verdict.tag == u_cal.counts_sample_q.tag)));
      ugr_cal_fv_added_once : assert (!(u_cal.add_take && added_q));
      ugr_cal_fv_wait_not_added : assert (!(u_cal.counts_state_q == COUNTS_WAIT && added_q));
      // every decided addition is sent exactly once, and the copy is not taken over
      ugr_cal_fv_sent_once : assert (!u_cal.add_fire || owed_q == 2'd1);
      ugr_cal_fv_owed : assert (owed_q == 2'(u_cal.hand_pending_q || u_cal.add_queued_q));
      ugr_cal_fv_copy_held :
      assert (!u_cal.hand || (!u_cal.add_queued_q && (!u_cal.add_sent_q || u_cal.add_done)));
      ugr_cal_fv_sent_flight : assert (u_cal.add_sent_q == u_cal.u_hist.add_busy_q);
      ugr_cal_fv_owed_one : assert (owed_q <= 2'd1);
      ugr_cal_fv_queued_alone : assert (!(u_cal.add_queued_q && u_cal.hand_pending_q));
      ugr_cal_fv_queued_ready : assert (!u_cal.add_queued_q || !u_cal.add_sent_q);

      // the followed stages of a handover hold pairs
      ugr_cal_fv_stages_pending : assert (u_cal.hand_stages_q == '0 || u_cal.hand_pending_q);
      ugr_cal_fv_stages_held : assert ((u_cal.hand_stages_q & ~{1'b0, u_cal.count_valid}) == '0);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      ugr_cal_fv_cover_calibrated : cover (cal_seq_calibrated_valid);
      ugr_cal_fv_cover_reset_add : cover (u_cal.add_fire && u_cal.add_reset_q);
      ugr_cal_fv_cover_ended : cover (u_cal.held_ended);
      ugr_cal_fv_cover_dropped : cover (u_cal.sample_drop);
      ugr_cal_fv_cover_late_hand : cover (u_cal.hand && u_cal.hand_pending_q);
      ugr_cal_fv_cover_pair_after_verdict : cover (u_cal.pair_first && u_cal.add_queued_q);
    end
  end

  logic unused;
  assign unused = ^{
    cal_init_done,
    cal_regs_status,
    cal_regs_record,
    cal_regs_bin_rd_ready,
    cal_regs_bin_rvalid,
    cal_regs_bin_rdata,
    cal_regs_llr_wr_valid,
    cal_regs_llr_wr,
    cal_seq_calibrated_valid,
    cal_seq_calibrated_tag
  };

endmodule
