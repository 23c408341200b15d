module ugr_sbuf_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    input logic        [NUM_CHANS-1:0]                   sense_tvalid,
    input logic        [NUM_CHANS-1:0]                   sense_tready,
    input logic        [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata,
    input read_id_t    [NUM_CHANS-1:0]                   sense_tid,
    input sense_user_t [NUM_CHANS-1:0]                   sense_tuser,
    input logic        [NUM_CHANS-1:0]                   sense_tlast,

    input logic [ SEG_COUNT_W-1:0] sbuf_intake_free_segs,
    input logic                    intake_sbuf_reserve_valid,
    input logic [PLANE_SEGS_W-1:0] intake_sbuf_reserve_segs,
    input tag_t                    intake_sbuf_reserve_tag,

    input logic                       seq_sbuf_read_valid,
    input tag_t                       seq_sbuf_read_tag,
    input logic                       seq_sbuf_read_to_soft,
    input logic     [SOFT_SLOT_W-1:0] seq_sbuf_read_soft_slot,
    input logic                       seq_sbuf_release_valid,
    input tag_t                       seq_sbuf_release_tag,
    input tag_vec_t                   sbuf_seq_plane_ready,

    input logic         bf_sbuf_rd_valid,
    input sbuf_rd_req_t bf_sbuf_rd_req,
    input logic         sbuf_bf_rd_ready,
    input logic         sbuf_llr_rd_valid,

    input logic        [ SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    input logic                          seq_sbuf_slot_claim_valid,
    input soft_claim_t                   seq_sbuf_slot_claim,
    input logic                          ms_sbuf_slot_release_valid,
    input logic        [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot,
    input logic                          walk_start_valid,
    input tag_t                          walk_start_tag,

    input logic         ms_sbuf_soft_rd_valid,
    input logic         sbuf_ms_soft_rd_ready,
    input soft_rd_req_t ms_sbuf_soft_rd_req,
    input logic         sbuf_llr_soft_rsp_valid,

    input logic [ NUM_CHANS-1:0] lane_gnt,
    input logic [ NUM_CHANS-1:0] line_req,
    input logic                  write_valid,
    input logic [ GEN_BANKS-1:0] rd_bank_en,
    input logic [ GEN_BANKS-1:0] soft_gen_rd_en,
    input logic [ GEN_BANKS-1:0] lane_bank_en,
    input logic [ GEN_BANKS-1:0] bank_write_en,
    input logic [SOFT_SLOTS-1:0] merge_rd_en,
    input logic [SOFT_SLOTS-1:0] merge_wr_en,
    input logic [SOFT_SLOTS-1:0] soft_rd_en
);

  logic armed;
  logic edge_seen;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The closed-port check also runs while rst_n is low, so it is armed by the first edge alone.
  ugr_chk_arm u_arm_edge (
      .clk  (clk),
      .rst_n(1'b1),
      .armed(edge_seen)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  localparam int unsigned RD_COUNT_W = 8;
  localparam int unsigned SLOT_COUNT_W = $clog2(SOFT_SLOTS + 1);

  logic [  RD_COUNT_W-1:0] rd_in_flight;
  logic [  RD_COUNT_W-1:0] soft_in_flight;
  logic [  SOFT_SLOTS-1:0] held;
  tag_t [  SOFT_SLOTS-1:0] owner;
  logic [SLOT_COUNT_W-1:0] held_count;
  logic [  SOFT_SLOTS-1:0] claim_hit;
  logic [  SOFT_SLOTS-1:0] release_hit;
  logic                    released_q;
  tag_t                    released_tag_q;

  // sense ports
  for (genvar port = 0; port < NUM_CHANS; port++) begin : g_port
    ugr_sbuf_sense_hold :
    assert property (sense_tvalid[port] && !sense_tready[port] |=> sense_tvalid[port] && $stable(
        {sense_tdata[port], sense_tid[port], sense_tuser[port], sense_tlast[port]}
    ));

    ugr_sbuf_sense_closed_in_init :
    assert property (disable iff (!edge_seen) !top_init_done |-> !sense_tready[port]);
  end

  // reservations
  ugr_sbuf_reserve_fits :
  assert property (intake_sbuf_reserve_valid |-> intake_sbuf_reserve_segs != 0 &&
      32'(intake_sbuf_reserve_segs) <= PLANE_SEGS_MAX &&
      SEG_COUNT_W'(intake_sbuf_reserve_segs) <= sbuf_intake_free_segs);

  // plane ready
  ugr_sbuf_read_plane_ready :
  assert property (seq_sbuf_read_valid |-> sbuf_seq_plane_ready[seq_sbuf_read_tag]);

  ugr_sbuf_reserve_plane_not_ready :
  assert property (intake_sbuf_reserve_valid |-> !sbuf_seq_plane_ready[intake_sbuf_reserve_tag]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q     <= 1'b0;
      released_tag_q <= '0;
    end else if (seq_sbuf_release_valid || released_q) begin
      released_q     <= seq_sbuf_release_valid;
      released_tag_q <= seq_sbuf_release_tag;
    end
  end

  ugr_sbuf_release_plane_not_ready :
  assert property (released_q |-> !sbuf_seq_plane_ready[released_tag_q]);

  // plane reads
  ugr_sbuf_rd_hold :
  assert property (bf_sbuf_rd_valid && !sbuf_bf_rd_ready |=> bf_sbuf_rd_valid && $stable(
      bf_sbuf_rd_req
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_in_flight <= '0;
    end else if ((bf_sbuf_rd_valid && sbuf_bf_rd_ready) || sbuf_llr_rd_valid) begin
      rd_in_flight <= rd_in_flight + RD_COUNT_W'(bf_sbuf_rd_valid && sbuf_bf_rd_ready) -
          RD_COUNT_W'(sbuf_llr_rd_valid);
    end
  end

  ugr_sbuf_rd_response_requested :
  assert property (sbuf_llr_rd_valid |-> rd_in_flight != 0);

  // write lane and banks
  ugr_sbuf_lane_onehot :
  assert property ($onehot0(lane_gnt));

  ugr_sbuf_lane_requested :
  assert property ((lane_gnt & ~line_req) == '0);

  ugr_sbuf_one_write :
  assert property ($onehot0(bank_write_en));

  ugr_sbuf_write_has_bank :
  assert property (write_valid |-> $onehot(lane_bank_en));

  ugr_sbuf_bank_single_access :
  assert property ((rd_bank_en & lane_bank_en) == '0 && (soft_gen_rd_en & lane_bank_en) == '0 &&
      (soft_gen_rd_en & rd_bank_en) == '0);

  ugr_sbuf_soft_bank_single_access :
  assert property ((merge_rd_en & merge_wr_en) == '0 && (soft_rd_en & (merge_rd_en | merge_wr_en)) == '0);

  // soft slots: the checker keeps its own owners from the claims and releases
  always_comb begin
    for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
      claim_hit[slot] = seq_sbuf_slot_claim_valid &&
          seq_sbuf_slot_claim.soft_slot == SOFT_SLOT_W'(slot);
      release_hit[slot] = held[slot] &&
          ((ms_sbuf_slot_release_valid && ms_sbuf_slot_release_slot == SOFT_SLOT_W'(slot)) ||
           (walk_start_valid && owner[slot] == walk_start_tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      owner <= '0;
      held_count <= '0;
    end else if (claim_hit != '0 || release_hit != '0) begin
      for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
        if (claim_hit[slot]) begin
          held[slot]  <= 1'b1;
          owner[slot] <= seq_sbuf_slot_claim.tag;
        end else if (release_hit[slot]) begin
          held[slot] <= 1'b0;
        end
      end
      held_count <= held_count + SLOT_COUNT_W'($countones(
          claim_hit
      )) - SLOT_COUNT_W'($countones(
          release_hit & ~claim_hit
      ));
    end
  end

  ugr_sbuf_slot_count :
  assert property (SLOT_COUNT_W'($countones(
      sbuf_seq_slot_free
  )) + held_count == SLOT_COUNT_W'(SOFT_SLOTS));

  ugr_sbuf_slot_free_matches :
  assert property (sbuf_seq_slot_free == ~held);

  ugr_sbuf_slot_claim_free :
  assert property (seq_sbuf_slot_claim_valid |-> sbuf_seq_slot_free[seq_sbuf_slot_claim.soft_slot]);

  ugr_sbuf_slot_release_held :
  assert property (ms_sbuf_slot_release_valid |-> !sbuf_seq_slot_free[ms_sbuf_slot_release_slot]);

  ugr_sbuf_strobe_read_slot :
  assert property (seq_sbuf_read_valid && seq_sbuf_read_to_soft |-> held[seq_sbuf_read_soft_slot] &&
      owner[seq_sbuf_read_soft_slot] == seq_sbuf_read_tag);

  // soft column reads
  ugr_sbuf_soft_rd_hold :
  assert property (ms_sbuf_soft_rd_valid && !sbuf_ms_soft_rd_ready |=> ms_sbuf_soft_rd_valid && $stable(
      ms_sbuf_soft_rd_req
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_in_flight <= '0;
    end else if ((ms_sbuf_soft_rd_valid && sbuf_ms_soft_rd_ready) || sbuf_llr_soft_rsp_valid) begin
      soft_in_flight <= soft_in_flight +
          RD_COUNT_W'(ms_sbuf_soft_rd_valid && sbuf_ms_soft_rd_ready) -
          RD_COUNT_W'(sbuf_llr_soft_rsp_valid);
    end
  end

  ugr_sbuf_soft_rsp_requested :
  assert property (sbuf_llr_soft_rsp_valid |-> soft_in_flight != 0);

endmodule

bind ugr_sbuf ugr_sbuf_chk u_ugr_sbuf_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .top_init_done             (top_init_done),
    .sense_tvalid              (sense_tvalid),
    .sense_tready              (sense_tready),
    .sense_tdata               (sense_tdata),
    .sense_tid                 (sense_tid),
    .sense_tuser               (sense_tuser),
    .sense_tlast               (sense_tlast),
    .sbuf_intake_free_segs     (sbuf_intake_free_segs),
    .intake_sbuf_reserve_valid (intake_sbuf_reserve_valid),
    .intake_sbuf_reserve_segs  (intake_sbuf_reserve.segs),
    .intake_sbuf_reserve_tag   (intake_sbuf_reserve.tag),
    .seq_sbuf_read_valid       (seq_sbuf_read_valid),
    .seq_sbuf_read_tag         (seq_sbuf_read.id.tag),
    .seq_sbuf_read_to_soft     (seq_sbuf_read.to_soft),
    .seq_sbuf_read_soft_slot   (seq_sbuf_read.soft_slot),
    .seq_sbuf_release_valid    (seq_sbuf_release_valid),
    .seq_sbuf_release_tag      (seq_sbuf_release_tag),
    .sbuf_seq_plane_ready      (sbuf_seq_plane_ready),
    .bf_sbuf_rd_valid          (bf_sbuf_rd_valid),
    .bf_sbuf_rd_req            (bf_sbuf_rd_req),
    .sbuf_bf_rd_ready          (sbuf_bf_rd_ready),
    .sbuf_llr_rd_valid         (sbuf_llr_rd_valid),
    .sbuf_seq_slot_free        (sbuf_seq_slot_free),
    .seq_sbuf_slot_claim_valid (seq_sbuf_slot_claim_valid),
    .seq_sbuf_slot_claim       (seq_sbuf_slot_claim),
    .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
    .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot),
    .walk_start_valid          (walk_start_valid),
    .walk_start_tag            (walk_start_tag),
    .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
    .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
    .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
    .sbuf_llr_soft_rsp_valid   (sbuf_llr_soft_rsp_valid),
    .lane_gnt                  (lane_gnt),
    .line_req                  (line_req),
    .write_valid               (write_valid),
    .rd_bank_en                (rd_bank_en),
    .soft_gen_rd_en            (soft_gen_rd_en),
    .lane_bank_en              (lane_bank_en),
    .bank_write_en             (bank_write_en),
    .merge_rd_en               (merge_rd_en),
    .merge_wr_en               (merge_wr_en),
    .soft_rd_en                (soft_rd_en)
);
