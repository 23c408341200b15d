module ugr_seq_slot
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tag_vec_t [NUM_TAGS-1:0] elders,
    input tag_vec_t                intake_abort_vec,
    input logic                    admit_valid,
    input tag_t                    admit_tag,
    input tag_vec_t                slot_want,

    input  logic        [SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    output logic                         seq_sbuf_slot_claim_valid,
    output soft_claim_t                  seq_sbuf_slot_claim,

    output tag_vec_t                                 slot_held_q,
    output logic     [NUM_TAGS-1:0][SOFT_SLOT_W-1:0] soft_slot_q
);

  tag_vec_t                      req_vec;
  logic                          pick_valid;
  tag_vec_t                      pick;
  tag_t                          pick_tag;
  logic                          take;
  logic        [SOFT_SLOT_W-1:0] free_slot;
  logic                          claim_valid_q;
  soft_claim_t                   claim_q;
  tag_vec_t                      admit_hit;
  tag_vec_t                      claim_hit;

  assign req_vec = slot_want & ~slot_held_q & ~intake_abort_vec;

  ugr_seq_pick u_pick (
      .req        (req_vec),
      .elders     (elders),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_tag  (pick_tag)
  );

  always_comb begin
    free_slot = '0;
    for (int s = SOFT_SLOTS - 1; s >= 0; s--) begin
      if (sbuf_seq_slot_free[s]) begin
        free_slot = SOFT_SLOT_W'(s);
      end
    end
  end

  // The free vector shows a claim only from the cycle after it, so a second claim waits one cycle.
  assign take = pick_valid && sbuf_seq_slot_free != '0 && !claim_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= 1'b0;
      claim_q       <= '0;
    end else if (claim_valid_q || take) begin
      claim_valid_q     <= take;
      claim_q.tag       <= pick_tag;
      claim_q.soft_slot <= free_slot;
    end
  end

  // the claim names the tag by number, so the one-hot grant is not needed
  logic unused_pick;
  assign unused_pick               = ^pick;

  assign seq_sbuf_slot_claim_valid = claim_valid_q;
  assign seq_sbuf_slot_claim       = claim_q;

  assign admit_hit                 = tag_bit(admit_valid, admit_tag);
  assign claim_hit                 = tag_bit(claim_valid_q, claim_q.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q <= '0;
      soft_slot_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          slot_held_q[t] <= 1'b0;
        end else if (claim_hit[t]) begin
          slot_held_q[t] <= 1'b1;
          soft_slot_q[t] <= claim_q.soft_slot;
        end
      end
    end
  end

endmodule
