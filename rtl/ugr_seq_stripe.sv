module ugr_seq_stripe
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission
    input  logic          admit_valid,
    input  tag_t          admit_tag,
    input  stripe_role_e  admit_role,
    input  stripe_slot_t  admit_stripe,
    input  slot_t         admit_slot,
    input  logic          admit_aborted,
    input  logic          admit_refused,
    input  logic          admit_rebuild_req,
    input  code_cfg_vec_t code_slot_cfg,
    output logic          admit_refuse,
    output logic          admit_rebuild,

    // stripe slots
    input stripe_status_vec_t xor_slot_status,
    input tag_vec_t           xor_seq_bound,
    input logic               xor_seq_check_valid,
    input stripe_check_t      xor_seq_check,

    // drains taken and assisted decodes sent
    input logic drain_valid,
    input tag_t drain_tag,
    input logic assist_valid,
    input tag_t assist_tag,

    // per-tag state
    output tag_vec_t                    member,
    output tag_vec_t                    has_role,
    output tag_vec_t                    assist_want,
    output tag_vec_t                    crc_zero_page,
    output stripe_slot_t [NUM_TAGS-1:0] stripe_slot_q,
    output tag_vec_t                    rebuild_q,
    output tag_vec_t                    assisted_q,
    output tag_vec_t                    break_slot,
    output tag_vec_t                    stripe_error
);

  stripe_role_e [NUM_TAGS-1:0] role_q;
  tag_vec_t                    drained_q;
  tag_vec_t                    error_q;
  tag_vec_t                    admit_hit;
  tag_vec_t                    check_hit;
  tag_vec_t                    drain_hit;
  tag_vec_t                    assist_hit;
  logic                        admit_admitted;
  logic                        admit_mismatch;

  // C check of a target against its slot
  assign admit_admitted = !admit_aborted && !admit_refused;
  assign admit_mismatch = admit_admitted && admit_role == ROLE_TARGET &&
      code_slot_cfg[admit_slot].cols != xor_slot_status[admit_stripe].cols;

  assign admit_refuse = !admit_aborted && (admit_refused || admit_mismatch);
  assign admit_rebuild = admit_admitted && admit_rebuild_req && !admit_mismatch;

  assign admit_hit = tag_bit(admit_valid, admit_tag);
  assign check_hit = tag_bit(xor_seq_check_valid && xor_seq_check.stripe_error, xor_seq_check.tag);
  assign drain_hit = tag_bit(drain_valid, drain_tag);
  assign assist_hit = tag_bit(assist_valid, assist_tag);

  // fields captured at admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_q        <= {NUM_TAGS{ROLE_NONE}};
      stripe_slot_q <= '0;
      rebuild_q     <= '0;
    end else if (admit_valid) begin
      role_q[admit_tag]        <= admit_role;
      stripe_slot_q[admit_tag] <= admit_stripe;
      rebuild_q[admit_tag]     <= admit_admitted && admit_rebuild_req;
    end
  end

  // outcome of the member check, the drain and the assisted decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q    <= '0;
      drained_q  <= '0;
      assisted_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          error_q[t]    <= admit_refuse;
          drained_q[t]  <= 1'b0;
          assisted_q[t] <= 1'b0;
        end else begin
          if (check_hit[t]) begin
            error_q[t] <= 1'b1;
          end
          if (drain_hit[t]) begin
            drained_q[t] <= 1'b1;
          end
          if (assist_hit[t]) begin
            assisted_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // A member that ends without a drain (ERASED, or its last read failed) breaks its slot. The
  // completion stage drops both flags for an ABORTED job.
  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      member[t] = role_q[t] == ROLE_MEMBER || role_q[t] == ROLE_PARITY;
      has_role[t] = role_q[t] != ROLE_NONE;
      assist_want[t] = role_q[t] == ROLE_TARGET && !rebuild_q[t];
      crc_zero_page[t] = role_q[t] == ROLE_PARITY && xor_seq_bound[t] &&
          !xor_slot_status[stripe_slot_q[t]].expected[0];
      break_slot[t] = member[t] && !drained_q[t];
      stripe_error[t] = error_q[t] || break_slot[t];
    end
  end

endmodule
