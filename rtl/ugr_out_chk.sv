module ugr_out_chk
  import ugr_pkg::*;
#(
    parameter int unsigned JOBS        = 8,
    parameter int unsigned WFIFO_DEPTH = 4
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic      [                OUT_SLOTS-1:0]                         out_verify_slot_free,
    input logic                                                              verify_out_alloc_valid,
    input out_slot_t                                                         verify_out_alloc_slot,
    input logic                                                              seq_out_cmd_valid,
    input out_cmd_t                                                          seq_out_cmd,
    input logic                                                              out_seq_cmd_ready,
    input logic                                                              axi_awvalid,
    input logic                                                              axi_awready,
    input logic      [               AXI_ADDR_W-1:0]                         axi_awaddr,
    input logic      [                AXI_LEN_W-1:0]                         axi_awlen,
    input logic                                                              axi_wvalid,
    input logic                                                              axi_wready,
    input logic      [               AXI_DATA_W-1:0]                         axi_wdata,
    input logic                                                              axi_wlast,
    input logic      [                NUM_CHANS-1:0]                         cpl_valid,
    input logic      [                NUM_CHANS-1:0]                         cpl_ready,
    input cpl_t      [                NUM_CHANS-1:0]                         cpl_data,
    input logic      [$clog2(AXI_OUTSTANDING+1)-1:0]                         outstanding_q,
    input logic                                                              b_job_done,
    input logic                                                              cmd_no_data_take,
    input logic                                                              tail_en,
    input logic      [           $clog2(JOBS+1)-1:0]                         job_count,
    input logic                                                              wfifo_push,
    input logic                                                              w_fire,
    input logic      [    $clog2(WFIFO_DEPTH+1)-1:0]                         wfifo_count_q,
    input logic      [                NUM_CHANS-1:0]                         cfifo_push,
    input logic      [                NUM_CHANS-1:0]                         cfifo_pop,
    input logic      [                NUM_CHANS-1:0][$clog2(NUM_TAGS+1)-1:0] cfifo_count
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

  // write job queue and w fifo
  ugr_out_job_queue_bound :
  assert property (32'(job_count) <= JOBS);

  ugr_out_job_queue_room :
  assert property (tail_en |-> 32'(job_count) < JOBS);

  ugr_out_job_queue_underflow :
  assert property (b_job_done |-> job_count != '0);

  ugr_out_wfifo_bound :
  assert property (32'(wfifo_count_q) <= WFIFO_DEPTH);

  ugr_out_wfifo_room :
  assert property (wfifo_push && !w_fire |-> 32'(wfifo_count_q) < WFIFO_DEPTH);

  ugr_out_wfifo_underflow :
  assert property (w_fire |-> wfifo_count_q != '0);

  // completion ports and queues
  for (genvar ch = 0; ch < NUM_CHANS; ch++) begin : g_chan
    ugr_out_cpl_queue_bound :
    assert property (32'(cfifo_count[ch]) <= NUM_TAGS);

    ugr_out_cpl_queue_room :
    assert property (cfifo_push[ch] && !cfifo_pop[ch] |-> 32'(cfifo_count[ch]) < NUM_TAGS);

    ugr_out_cpl_queue_underflow :
    assert property (cfifo_pop[ch] |-> cfifo_count[ch] != '0);

    ugr_out_cpl_hold :
    assert property (cpl_valid[ch] && !cpl_ready[ch] |=> cpl_valid[ch] && $stable(cpl_data[ch]));
  end

endmodule

bind ugr_out ugr_out_chk #(
    .JOBS       (JOBS),
    .WFIFO_DEPTH(WFIFO_DEPTH)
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
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl_data(cpl_data),
    .outstanding_q(outstanding_q),
    .b_job_done(b_job_done),
    .cmd_no_data_take(cmd_no_data_take),
    .tail_en(tail_en),
    .job_count(job_count),
    .wfifo_push(wfifo_push),
    .w_fire(w_fire),
    .wfifo_count_q(wfifo_count_q),
    .cfifo_push(cfifo_push),
    .cfifo_pop(cfifo_pop),
    .cfifo_count({
      g_chan[3].cfifo_count_q,
      g_chan[2].cfifo_count_q,
      g_chan[1].cfifo_count_q,
      g_chan[0].cfifo_count_q
    })
);
