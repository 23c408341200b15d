module ugr_out_chk
  import ugr_pkg::*;
#(
    parameter int unsigned JOBS   = 8,
    parameter int unsigned BURSTS = 9
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic      [                OUT_SLOTS-1:0] out_verify_slot_free,
    input logic                                      verify_out_alloc_valid,
    input out_slot_t                                 verify_out_alloc_slot,
    input logic                                      seq_out_cmd_valid,
    input out_cmd_t                                  seq_out_cmd,
    input logic                                      out_seq_cmd_ready,
    input logic                                      axi_awvalid,
    input logic                                      axi_awready,
    input logic      [               AXI_ADDR_W-1:0] axi_awaddr,
    input logic      [                AXI_LEN_W-1:0] axi_awlen,
    input logic                                      axi_wvalid,
    input logic                                      axi_wready,
    input logic      [               AXI_DATA_W-1:0] axi_wdata,
    input logic                                      axi_wlast,
    input logic                                      axi_bvalid,
    input logic                                      axi_bready,
    input logic      [                NUM_CHANS-1:0] cpl_valid,
    input logic      [                NUM_CHANS-1:0] cpl_ready,
    input cpl_t      [                NUM_CHANS-1:0] cpl_data,
    input logic      [$clog2(AXI_OUTSTANDING+1)-1:0] outstanding_q,
    input logic                                      b_job_done,
    input logic                                      cmd_no_data_take,
    input logic                                      job_tail_en,
    input logic      [           $clog2(JOBS+1)-1:0] job_count_q
);

  localparam int unsigned JOB_W = $clog2(JOBS);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic cmd_handshake;

  assign aw_handshake  = axi_awvalid && axi_awready;
  assign w_handshake   = axi_wvalid && axi_wready;
  assign b_handshake   = axi_bvalid && axi_bready;
  assign cmd_handshake = seq_out_cmd_valid && out_seq_cmd_ready;

  // handshake shadows
  int unsigned             bursts_open_q;
  int unsigned             w_beats_owed_q;
  int unsigned             b_responses_q;
  int unsigned             jobs_open_q;
  int unsigned             cpl_owed_q        [NUM_CHANS];
  chan_t                   job_chan_q        [     JOBS];
  logic        [JOB_W-1:0] job_head_q;
  logic        [JOB_W-1:0] job_tail_q;
  logic                    b_answers_burst;
  logic                    shadow_job_done;
  int unsigned             w_beats_addressed;

  // A response with no burst open is dropped by the unit, and the shadow drops it too.
  assign b_answers_burst   = b_handshake && bursts_open_q != 0;
  assign shadow_job_done   = b_answers_burst && b_responses_q == BURSTS - 1;
  assign w_beats_addressed = aw_handshake ? 32'(axi_awlen) + 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q  <= 0;
      w_beats_owed_q <= 0;
      b_responses_q  <= 0;
      jobs_open_q    <= 0;
      job_head_q     <= '0;
      job_tail_q     <= '0;
      for (int ch = 0; ch < NUM_CHANS; ch++) cpl_owed_q[ch] <= 0;
    end else begin
      bursts_open_q  <= bursts_open_q + 32'(aw_handshake) - 32'(b_answers_burst);
      w_beats_owed_q <= w_beats_owed_q + w_beats_addressed - 32'(w_handshake);
      if (b_answers_burst) begin
        b_responses_q <= shadow_job_done ? 0 : b_responses_q + 1;
      end
      jobs_open_q <= jobs_open_q + 32'(cmd_handshake && seq_out_cmd.write_data)
          - 32'(shadow_job_done);
      if (cmd_handshake && seq_out_cmd.write_data) begin
        job_chan_q[job_tail_q] <= seq_out_cmd.chan;
        job_tail_q <= job_tail_q + 1'b1;
      end
      if (shadow_job_done) begin
        job_head_q <= job_head_q + 1'b1;
      end
      for (int ch = 0; ch < NUM_CHANS; ch++) begin
        cpl_owed_q[ch] <= cpl_owed_q[ch]
            + 32'(cmd_handshake && !seq_out_cmd.write_data && seq_out_cmd.chan == chan_t'(ch))
            + 32'(shadow_job_done && job_chan_q[job_head_q] == chan_t'(ch))
            - 32'(cpl_valid[ch] && cpl_ready[ch]);
      end
    end
  end

  // axi manager rules
  ugr_out_aw_hold :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid && $stable({axi_awaddr, axi_awlen}));

  ugr_out_w_hold :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid && $stable({axi_wdata, axi_wlast}));

  ugr_out_outstanding_limit :
  assert property (32'(outstanding_q) <= AXI_OUTSTANDING);

  ugr_out_open_bursts_limit :
  assert property (bursts_open_q <= AXI_OUTSTANDING);

  ugr_out_w_beat_addressed :
  assert property (axi_wvalid |-> w_beats_owed_q != 0);

  // slots and commands
  ugr_out_alloc_free_slot :
  assert property (verify_out_alloc_valid |-> out_verify_slot_free[verify_out_alloc_slot]);

  ugr_out_data_needs_slot :
  assert property (seq_out_cmd_valid && seq_out_cmd.write_data |-> seq_out_cmd.slot_valid);

  ugr_out_cmd_hold :
  assert property (seq_out_cmd_valid && !out_seq_cmd_ready |=> seq_out_cmd_valid && $stable(
      seq_out_cmd
  ));

  ugr_out_one_queue_write :
  assert property (!(b_job_done && cmd_no_data_take));

  // write job queue
  ugr_out_job_queue_bound :
  assert property (32'(job_count_q) <= JOBS);

  ugr_out_job_queue_room :
  assert property (job_tail_en |-> 32'(job_count_q) < JOBS);

  ugr_out_job_done_on_last_response :
  assert property (b_job_done == shadow_job_done);

  ugr_out_job_done_has_job :
  assert property (b_job_done |-> jobs_open_q != 0);

  // completion ports
  for (genvar ch = 0; ch < NUM_CHANS; ch++) begin : g_chan
    ugr_out_cpl_queued :
    assert property (cpl_valid[ch] |-> cpl_owed_q[ch] != 0);

    ugr_out_cpl_hold :
    assert property (cpl_valid[ch] && !cpl_ready[ch] |=> cpl_valid[ch] && $stable(cpl_data[ch]));
  end

endmodule

bind ugr_out ugr_out_chk #(
    .JOBS  (JOBS),
    .BURSTS(BURSTS)
) u_ugr_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .out_verify_slot_free(out_verify_slot_free),
    .verify_out_alloc_valid(verify_out_alloc_valid),
    .verify_out_alloc_slot(verify_out_alloc_slot),
    .seq_out_cmd_valid(seq_out_cmd_valid),
    .seq_out_cmd(seq_out_cmd),
    .out_seq_cmd_ready(out_seq_cmd_ready),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_awaddr(axi_awaddr),
    .axi_awlen(axi_awlen),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_wdata(axi_wdata),
    .axi_wlast(axi_wlast),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl_data(cpl_data),
    .outstanding_q(outstanding_q),
    .b_job_done(b_job_done),
    .cmd_no_data_take(cmd_no_data_take),
    .job_tail_en(job_tail_en),
    .job_count_q(job_count_q)
);
