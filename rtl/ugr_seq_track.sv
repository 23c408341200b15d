module ugr_seq_track
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission
    input logic               admit_valid,
    input logic               admit_real,
    input tag_t               admit_tag,
    input logic [  DIE_W-1:0] admit_die,
    input logic [BLOCK_W-1:0] admit_block,
    input logic [PTYPE_W-1:0] admit_ptype,

    // job state
    input slot_t    [NUM_TAGS-1:0]              slot_q,
    input logic     [NUM_TAGS-1:0][PTYPE_W-1:0] ptype_q,
    input tag_vec_t                             enter_t_hit,

    // reads and decode results
    input logic                        read_fire_valid,
    input tag_t                        read_fire_tag,
    input offsets_t                    read_fire_offsets,
    input logic                        result_valid,
    input tag_t                        result_tag,
    input logic     [ BIT_COUNT_W-1:0] result_ones,
    input logic     [SYN_WEIGHT_W-1:0] result_syndrome_weight,

    // offsets for the issue pipeline
    output logic     hist_wr_valid,
    output tag_t     hist_wr_tag,
    output offsets_t hist_wr_offsets,
    output logic     est_wr_valid,
    output tag_t     est_wr_tag,
    output offsets_t est_wr_offsets,
    output tag_vec_t offsets_wait,
    output tag_vec_t observed_q,

    // ugr_track
    output logic         seq_track_lookup_valid,
    input  logic         track_seq_lookup_ready,
    output hist_lookup_t seq_track_lookup,
    input  logic         track_seq_lookup_rsp_valid,
    input  hist_rsp_t    track_seq_lookup_rsp,
    output logic         seq_track_observe_valid,
    output est_observe_t seq_track_observe,
    output logic         seq_track_est_valid,
    input  logic         track_seq_est_ready,
    output est_req_t     seq_track_est,
    input  logic         track_seq_est_rsp_valid,
    input  est_rsp_t     track_seq_est_rsp
);

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [PTYPE_W-1:0] ptype;
  } key_t;

  tag_vec_t admit_hit;
  tag_vec_t admit_real_hit;

  assign admit_hit      = tag_bit(admit_valid, admit_tag);
  assign admit_real_hit = tag_bit(admit_real, admit_tag);

  // history lookup of every admitted job
  tag_vec_t     lookup_due_q;
  tag_vec_t     hist_wait_q;
  tag_vec_t     lookup_pick;
  logic         lookup_take;
  tag_vec_t     lookup_take_hit;
  logic         l1_valid_q;
  tag_t         l1_tag_q;
  key_t         l1_key;
  key_t         admit_key;
  logic         lookup_valid_q;
  hist_lookup_t lookup_q;
  logic         lookup_fire;
  tag_vec_t     lookup_rsp_hit;

  assign admit_key.die   = admit_die;
  assign admit_key.block = admit_block;
  assign admit_key.ptype = admit_ptype;

  assign lookup_pick     = first_set(lookup_due_q);
  assign lookup_take     = !l1_valid_q && !lookup_valid_q && lookup_pick != '0;
  assign lookup_take_hit = lookup_take ? lookup_pick : '0;
  assign lookup_fire     = lookup_valid_q && track_seq_lookup_ready;
  assign lookup_rsp_hit  = tag_bit(track_seq_lookup_rsp_valid, track_seq_lookup_rsp.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
      l1_tag_q   <= '0;
    end else if (l1_valid_q || lookup_take) begin
      l1_valid_q <= lookup_take;
      l1_tag_q   <= tag_of(lookup_pick);
    end
  end

  ugr_ram_1r1w #(
      .WIDTH($bits(key_t)),
      .DEPTH(NUM_TAGS)
  ) u_key_ram (
      .clk    (clk),
      .rd_en  (lookup_take),
      .rd_addr(tag_of(lookup_pick)),
      .rd_data(l1_key),
      .wr_en  (admit_real),
      .wr_addr(admit_tag),
      .wr_data(admit_key)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_q       <= '0;
    end else if (l1_valid_q || lookup_fire) begin
      lookup_valid_q <= l1_valid_q;
      lookup_q.tag   <= l1_tag_q;
      lookup_q.die   <= l1_key.die;
      lookup_q.block <= l1_key.block;
      lookup_q.ptype <= l1_key.ptype;
    end
  end

  assign seq_track_lookup_valid = lookup_valid_q;
  assign seq_track_lookup       = lookup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_due_q <= '0;
      hist_wait_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          lookup_due_q[t] <= admit_real_hit[t];
          hist_wait_q[t]  <= admit_real_hit[t];
        end else begin
          if (lookup_take_hit[t]) begin
            lookup_due_q[t] <= 1'b0;
          end
          if (lookup_rsp_hit[t]) begin
            hist_wait_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  assign hist_wr_valid   = track_seq_lookup_rsp_valid;
  assign hist_wr_tag     = track_seq_lookup_rsp.tag;
  assign hist_wr_offsets = track_seq_lookup_rsp.hit ? track_seq_lookup_rsp.offsets : '0;

  // observations of stage H and R decodes
  logic                            o2_valid_q;
  tag_t                            o2_tag_q;
  logic         [ BIT_COUNT_W-1:0] o2_ones_q;
  logic         [SYN_WEIGHT_W-1:0] o2_syndrome_q;
  offsets_t                        o2_offsets;
  tag_vec_t                        o2_hit;
  logic                            observe_valid_q;
  est_observe_t                    observe_q;

  ugr_ram_1r1w #(
      .WIDTH($bits(offsets_t)),
      .DEPTH(NUM_TAGS)
  ) u_read_ram (
      .clk    (clk),
      .rd_en  (result_valid),
      .rd_addr(result_tag),
      .rd_data(o2_offsets),
      .wr_en  (read_fire_valid),
      .wr_addr(read_fire_tag),
      .wr_data(read_fire_offsets)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o2_valid_q    <= 1'b0;
      o2_tag_q      <= '0;
      o2_ones_q     <= '0;
      o2_syndrome_q <= '0;
    end else if (o2_valid_q || result_valid) begin
      o2_valid_q    <= result_valid;
      o2_tag_q      <= result_tag;
      o2_ones_q     <= result_ones;
      o2_syndrome_q <= result_syndrome_weight;
    end
  end

  assign o2_hit = tag_bit(o2_valid_q, o2_tag_q);

  // the first observation of a job, whatever its stage, drops what the tag held before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observe_valid_q <= 1'b0;
      observe_q       <= '0;
    end else if (observe_valid_q || o2_valid_q) begin
      observe_valid_q           <= o2_valid_q;
      observe_q.tag             <= o2_tag_q;
      observe_q.first           <= !observed_q[o2_tag_q];
      observe_q.offsets         <= o2_offsets;
      observe_q.ones            <= o2_ones_q;
      observe_q.syndrome_weight <= o2_syndrome_q;
    end
  end

  assign seq_track_observe_valid = observe_valid_q;
  assign seq_track_observe       = observe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          observed_q[t] <= 1'b0;
        end else if (o2_hit[t]) begin
          observed_q[t] <= 1'b1;
        end
      end
    end
  end

  // Estimate requests wait until no observation is in flight, so that ugr_track has taken the
  // last observation of the job at least two cycles before its request.
  tag_vec_t est_due_q;
  tag_vec_t est_wait_q;
  tag_vec_t est_pick;
  logic     est_take;
  tag_vec_t est_take_hit;
  logic     s1_valid_q;
  tag_t     s1_tag_q;
  logic     s1_skip;
  tag_vec_t s1_skip_hit;
  logic     est_valid_q;
  est_req_t est_q;
  logic     est_fire;
  tag_vec_t est_rsp_hit;

  assign est_pick = first_set(est_due_q);
  assign est_take = !s1_valid_q && !est_valid_q && !o2_valid_q && !observe_valid_q &&
      est_pick != '0;
  assign est_take_hit = est_take ? est_pick : '0;
  assign est_fire = est_valid_q && track_seq_est_ready;
  assign est_rsp_hit = tag_bit(track_seq_est_rsp_valid, track_seq_est_rsp.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_tag_q   <= '0;
    end else if (s1_valid_q || est_take) begin
      s1_valid_q <= est_take;
      s1_tag_q   <= tag_of(est_pick);
    end
  end

  // a job with no observation reads at zero offsets and asks for no estimate
  assign s1_skip     = s1_valid_q && !observed_q[s1_tag_q];
  assign s1_skip_hit = tag_bit(s1_skip, s1_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_q <= 1'b0;
      est_q       <= '0;
    end else if ((s1_valid_q && !s1_skip) || est_fire) begin
      est_valid_q <= s1_valid_q && !s1_skip;
      est_q.tag   <= s1_tag_q;
      est_q.slot  <= slot_q[s1_tag_q];
      est_q.ptype <= ptype_q[s1_tag_q];
    end
  end

  assign seq_track_est_valid = est_valid_q;
  assign seq_track_est       = est_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_due_q  <= '0;
      est_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          est_due_q[t]  <= 1'b0;
          est_wait_q[t] <= 1'b0;
        end else if (enter_t_hit[t]) begin
          est_due_q[t] <= 1'b1;
        end else if (est_take_hit[t]) begin
          est_due_q[t]  <= 1'b0;
          est_wait_q[t] <= 1'b1;
        end else if (s1_skip_hit[t] || est_rsp_hit[t]) begin
          est_wait_q[t] <= 1'b0;
        end
      end
    end
  end

  assign est_wr_valid   = track_seq_est_rsp_valid;
  assign est_wr_tag     = track_seq_est_rsp.tag;
  assign est_wr_offsets = track_seq_est_rsp.offsets;

  assign offsets_wait   = lookup_due_q | hist_wait_q | est_due_q | est_wait_q;

endmodule
