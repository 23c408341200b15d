module ugr_intake_fv_tags
  import ugr_pkg::*;
  import ugr_fv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ports of ugr_intake
    input logic      [NUM_CHANS-1:0] req_valid,
    input logic      [NUM_CHANS-1:0] req_ready,
    input req_t      [NUM_CHANS-1:0] req_data,
    input chan_cmd_t                 regs_intake_chan_cmd,
    input logic                      intake_seq_admit_valid,
    input job_t                      intake_seq_admit_job,
    input tag_vec_t                  out_intake_tag_free,

    // completion queued for a live job
    input logic live_dec_valid,
    input tag_t live_dec_tag,

    // model state
    output tag_state_e [NUM_TAGS-1:0] tag_state,
    output chan_t [NUM_TAGS-1:0] tag_chan,
    output slot_t [NUM_TAGS-1:0] tag_slot,
    output tag_vec_t tag_abort,
    output tag_vec_t tag_abort_past,
    output logic [NUM_CHANS-1:0] enabled,
    output logic accept,
    output chan_t accept_chan,
    output req_t accept_req,
    output logic accept_dup,
    output logic lookup_valid,
    output logic lookup_dup,
    output req_t lookup_req,
    output chan_t lookup_chan,
    output tag_vec_t free_past
);

  tag_t admit_tag;

  always_comb begin
    accept_chan = '0;
    for (int chan = NUM_CHANS - 1; chan >= 0; chan--) begin
      if (req_valid[chan] && req_ready[chan]) accept_chan = chan_t'(chan);
    end
  end

  assign accept = (req_valid & req_ready) != '0;
  assign accept_req = req_data[accept_chan];
  assign accept_dup = tag_state[accept_req.tag] != TAG_FREE;
  assign admit_tag = intake_seq_admit_job.req.tag;

  // A tag is waiting from its acceptance, live or done from its admission, done once its
  // completion is queued, and free again at its completion handshake. An admission of a tag that
  // is not waiting leaves the model unchanged, so that it shows up only in the admission checks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) tag_state[tag] <= TAG_FREE;
      tag_chan       <= '0;
      tag_slot       <= '0;
      tag_abort      <= '0;
      tag_abort_past <= '0;
      enabled        <= '0;
      lookup_valid   <= 1'b0;
      lookup_dup     <= 1'b0;
      lookup_req     <= '0;
      lookup_chan    <= '0;
      free_past      <= '0;
    end else begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (accept && !accept_dup && (accept_req.tag == tag_t'(tag))) begin
          tag_state[tag] <= TAG_WAITING;
          tag_chan[tag]  <= accept_chan;
        end
        if (intake_seq_admit_valid && (admit_tag == tag_t'(tag)) &&
            (tag_state[tag] == TAG_WAITING)) begin
          tag_state[tag] <= (intake_seq_admit_job.aborted || intake_seq_admit_job.stripe_refused) ?
              TAG_DONE : TAG_LIVE;
          tag_slot[tag] <= intake_seq_admit_job.epoch.slot;
        end
        if (live_dec_valid && (live_dec_tag == tag_t'(tag))) begin
          tag_state[tag] <= TAG_DONE;
        end
        if (out_intake_tag_free[tag]) begin
          tag_state[tag] <= TAG_FREE;
        end

        // an abort marks every tag of its channel in flight
        if (out_intake_tag_free[tag]) begin
          tag_abort[tag] <= 1'b0;
        end else if ((tag_state[tag] != TAG_FREE) &&
                     regs_intake_chan_cmd.abort_jobs[tag_chan[tag]]) begin
          tag_abort[tag] <= 1'b1;
        end
      end
      tag_abort_past <= tag_abort;

      for (int chan = 0; chan < NUM_CHANS; chan++) begin
        if (regs_intake_chan_cmd.enable[chan]) begin
          enabled[chan] <= 1'b1;
        end else if (regs_intake_chan_cmd.quiesce[chan] || regs_intake_chan_cmd.abort_jobs[chan]) begin
          enabled[chan] <= 1'b0;
        end
      end

      lookup_valid <= accept;
      lookup_dup   <= accept_dup;
      lookup_req   <= accept_req;
      lookup_chan  <= accept_chan;
      free_past    <= out_intake_tag_free;
    end
  end

endmodule
