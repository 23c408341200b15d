module ugr_track_est_chk
  import ugr_pkg::*;
#(
    parameter int unsigned RECORD_W = 2 * NUM_LEVELS * OFFSET_W + BIT_COUNT_W + 2 * SYN_WEIGHT_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic est_ready,
    input logic est_accept,

    input logic obs_valid_s1,
    input logic obs_valid_s2,
    input tag_t obs_tag_s2,
    input logic obs_fresh_s2,
    input logic [RECORD_W-1:0] obs_merged,

    input logic est_valid_s2,
    input tag_t est_tag_s2,
    input logic est_live_s2,

    input logic [RECORD_W-1:0] base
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

  // every tag's record as the observations so far have left it
  logic [RECORD_W-1:0] shadow[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (obs_valid_s2) begin
      shadow[obs_tag_s2] <= obs_merged;
    end
  end

  // a record whose write is still in flight is read through the forwarding paths
  ugr_track_est_merge_reads_current :
  assert property (obs_valid_s2 && !obs_fresh_s2 |-> base == shadow[obs_tag_s2]);

  ugr_track_est_estimate_reads_current :
  assert property (est_valid_s2 && est_live_s2 |-> base == shadow[est_tag_s2]);

  ugr_track_est_observation_read_first :
  assert property (!(obs_valid_s1 && est_accept) && !(obs_valid_s1 && est_ready));

  ugr_track_est_one_read_per_cycle :
  assert property (!(obs_valid_s2 && est_valid_s2));

endmodule

bind ugr_track_est ugr_track_est_chk #(
    .RECORD_W(RECORD_W)
) u_ugr_track_est_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .est_ready   (est_ready),
    .est_accept  (est_accept),
    .obs_valid_s1(obs_valid_s1),
    .obs_valid_s2(obs_valid_s2),
    .obs_tag_s2  (obs_s2.tag),
    .obs_fresh_s2(obs_s2.fresh),
    .obs_merged  (obs_merged),
    .est_valid_s2(est_valid_s2),
    .est_tag_s2  (est_tag_s2),
    .est_live_s2 (est_live_s2),
    .base        (base)
);
