module ugr_intake_chk
  import ugr_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [  NUM_CHANS-1:0]             req_valid,
    input logic          [  NUM_CHANS-1:0]             req_ready,
    input req_t          [  NUM_CHANS-1:0]             req_data,
    input logic                                        regs_epoch_valid,
    input logic          [SEG_COUNT_W-1:0]             sbuf_intake_free_segs,
    input logic                                        intake_sbuf_reserve_valid,
    input sbuf_reserve_t                               intake_sbuf_reserve,
    input logic                                        intake_seq_admit_valid,
    input job_t                                        intake_seq_admit_job,
    input logic                                        intake_regs_admit_valid,
    input tag_vec_t                                    out_intake_tag_free,
    input logic                                        insert,
    input req_t                                        s1_req,
    input logic          [  NUM_CHANS-1:0]             pop,
    input tag_vec_t                                    inflight_q,
    input tag_vec_t                                    admitted_q,
    input tag_vec_t                                    abort_q,
    input logic          [  NUM_CHANS-1:0]             head_valid,
    input logic          [  NUM_CHANS-1:0]             head_aborted,
    input tag_t          [  NUM_CHANS-1:0]             head,
    input logic                                        admit,
    input tag_t                                        admit_tag_id,
    input logic          [        TAG_W:0]             order_count_q,
    input logic                                        order_push,
    input logic                                        order_pop,
    input logic                                        order_close,
    input chan_t                                       order_head_chan,
    input logic          [  NUM_CHANS-1:0][LIVE_W-1:0] count,
    input logic          [  NUM_CHANS-1:0][LIVE_W-1:0] aborted_q
);

  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else if (!checking_q) begin
      checking_q <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!checking_q);

  // acceptance and admission rates
  ugr_intake_one_accept :
  assert property ($onehot0(req_valid & req_ready));

  ugr_intake_one_admit :
  assert property ($onehot0(pop));

  ugr_intake_pop_admits :
  assert property ((pop != '0) == admit);

  ugr_intake_order_bounded :
  assert property (32'(order_count_q) <= NUM_TAGS);

  ugr_intake_order_room :
  assert property (order_push && (32'(order_count_q) == NUM_TAGS) |-> order_pop || order_close);

  ugr_intake_order_matches_queue :
  assert property (order_pop |-> head_valid[order_head_chan] && !head_aborted[order_head_chan]);

  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_port
    ugr_intake_req_hold :
    assert property (req_valid[chan] && !req_ready[chan] |=> req_valid[chan] && $stable(
        req_data[chan]
    ));
  end

  ugr_intake_ready_needs_valid :
  assert property ((req_ready & ~req_valid) == '0);

  // tag table
  ugr_intake_alloc_once :
  assert property (insert |-> !inflight_q[s1_req.tag]);

  ugr_intake_admit_once :
  assert property (admit |-> inflight_q[admit_tag_id] && !admitted_q[admit_tag_id]);

  ugr_intake_admit_output :
  assert property (admit |=> intake_seq_admit_valid && (intake_seq_admit_job.req.tag == $past(
      admit_tag_id
  )));

  ugr_intake_admit_from_decision :
  assert property (intake_seq_admit_valid |-> $past(admit));

  ugr_intake_abort_in_flight :
  assert property ((abort_q & ~inflight_q) == '0);

  ugr_intake_admitted_in_flight :
  assert property ((admitted_q & ~inflight_q) == '0);

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    ugr_intake_free_in_flight :
    assert property (out_intake_tag_free[tag] |-> inflight_q[tag] && admitted_q[tag]);
  end

  // admission
  ugr_intake_admit_room :
  assert property (intake_sbuf_reserve_valid |-> regs_epoch_valid &&
      (sbuf_intake_free_segs >= SEG_COUNT_W'(intake_sbuf_reserve.segs)));

  ugr_intake_admit_live :
  assert property (intake_regs_admit_valid == (intake_seq_admit_valid &&
                                               !intake_seq_admit_job.aborted));

  ugr_intake_reserve_with_live :
  assert property (intake_sbuf_reserve_valid == intake_regs_admit_valid);

  ugr_intake_reserve_tag :
  assert property (intake_sbuf_reserve_valid |->
      intake_sbuf_reserve.tag == intake_seq_admit_job.req.tag);

  // fields that only pass through
  logic unused;
  assign unused = ^{intake_seq_admit_job, s1_req};

  // channel queues
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_chan
    tag_t head_tag;
    assign head_tag = head[chan];

    ugr_intake_queue_bounded :
    assert property (32'(count[chan]) <= NUM_TAGS);

    ugr_intake_aborted_prefix :
    assert property (aborted_q[chan] <= count[chan]);

    ugr_intake_head_waiting :
    assert property (head_valid[chan] |-> inflight_q[head_tag] && !admitted_q[head_tag]);

    ugr_intake_head_abort_bit :
    assert property (head_valid[chan] |-> head_aborted[chan] == abort_q[head_tag]);
  end

endmodule

bind ugr_intake ugr_intake_chk u_ugr_intake_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .req_valid                (req_valid),
    .req_ready                (req_ready),
    .req_data                 (req_data),
    .regs_epoch_valid         (regs_epoch_valid),
    .sbuf_intake_free_segs    (sbuf_intake_free_segs),
    .intake_sbuf_reserve_valid(intake_sbuf_reserve_valid),
    .intake_sbuf_reserve      (intake_sbuf_reserve),
    .intake_seq_admit_valid   (intake_seq_admit_valid),
    .intake_seq_admit_job     (intake_seq_admit_job),
    .intake_regs_admit_valid  (intake_regs_admit_valid),
    .out_intake_tag_free      (out_intake_tag_free),
    .insert                   (insert),
    .s1_req                   (s1_req),
    .pop                      (pop),
    .inflight_q               (inflight_q),
    .admitted_q               (admitted_q),
    .abort_q                  (abort_q),
    .head_valid               (head_valid),
    .head_aborted             (head_aborted),
    .head                     (head),
    .admit                    (admit),
    .admit_tag_id             (admit_tag_id),
    .order_count_q            (order_count_q),
    .order_push               (order_push),
    .order_pop                (order_pop),
    .order_close              (order_close),
    .order_head_chan          (order_head_chan),
    .count                    (count),
    .aborted_q                (aborted_q)
);
