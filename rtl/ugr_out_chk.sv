module ugr_out_chk
  import ugr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [ OUT_SLOTS-1:0] out_verify_slot_free,
    input logic                       verify_out_alloc_valid,
    input out_slot_t                  verify_out_alloc_slot,
    input logic                       seq_out_cmd_valid,
    input out_cmd_t                   seq_out_cmd,
    input logic                       out_seq_cmd_ready,
    input logic                       axi_awvalid,
    input logic                       axi_awready,
    input logic      [AXI_ADDR_W-1:0] axi_awaddr,
    input logic      [ AXI_LEN_W-1:0] axi_awlen,
    input logic                       axi_wvalid,
    input logic                       axi_wready,
    input logic      [AXI_DATA_W-1:0] axi_wdata,
    input logic                       axi_wlast,
    input logic      [ NUM_CHANS-1:0] cpl_valid,
    input logic      [ NUM_CHANS-1:0] cpl_ready,
    input cpl_t      [ NUM_CHANS-1:0] cpl_data,
    input logic      [           4:0] outstanding_q,
    input logic                       b_job_done,
    input logic                       cmd_no_data_take
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // axi manager rules
  ugr_out_aw_hold :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid && $stable({axi_awaddr, axi_awlen}));

  ugr_out_w_hold :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid && $stable({axi_wdata, axi_wlast}));

  ugr_out_outstanding_limit :
  assert property (32'(outstanding_q) <= AXI_OUTSTANDING);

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

  // completion ports
  for (genvar ch = 0; ch < NUM_CHANS; ch++) begin : g_chan
    ugr_out_cpl_hold :
    assert property (cpl_valid[ch] && !cpl_ready[ch] |=> cpl_valid[ch] && $stable(cpl_data[ch]));
  end

endmodule

bind ugr_out ugr_out_chk u_ugr_out_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .out_verify_slot_free  (out_verify_slot_free),
    .verify_out_alloc_valid(verify_out_alloc_valid),
    .verify_out_alloc_slot (verify_out_alloc_slot),
    .seq_out_cmd_valid     (seq_out_cmd_valid),
    .seq_out_cmd           (seq_out_cmd),
    .out_seq_cmd_ready     (out_seq_cmd_ready),
    .axi_awvalid           (axi_awvalid),
    .axi_awready           (axi_awready),
    .axi_awaddr            (axi_awaddr),
    .axi_awlen             (axi_awlen),
    .axi_wvalid            (axi_wvalid),
    .axi_wready            (axi_wready),
    .axi_wdata             (axi_wdata),
    .axi_wlast             (axi_wlast),
    .cpl_valid             (cpl_valid),
    .cpl_ready             (cpl_ready),
    .cpl_data              (cpl_data),
    .outstanding_q         (outstanding_q),
    .b_job_done            (b_job_done),
    .cmd_no_data_take      (cmd_no_data_take)
);
