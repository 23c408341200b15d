module ugr_track
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic track_init_done,

    input logic          [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift,
    input est_cfg_vec_t                           regs_track_est_cfg,
    input code_cfg_vec_t                          code_slot_cfg,

    input  logic regs_track_clear,
    output logic track_regs_clear_busy,

    input  logic         seq_track_lookup_valid,
    output logic         track_seq_lookup_ready,
    input  hist_lookup_t seq_track_lookup,

    output logic      track_seq_lookup_rsp_valid,
    output hist_rsp_t track_seq_lookup_rsp,

    input  logic         seq_track_update_valid,
    output logic         track_seq_update_ready,
    input  hist_update_t seq_track_update,

    input logic         seq_track_observe_valid,
    input est_observe_t seq_track_observe,

    input  logic     seq_track_est_valid,
    output logic     track_seq_est_ready,
    input  est_req_t seq_track_est,

    output logic     track_seq_est_rsp_valid,
    output est_rsp_t track_seq_est_rsp
);

  logic ports_open_q;
  logic lookup_accept;

  // requests are refused in reset and until the first clock edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else if (!ports_open_q) begin
      ports_open_q <= 1'b1;
    end
  end

  assign lookup_accept = seq_track_lookup_valid && track_seq_lookup_ready;

  ugr_track_hist u_hist (
      .clk         (clk),
      .rst_n       (rst_n),
      .ports_open  (ports_open_q),
      .init_done   (track_init_done),
      .group_shift (regs_track_group_shift),
      .clear_req   (regs_track_clear),
      .clear_busy  (track_regs_clear_busy),
      .lookup_valid(seq_track_lookup_valid),
      .lookup_ready(track_seq_lookup_ready),
      .lookup      (seq_track_lookup),
      .rsp_valid   (track_seq_lookup_rsp_valid),
      .rsp         (track_seq_lookup_rsp),
      .update_valid(seq_track_update_valid),
      .update_ready(track_seq_update_ready),
      .update      (seq_track_update)
  );

  ugr_track_est u_est (
      .clk          (clk),
      .rst_n        (rst_n),
      .ports_open   (ports_open_q),
      .est_cfg      (regs_track_est_cfg),
      .slot_cfg     (code_slot_cfg),
      .lookup_accept(lookup_accept),
      .lookup_tag   (seq_track_lookup.tag),
      .observe_valid(seq_track_observe_valid),
      .observe      (seq_track_observe),
      .est_valid    (seq_track_est_valid),
      .est_ready    (track_seq_est_ready),
      .est          (seq_track_est),
      .est_rsp_valid(track_seq_est_rsp_valid),
      .est_rsp      (track_seq_est_rsp)
  );

endmodule
