module ugr_seq_dispatch
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tag_vec_t [NUM_TAGS-1:0] elders,
    input tag_vec_t                intake_abort_vec,

    // fields written at admission
    input logic                admit_real,
    input tag_t                admit_tag,
    input age_t                admit_age,
    input logic [BUCKET_W-1:0] admit_bucket,

    // job state
    input tag_vec_t                                 in_dec_want,
    input tag_vec_t                                 in_stage_h,
    input tag_vec_t                                 in_stage_s,
    input chan_t    [NUM_TAGS-1:0]                  chan_q,
    input slot_t    [NUM_TAGS-1:0]                  slot_q,
    input logic     [NUM_TAGS-1:0][    PTYPE_W-1:0] ptype_q,
    input logic     [NUM_TAGS-1:0][SOFT_SLOT_W-1:0] soft_slot_q,

    // stripe state
    input stripe_status_vec_t                xor_slot_status,
    input tag_vec_t                          member,
    input tag_vec_t                          assist_want,
    input tag_vec_t                          crc_zero_page,
    input stripe_slot_t       [NUM_TAGS-1:0] stripe_slot_q,
    input tag_vec_t                          rebuild_q,

    // events for the job state
    output tag_vec_t dispatch_hit,
    output tag_vec_t fire_hit,
    output logic     assist_fire,
    output tag_t     assist_fire_tag,

    // decoders
    output logic    seq_bf_req_valid,
    output bf_req_t seq_bf_req,
    input  logic    bf_seq_req_ready,
    output logic    seq_ms_req_valid,
    output ms_req_t seq_ms_req,
    input  logic    ms_seq_req_ready,

    // exact rebuilds
    output logic         seq_xor_rebuild_valid,
    output rebuild_req_t seq_xor_rebuild,
    input  logic         xor_seq_rebuild_ready
);

  typedef struct packed {
    logic [BUCKET_W-1:0] bucket;
    age_t                age;
  } dispatch_ram_t;

  tag_vec_t                           req_vec;
  logic                               pick_valid;
  tag_vec_t                           pick;
  tag_t                               pick_tag;
  logic                               idle;
  logic                               d1_valid_q;
  tag_t                               d1_tag_q;
  logic                               d2_valid_q;
  tag_t                               d2_tag_q;
  logic                               d2_soft;
  dispatch_ram_t                      d2_ram;
  dispatch_ram_t                      admit_ram;
  logic                               bf_valid_q;
  bf_req_t                            bf_req_q;
  logic                               bf_fire;
  logic                               ms_valid_q;
  ms_req_t                            ms_req_q;
  logic                               ms_fire;
  logic                               d2_rebuild;
  pair_stripe_t                       d2_stripe;
  assist_t                            d2_assist;
  logic          [STRIPE_COUNT_W-1:0] d2_failed;
  logic                               rebuild_valid_q;
  rebuild_req_t                       rebuild_req_q;
  logic                               rebuild_fire;
  tag_vec_t                           decoder_fire_hit;

  // each decoder, and the rebuild port, takes a new job only once its request register is empty
  assign req_vec = in_dec_want & ~intake_abort_vec &
      ((rebuild_q & {NUM_TAGS{!rebuild_valid_q}}) |
       (~rebuild_q & in_stage_s & {NUM_TAGS{!ms_valid_q}}) |
       (~rebuild_q & ~in_stage_s & {NUM_TAGS{!bf_valid_q}}));

  ugr_seq_pick u_pick (
      .req        (req_vec),
      .elders     (elders),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_tag  (pick_tag)
  );

  // the load engines take a codeword in tens of cycles, so one dispatch at a time keeps up
  assign idle         = !d1_valid_q && !d2_valid_q;
  assign dispatch_hit = idle ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_tag_q   <= '0;
      d2_valid_q <= 1'b0;
      d2_tag_q   <= '0;
    end else if (d1_valid_q || d2_valid_q || (idle && pick_valid)) begin
      d1_valid_q <= idle && pick_valid;
      d1_tag_q   <= pick_tag;
      d2_valid_q <= d1_valid_q;
      d2_tag_q   <= d1_tag_q;
    end
  end

  assign admit_ram.bucket = admit_bucket;
  assign admit_ram.age    = admit_age;

  ugr_ram_1r1w #(
      .WIDTH($bits(dispatch_ram_t)),
      .DEPTH(NUM_TAGS)
  ) u_age_ram (
      .clk    (clk),
      .rd_en  (d1_valid_q),
      .rd_addr(d1_tag_q),
      .rd_data(d2_ram),
      .wr_en  (admit_real),
      .wr_addr(admit_tag),
      .wr_data(admit_ram)
  );

  assign d2_soft                 = in_stage_s[d2_tag_q];
  assign d2_rebuild              = rebuild_q[d2_tag_q];

  // Only the stage-S decode of a member is certain to be its last, so only that one drains
  // whether or not it converges. Earlier decodes carry the member flag for their converged drain.
  assign d2_stripe.member        = member[d2_tag_q];
  assign d2_stripe.crc_zero_page = crc_zero_page[d2_tag_q];

  // prior of min(m, 4) failed members
  assign d2_failed               = xor_slot_status[stripe_slot_q[d2_tag_q]].failed;

  always_comb begin
    d2_assist = '0;
    if (assist_want[d2_tag_q] && d2_failed != '0) begin
      d2_assist.valid = 1'b1;
      d2_assist.slot = stripe_slot_q[d2_tag_q];
      d2_assist.prior = (d2_failed >= STRIPE_COUNT_W'(PRIORS)) ? PRIOR_SEL_W'(PRIORS - 1) :
          PRIOR_SEL_W'(d2_failed - STRIPE_COUNT_W'(1));
    end
  end

  // bit-flipping decoder
  assign bf_fire = bf_valid_q && bf_seq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid_q <= 1'b0;
      bf_req_q   <= '0;
    end else if ((d2_valid_q && !d2_soft && !d2_rebuild) || bf_fire) begin
      bf_valid_q           <= d2_valid_q && !d2_soft && !d2_rebuild;
      bf_req_q.tag         <= d2_tag_q;
      bf_req_q.chan        <= chan_q[d2_tag_q];
      bf_req_q.slot        <= slot_q[d2_tag_q];
      bf_req_q.age         <= d2_ram.age;
      bf_req_q.erase_check <= in_stage_h[d2_tag_q];
      bf_req_q.stripe      <= d2_stripe;
    end
  end

  assign seq_bf_req_valid = bf_valid_q;
  assign seq_bf_req       = bf_req_q;

  // min-sum decoder
  assign ms_fire          = ms_valid_q && ms_seq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_valid_q <= 1'b0;
      ms_req_q   <= '0;
    end else if ((d2_valid_q && d2_soft) || ms_fire) begin
      ms_valid_q            <= d2_valid_q && d2_soft;
      ms_req_q.tag          <= d2_tag_q;
      ms_req_q.chan         <= chan_q[d2_tag_q];
      ms_req_q.slot         <= slot_q[d2_tag_q];
      ms_req_q.age          <= d2_ram.age;
      ms_req_q.soft_slot    <= soft_slot_q[d2_tag_q];
      ms_req_q.ptype        <= ptype_q[d2_tag_q];
      ms_req_q.bucket       <= d2_ram.bucket;
      ms_req_q.drain_always <= d2_stripe.member;
      ms_req_q.stripe       <= d2_stripe;
      ms_req_q.assist       <= d2_assist;
    end
  end

  assign seq_ms_req_valid = ms_valid_q;
  assign seq_ms_req       = ms_req_q;
  assign assist_fire      = ms_fire && ms_req_q.assist.valid;
  assign assist_fire_tag  = ms_req_q.tag;

  // exact rebuild of a target from its stripe slot
  assign rebuild_fire     = rebuild_valid_q && xor_seq_rebuild_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_valid_q <= 1'b0;
      rebuild_req_q   <= '0;
    end else if ((d2_valid_q && d2_rebuild) || rebuild_fire) begin
      rebuild_valid_q      <= d2_valid_q && d2_rebuild;
      rebuild_req_q.tag    <= d2_tag_q;
      rebuild_req_q.stripe <= stripe_slot_q[d2_tag_q];
      rebuild_req_q.slot   <= slot_q[d2_tag_q];
      rebuild_req_q.age    <= d2_ram.age;
    end
  end

  assign seq_xor_rebuild_valid = rebuild_valid_q;
  assign seq_xor_rebuild = rebuild_req_q;

  assign decoder_fire_hit = tag_bit(bf_fire, bf_req_q.tag) | tag_bit(ms_fire, ms_req_q.tag);
  assign fire_hit = decoder_fire_hit | tag_bit(rebuild_fire, rebuild_req_q.tag);

endmodule
