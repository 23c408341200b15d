module ugr_cal_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands from ugr_regs
    input logic        regs_cal_apply_valid,
    input logic        regs_cal_clear_valid,
    input logic        regs_cal_samples_clear,
    input cal_status_t cal_regs_status,

    // bin reads and shadow writes
    input logic        regs_cal_bin_rd_valid,
    input cal_bin_rd_t regs_cal_bin_rd,
    input logic        cal_regs_bin_rd_ready,
    input logic        cal_regs_bin_rvalid,
    input logic        cal_regs_llr_wr_valid,

    // verdicts and flags
    input logic     verify_seq_verdict_valid,
    input verdict_t verify_seq_verdict,
    input logic     cal_seq_calibrated_valid,
    input tag_t     cal_seq_calibrated_tag,

    // sample and region memory
    input logic       sample_take,
    input logic       held_q,
    input logic       drain_q,
    input tag_t       held_tag,
    input logic       col_write,
    input tag_t       col_tag,
    input logic       pair_read,
    input logic       pair_first,
    input logic [1:0] region_en,
    input logic       region_we,

    // counts, handover and additions
    input logic              count_restart,
    input logic        [1:0] counts_state_q,
    input tag_t              counts_tag,
    input logic              verdict_success,
    input logic              add_take,
    input logic              sample_drop,
    input logic              held_ended,
    input logic              counts_ended,
    input cpl_status_e       ended_status,
    input logic              hand_pending_q,
    input logic              hand_stage_s3,
    input logic              hand,
    input logic              add_queued_q,
    input logic              add_fire,
    input logic              add_done,

    // histogram port
    input logic clear_fire,
    input logic fit_fire
);

  localparam logic [1:0] COUNTS_FREE = 2'd0;

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // commands from the neighbours
  ugr_cal_apply_idle :
  assert property (regs_cal_apply_valid |-> !cal_regs_status.busy && !cal_regs_status.clear_busy);

  ugr_cal_clear_idle :
  assert property (regs_cal_clear_valid |-> !cal_regs_status.busy && !cal_regs_status.clear_busy);

  ugr_cal_bin_rd_held :
  assert property (regs_cal_bin_rd_valid && !cal_regs_bin_rd_ready |=>
      regs_cal_bin_rd_valid && $stable(
      regs_cal_bin_rd
  ));

  // one sample in flight
  ugr_cal_one_sample :
  assert property (sample_take |-> !held_q);

  ugr_cal_drain_held :
  assert property (drain_q |-> held_q);

  ugr_cal_column_of_sample :
  assert property (col_write |-> held_q && !drain_q && col_tag == held_tag);

  // the region memory is written only while its sample loads
  ugr_cal_no_write_while_counting :
  assert property (region_we |-> !drain_q && !pair_read);

  ugr_cal_region_write_enabled :
  assert property (region_we |-> $onehot(region_en));

  // the counts are free from the cycle after the verdict
  ugr_cal_counts_free :
  assert property (pair_first |-> counts_state_q == COUNTS_FREE);

  ugr_cal_counts_released :
  assert property (add_take || sample_drop |=> counts_state_q == COUNTS_FREE || pair_first);

  // a pair of the next sample restarts the counts only after their handover
  ugr_cal_counts_handed :
  assert property (count_restart && hand_pending_q && !hand_stage_s3 |-> hand);

  ugr_cal_hand_once :
  assert property (add_take |-> !hand_pending_q);

  // additions
  logic       added_q;
  logic [1:0] owed_q;
  logic       add_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q <= 1'b0;
      owed_q <= '0;
      add_flight_q <= 1'b0;
    end else begin
      if (pair_first) added_q <= 1'b0;
      if (add_take) added_q <= 1'b1;
      owed_q <= owed_q + 2'(add_take) - 2'(add_fire);
      if (add_fire) add_flight_q <= 1'b1;
      else if (add_done) add_flight_q <= 1'b0;
    end
  end

  ugr_cal_added_once :
  assert property (add_take |-> !added_q);

  ugr_cal_added_after_success :
  assert property (add_take |-> verify_seq_verdict_valid && verdict_success &&
      verify_seq_verdict.tag == counts_tag);

  ugr_cal_add_or_drop :
  assert property (!(add_take && sample_drop));

  ugr_cal_one_addition :
  assert property (add_fire |-> owed_q == 2'd1);

  ugr_cal_additions_owed :
  assert property (owed_q <= 2'd1);

  ugr_cal_addition_queued :
  assert property (add_queued_q |-> owed_q == 2'd1 && !hand_pending_q);

  // the copy of the counts is held until the row write of its addition
  ugr_cal_copy_held :
  assert property (hand |-> !add_queued_q && (!add_flight_q || add_done));

  ugr_cal_add_done_in_flight :
  assert property (add_done |-> add_flight_q);

  // calibrated flag one cycle after the addition is decided
  tag_t counts_tag_q;
  logic add_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_tag_q <= '0;
      add_take_q   <= 1'b0;
    end else begin
      counts_tag_q <= counts_tag;
      add_take_q   <= add_take;
    end
  end

  ugr_cal_calibrated_added :
  assert property (cal_seq_calibrated_valid == add_take_q);

  ugr_cal_calibrated_tag :
  assert property (cal_seq_calibrated_valid |-> cal_seq_calibrated_tag == counts_tag_q);

  // sample counters, a completion without a verdict dropping its sample unless aborted
  logic [            1:0] drops;
  logic [  CAL_COUNT_W:0] dropped_sum;
  logic [CAL_COUNT_W-1:0] added_next_q;
  logic [CAL_COUNT_W-1:0] dropped_next_q;
  logic                   counters_step_q;

  assign drops = 2'(sample_drop) + 2'(held_ended && ended_status != CPL_ABORTED) +
      2'(counts_ended && ended_status != CPL_ABORTED);
  assign dropped_sum = {1'b0, cal_regs_status.dropped} + (CAL_COUNT_W + 1)'(drops);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_next_q    <= '0;
      dropped_next_q  <= '0;
      counters_step_q <= 1'b0;
    end else begin
      added_next_q <= cal_regs_status.added + CAL_COUNT_W'(add_take && cal_regs_status.added != '1);
      dropped_next_q <= dropped_sum[CAL_COUNT_W] ? '1 : dropped_sum[CAL_COUNT_W-1:0];
      counters_step_q <= !regs_cal_samples_clear;
    end
  end

  ugr_cal_added_counted :
  assert property (counters_step_q |-> cal_regs_status.added == added_next_q);

  ugr_cal_dropped_counted :
  assert property (counters_step_q |-> cal_regs_status.dropped == dropped_next_q);

  // histogram port, one operation per cycle and none beside an addition
  logic bin_fire;

  assign bin_fire = regs_cal_bin_rd_valid && cal_regs_bin_rd_ready;

  ugr_cal_port_one_op :
  assert property ($onehot0({add_fire, bin_fire, clear_fire, fit_fire}));

  ugr_cal_port_addition_alone :
  assert property (add_flight_q |-> !(add_fire || bin_fire || clear_fire || fit_fire));

  ugr_cal_bin_rvalid :
  assert property (bin_fire |-> ##2 cal_regs_bin_rvalid);

  ugr_cal_bin_rvalid_read :
  assert property (cal_regs_bin_rvalid |-> $past(bin_fire, 2));

  ugr_cal_llr_write_busy :
  assert property (cal_regs_llr_wr_valid |-> cal_regs_status.busy);

  // immediate forms of the sample properties, the form the formal tools take
  always_ff @(posedge clk) begin
    if (armed) begin
      ugr_cal_one_sample_now : assert (!(sample_take && held_q));
      ugr_cal_no_write_while_counting_now : assert (!(region_we && (drain_q || pair_read)));
      ugr_cal_added_once_now : assert (!(add_take && added_q));
      ugr_cal_added_after_success_now :
      assert (!add_take || (verify_seq_verdict_valid && verdict_success &&
          verify_seq_verdict.tag == counts_tag));
    end
  end

  logic unused;
  assign unused = ^{cal_regs_status, verify_seq_verdict};

endmodule

bind ugr_cal ugr_cal_chk u_ugr_cal_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_cal_apply_valid    (regs_cal_apply_valid),
    .regs_cal_clear_valid    (regs_cal_clear_valid),
    .regs_cal_samples_clear  (regs_cal_samples_clear),
    .cal_regs_status         (cal_regs_status),
    .regs_cal_bin_rd_valid   (regs_cal_bin_rd_valid),
    .regs_cal_bin_rd         (regs_cal_bin_rd),
    .cal_regs_bin_rd_ready   (cal_regs_bin_rd_ready),
    .cal_regs_bin_rvalid     (cal_regs_bin_rvalid),
    .cal_regs_llr_wr_valid   (cal_regs_llr_wr_valid),
    .verify_seq_verdict_valid(verify_seq_verdict_valid),
    .verify_seq_verdict      (verify_seq_verdict),
    .cal_seq_calibrated_valid(cal_seq_calibrated_valid),
    .cal_seq_calibrated_tag  (cal_seq_calibrated_tag),
    .sample_take             (sample_take),
    .held_q                  (held_q),
    .drain_q                 (drain_q),
    .held_tag                (held_sample_q.tag),
    .col_write               (col_write),
    .col_tag                 (llr_cal_col.tag),
    .pair_read               (pair_read),
    .pair_first              (pair_first),
    .region_en               (region_en),
    .region_we               (region_we),
    .count_restart           (count_restart),
    .counts_state_q          (counts_state_q),
    .counts_tag              (counts_sample_q.tag),
    .verdict_success         (verdict_success),
    .add_take                (add_take),
    .sample_drop             (sample_drop),
    .held_ended              (held_ended),
    .counts_ended            (counts_ended),
    .ended_status            (seq_out_cmd.cpl.status),
    .hand_pending_q          (hand_pending_q),
    .hand_stage_s3           (hand_stages_q[0]),
    .hand                    (hand),
    .add_queued_q            (add_queued_q),
    .add_fire                (add_fire),
    .add_done                (add_done),
    .clear_fire              (clear_fire),
    .fit_fire                (hist_fit_rd_valid && hist_fit_rd_ready)
);
