module ugr_ms_chk
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ports
    input logic          seq_ms_req_valid,
    input logic          ms_seq_req_ready,
    input ms_req_t       seq_ms_req,
    input logic          ms_seq_result_valid,
    input logic          seq_ms_result_ready,
    input dec_result_t   ms_seq_result,
    input code_cfg_vec_t code_slot_cfg,
    input logic          ms_llr_table_valid,
    input llr_rd_req_t   ms_llr_table_req,
    input logic          ms_sbuf_soft_rd_valid,
    input logic          sbuf_ms_soft_rd_ready,
    input soft_rd_req_t  ms_sbuf_soft_rd_req,
    input logic          llr_ms_col_valid,
    input soft_col_t     llr_ms_col,
    input logic          ms_verify_dec_valid,
    input logic          verify_ms_dec_ready,
    input dec_pair_t     ms_verify_dec,

    // set pool
    input set_state_e [          MS_SETS-1:0] set_state_q,
    input ms_req_t    [          MS_SETS-1:0] set_job_q,
    input set_t                               load_set_q,
    input set_t                               dec_set_q,
    input set_t                               drain_set_q,
    input logic                               load_idle,
    input logic                               dec_idle,
    input logic                               drain_idle,
    input logic       [$clog2(MS_SETS+1)-1:0] queue_count,
    input logic                               res_drains,
    input logic                               drain_start
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!armed);
  default clocking @(posedge clk);
  endclocking

  logic res_fire;
  logic dec_fire;
  logic req_fire;
  logic [COL_W-1:0] col_next_q;
  logic [$clog2(MS_SETS+1)-1:0] open_q;
  tag_vec_t drain_ok_q;
  tag_vec_t converged_q;
  tag_vec_t tag_always_q;
  pair_stripe_t [NUM_TAGS-1:0] tag_stripe_q;
  pair_t drain_pair_q;

  assign res_fire = ms_seq_result_valid && seq_ms_result_ready;
  assign dec_fire = ms_verify_dec_valid && verify_ms_dec_ready;

  // handshakes
  ugr_ms_req_stable :
  assert property (seq_ms_req_valid && !ms_seq_req_ready |=> seq_ms_req_valid && $stable(
      seq_ms_req
  ));

  ugr_ms_result_stable :
  assert property (ms_seq_result_valid && !seq_ms_result_ready |=> ms_seq_result_valid && $stable(
      ms_seq_result
  ));

  ugr_ms_soft_stable :
  assert property (ms_sbuf_soft_rd_valid && !sbuf_ms_soft_rd_ready |=> ms_sbuf_soft_rd_valid && $stable(
      ms_sbuf_soft_rd_req
  ));

  ugr_ms_drain_stable :
  assert property (ms_verify_dec_valid && !verify_ms_dec_ready |=> ms_verify_dec_valid && $stable(
      ms_verify_dec
  ));

  // open requests
  assign req_fire = seq_ms_req_valid && ms_seq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (req_fire || res_fire) begin
      open_q <= open_q + ($clog2(MS_SETS + 1))'(req_fire) - ($clog2(MS_SETS + 1))'(res_fire);
    end
  end

  ugr_ms_open_sets :
  assert property (open_q <= ($clog2(
      MS_SETS + 1
  ))'(MS_SETS) && (!ms_seq_result_valid || open_q != '0));

  // soft columns of the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_next_q <= '0;
    end else if (llr_ms_col_valid) begin
      col_next_q <= llr_ms_col.last ? '0 : llr_ms_col.col + 1'b1;
    end
  end

  ugr_ms_col_order :
  assert property (llr_ms_col_valid |-> llr_ms_col.col == col_next_q && !$isunknown(
      llr_ms_col
  ) &&
      llr_ms_col.last == (llr_ms_col.col == code_slot_cfg[set_job_q[load_set_q].slot].cols - 1'b1));

  ugr_ms_col_expected :
  assert property (llr_ms_col_valid |-> !load_idle && set_state_q[load_set_q] == SET_LOAD &&
      llr_ms_col.tag == set_job_q[load_set_q].tag);

  ugr_ms_table_idle :
  assert property (ms_llr_table_valid |-> !ms_sbuf_soft_rd_valid);

  llr_rd_req_t table_expected;

  assign table_expected = '{
          slot: set_job_q[load_set_q].slot,
          ptype: set_job_q[load_set_q].ptype,
          bucket: set_job_q[load_set_q].bucket,
          assist: set_job_q[load_set_q].assist
      };

  ugr_ms_table_request :
  assert property (ms_llr_table_valid |-> ms_llr_table_req == table_expected);

  // result fields
  ugr_ms_result_fields :
  assert property (ms_seq_result_valid |-> !(ms_seq_result.converged && ms_seq_result.aborted) &&
      !ms_seq_result.clean && !ms_seq_result.erased &&
      (!ms_seq_result.aborted || (ms_seq_result.iterations == '0 &&
                                  ms_seq_result.corrected_bits == '0)));

  // a commit refuses a limit of 0, so a decode runs 1 to 63 iterations
  ugr_ms_limit_nonzero :
  assert property (req_fire |-> code_slot_cfg[seq_ms_req.slot].ms_iter_limit != '0);

  ugr_ms_result_iterations :
  assert property (ms_seq_result_valid && !ms_seq_result.aborted |-> ms_seq_result.iterations != '0);

  // request flags per tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_always_q <= '0;
      tag_stripe_q <= '0;
    end else if (req_fire) begin
      tag_always_q[seq_ms_req.tag] <= seq_ms_req.drain_always;
      tag_stripe_q[seq_ms_req.tag] <= seq_ms_req.stripe;
    end
  end

  // a drain is owed exactly when a converged or drain-always result was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ok_q  <= '0;
      converged_q <= '0;
    end else if (res_fire || dec_fire) begin
      if (dec_fire && ms_verify_dec.last) begin
        drain_ok_q[ms_verify_dec.tag] <= 1'b0;
      end
      if (res_fire && (ms_seq_result.converged || tag_always_q[ms_seq_result.tag]) &&
          !ms_seq_result.aborted) begin
        drain_ok_q[ms_seq_result.tag]  <= 1'b1;
        converged_q[ms_seq_result.tag] <= ms_seq_result.converged;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pair_q <= '0;
    end else if (dec_fire) begin
      drain_pair_q <= ms_verify_dec.last ? '0 : ms_verify_dec.pair + 1'b1;
    end
  end

  ugr_ms_drain_converged :
  assert property (ms_verify_dec_valid |-> drain_ok_q[ms_verify_dec.tag]);

  ugr_ms_drain_outcome :
  assert property (ms_verify_dec_valid |-> ms_verify_dec.converged == converged_q[ms_verify_dec.tag]);

  ugr_ms_drain_stripe :
  assert property (ms_verify_dec_valid |-> ms_verify_dec.stripe == tag_stripe_q[ms_verify_dec.tag]);

  ugr_ms_drain_order :
  assert property (ms_verify_dec_valid |-> ms_verify_dec.pair == drain_pair_q);

  ugr_ms_drain_last :
  assert property (ms_verify_dec_valid |-> ms_verify_dec.last ==
      (ms_verify_dec.pair == pair_t'((code_slot_cfg[ms_verify_dec.slot].cols - 1'b1) >> 1)));

  // set ownership
  ugr_ms_dec_owner :
  assert property (!dec_idle |-> set_state_q[dec_set_q] == SET_DEC);

  ugr_ms_drain_owner :
  assert property (!drain_idle |-> set_state_q[drain_set_q] == SET_DRAIN);

  ugr_ms_load_owner :
  assert property (!load_idle |-> set_state_q[load_set_q] == SET_LOAD);

  // drain queue
  ugr_ms_queue_bound :
  assert property (32'(queue_count) <= MS_SETS);

  ugr_ms_queue_room :
  assert property (res_fire && res_drains && !drain_start |-> 32'(queue_count) < MS_SETS);

  ugr_ms_queue_underflow :
  assert property (drain_start |-> queue_count != '0);

endmodule

bind ugr_ms ugr_ms_chk u_ms_chk (.*);
