module ugr_regs_stripe
  import ugr_pkg::*;
(
    // apb side
    input  logic                  apb_stripe_open_write,
    input  logic                  apb_stripe_close_write,
    input  logic [  STRIPE_W-1:0] apb_stripe_slot,
    input  logic [APB_DATA_W-1:0] apb_stripe_wdata,
    output logic                  stripe_apb_open_refused,
    output logic [APB_DATA_W-1:0] stripe_apb_open_rdata,
    output logic [APB_DATA_W-1:0] stripe_apb_status_rdata,

    // ugr_xor
    input  stripe_status_vec_t               xor_slot_status,
    output logic                             regs_xor_open_valid,
    output stripe_open_t                     regs_xor_open,
    output logic               [STRIPES-1:0] regs_xor_close,

    // ugr_intake
    input logic [STRIPES-1:0] intake_regs_stripe_held
);

  // The count field cannot hold more than the members of a stripe, so only N = 0 is out of range.
  if ((1 << UGR_STRIPE_OPEN_COUNT_W) - 1 > STRIPE_MEMBERS_MAX) begin : g_bad_count_field
    $error("STRIPE_OPEN count field holds more than %0d members", STRIPE_MEMBERS_MAX);
  end

  stripe_status_t                      status;
  logic           [STRIPE_COUNT_W-1:0] open_count;
  logic                                unused;

  // the column count is for ugr_seq, and the upper write bits name no field
  assign unused = ^{status.cols, apb_stripe_wdata};

  assign status = xor_slot_status[apb_stripe_slot];
  assign open_count = apb_stripe_wdata[UGR_STRIPE_OPEN_COUNT_LSB+:UGR_STRIPE_OPEN_COUNT_W];

  // A job accepted in the cycle before the access is bound in the access cycle and counts in live
  // only after it, so its bind refuses the open too. Otherwise a member of the old opening would be
  // counted in the new one.
  // A request presented in the cycle before the access with the generation this open would give
  // refuses it too, because once accepted it would bind to the new opening.
  assign stripe_apb_open_refused = (status.state != STRIPE_FREE) || (status.live != '0) ||
      status.binding || intake_regs_stripe_held[apb_stripe_slot] || (open_count == '0);

  // Open and close go out in the access cycle, so a request accepted in that cycle still sees
  // the slot as it was and every later one sees the change.
  assign regs_xor_open_valid = apb_stripe_open_write;
  assign regs_xor_open = '{slot: apb_stripe_slot, expected: open_count};
  assign regs_xor_close = apb_stripe_close_write ?
      apb_stripe_wdata[UGR_STRIPE_CLOSE_SLOTS_LSB+:UGR_STRIPE_CLOSE_SLOTS_W] : '0;

  // read data
  always_comb begin
    stripe_apb_open_rdata = '0;
    stripe_apb_open_rdata[UGR_STRIPE_OPEN_GENERATION_LSB+:UGR_STRIPE_OPEN_GENERATION_W] =
        status.generation;
  end

  always_comb begin
    stripe_apb_status_rdata = '0;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_STATE_LSB+:UGR_STRIPE_STATUS_STATE_W] = status.state;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_TARGET_LSB] = status.target;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_GENERATION_LSB+:UGR_STRIPE_STATUS_GENERATION_W] =
        status.generation;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_EXPECTED_LSB+:UGR_STRIPE_STATUS_EXPECTED_W] =
        status.expected;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_ACCUMULATED_LSB+:UGR_STRIPE_STATUS_ACCUMULATED_W] =
        status.accumulated;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_FAILED_LSB+:UGR_STRIPE_STATUS_FAILED_W] =
        status.failed;
    stripe_apb_status_rdata[UGR_STRIPE_STATUS_LIVE_LSB+:UGR_STRIPE_STATUS_LIVE_W] = status.live;
  end

endmodule
