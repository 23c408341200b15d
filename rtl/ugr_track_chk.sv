module ugr_track_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic track_init_done,
    input logic track_regs_clear_busy,

    input logic         seq_track_lookup_valid,
    input logic         track_seq_lookup_ready,
    input hist_lookup_t seq_track_lookup,
    input logic         track_seq_lookup_rsp_valid,
    input hist_rsp_t    track_seq_lookup_rsp,

    input logic         seq_track_update_valid,
    input logic         track_seq_update_ready,
    input hist_update_t seq_track_update,

    input logic     seq_track_est_valid,
    input logic     track_seq_est_ready,
    input est_req_t seq_track_est,
    input logic     track_seq_est_rsp_valid,
    input est_rsp_t track_seq_est_rsp
);

  localparam int unsigned EST_LATENCY = 5;
  localparam int unsigned LOOKUPS_MAX = 4;
  localparam int unsigned QUEUE_W = $clog2(LOOKUPS_MAX);
  localparam int unsigned COUNT_W = QUEUE_W + 1;

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  logic lookup_accept;
  logic update_accept;
  logic est_accept;

  assign lookup_accept = seq_track_lookup_valid && track_seq_lookup_ready;
  assign update_accept = seq_track_update_valid && track_seq_update_ready;
  assign est_accept = seq_track_est_valid && track_seq_est_ready;

  // requests held until taken
  ugr_track_lookup_held :
  assert property (seq_track_lookup_valid && !track_seq_lookup_ready |=>
    seq_track_lookup_valid && $stable(
      seq_track_lookup
  ));

  ugr_track_update_held :
  assert property (seq_track_update_valid && !track_seq_update_ready |=>
    seq_track_update_valid && $stable(
      seq_track_update
  ));

  ugr_track_est_held :
  assert property (seq_track_est_valid && !track_seq_est_ready |=> seq_track_est_valid && $stable(
      seq_track_est
  ));

  ugr_track_one_history_op :
  assert property (!(lookup_accept && update_accept));

  ugr_track_update_before_lookup :
  assert property (seq_track_update_valid |-> !track_seq_lookup_ready);

  // one lookup response per lookup, in lookup order
  tag_t               lookup_tags  [LOOKUPS_MAX];
  logic [QUEUE_W-1:0] lookup_head;
  logic [QUEUE_W-1:0] lookup_tail;
  logic [COUNT_W-1:0] lookups_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_head  <= '0;
      lookup_tail  <= '0;
      lookups_open <= '0;
    end else if (lookup_accept || track_seq_lookup_rsp_valid) begin
      lookup_tail <= lookup_tail + QUEUE_W'(lookup_accept);
      lookup_head <= lookup_head + QUEUE_W'(track_seq_lookup_rsp_valid);
      lookups_open <= lookups_open + COUNT_W'(lookup_accept) - COUNT_W'(track_seq_lookup_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_accept) begin
      lookup_tags[lookup_tail] <= seq_track_lookup.tag;
    end
  end

  ugr_track_lookup_rsp_in_order :
  assert property (track_seq_lookup_rsp_valid |-> lookups_open != '0 &&
    track_seq_lookup_rsp.tag == lookup_tags[lookup_head]);

  ugr_track_lookups_open_limit :
  assert property (lookups_open <= COUNT_W'(LOOKUPS_MAX));

  ugr_track_miss_zero_offsets :
  assert property (track_seq_lookup_rsp_valid && !track_seq_lookup_rsp.hit |->
    track_seq_lookup_rsp.offsets == '0);

  // estimates after a fixed delay
  ugr_track_est_rsp_latency :
  assert property (est_accept |-> ##EST_LATENCY track_seq_est_rsp_valid &&
    track_seq_est_rsp.tag == $past(
      seq_track_est.tag, EST_LATENCY
  ));

  ugr_track_est_rsp_requested :
  assert property (track_seq_est_rsp_valid |-> $past(est_accept, EST_LATENCY));

  // initialization
  ugr_track_init_done_stays :
  assert property (track_init_done |=> track_init_done);

  ugr_track_busy_until_init :
  assert property (!track_init_done |-> track_regs_clear_busy);

  // estimate offsets are compared by the testbench reference
  logic unused_est_offsets;
  assign unused_est_offsets = ^track_seq_est_rsp.offsets;

endmodule

bind ugr_track ugr_track_chk u_ugr_track_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .track_init_done           (track_init_done),
    .track_regs_clear_busy     (track_regs_clear_busy),
    .seq_track_lookup_valid    (seq_track_lookup_valid),
    .track_seq_lookup_ready    (track_seq_lookup_ready),
    .seq_track_lookup          (seq_track_lookup),
    .track_seq_lookup_rsp_valid(track_seq_lookup_rsp_valid),
    .track_seq_lookup_rsp      (track_seq_lookup_rsp),
    .seq_track_update_valid    (seq_track_update_valid),
    .track_seq_update_ready    (track_seq_update_ready),
    .seq_track_update          (seq_track_update),
    .seq_track_est_valid       (seq_track_est_valid),
    .track_seq_est_ready       (track_seq_est_ready),
    .seq_track_est             (seq_track_est),
    .track_seq_est_rsp_valid   (track_seq_est_rsp_valid),
    .track_seq_est_rsp         (track_seq_est_rsp)
);
