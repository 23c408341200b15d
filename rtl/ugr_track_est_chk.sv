module ugr_track_est_chk
  import ugr_pkg::*;
#(
    parameter int unsigned RECORD_W = 107
) (
    input logic clk,
    input logic rst_n,

    input logic est_ready,
    input logic est_accept,

    input logic valid_o1,
    input logic valid_o2,
    input tag_t tag_o2,
    input logic fresh_o2,
    input logic [RECORD_W-1:0] merged,

    input logic valid_e2,
    input tag_t tag_e2,
    input logic live_e2,

    input logic [RECORD_W-1:0] base
);

  // every tag's record as the observations so far have left it
  logic [RECORD_W-1:0] shadow[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (valid_o2) begin
      shadow[tag_o2] <= merged;
    end
  end

  // a record whose write is still in flight is read through the forwarding paths
  ugr_track_est_observe_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_o2 && !fresh_o2 |-> base == shadow[tag_o2]);

  ugr_track_est_estimate_coherent :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_e2 && live_e2 |-> base == shadow[tag_e2]);

  ugr_track_est_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid_o1 && est_accept) && !(valid_o1 && est_ready));

  ugr_track_est_read_stage_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_o2 && valid_e2));

endmodule

bind ugr_track_est ugr_track_est_chk #(
    .RECORD_W(RECORD_W)
) u_ugr_track_est_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .est_ready (est_ready),
    .est_accept(est_accept),
    .valid_o1  (valid_o1),
    .valid_o2  (valid_o2),
    .tag_o2    (obs_o2.tag),
    .fresh_o2  (obs_o2.fresh),
    .merged    (merged),
    .valid_e2  (valid_e2),
    .tag_e2    (tag_e2),
    .live_e2   (live_e2),
    .base      (base)
);
