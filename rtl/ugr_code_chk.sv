module ugr_code_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic code_init_done,

    input logic             regs_code_shadow_valid,
    input code_shadow_req_t regs_code_shadow_req,
    input logic             code_regs_shadow_ready,
    input logic             code_regs_shadow_rvalid,
    input logic             regs_code_compile_valid,
    input slot_t            regs_code_compile_slot,
    input logic             code_regs_compile_done,
    input code_err_e        code_regs_compile_error,
    input code_cfg_vec_t    code_slot_cfg,

    input logic                           bf_code_load_valid,
    input code_col_req_t                  bf_code_load_req,
    input logic          [BF_ENGINES-1:0] bf_code_dec_valid,
    input code_col_req_t [BF_ENGINES-1:0] bf_code_dec_req,
    input logic                           verify_code_valid,
    input code_col_req_t                  verify_code_req,

    input logic            ms_code_layer_valid,
    input code_layer_req_t ms_code_layer_req,
    input layer_slot_t     code_ms_layer
);

  localparam int unsigned READERS = BF_ENGINES + 2;
  localparam int unsigned COMPILE_CYCLES_W = $clog2(CODE_COMPILE_CYCLES_MAX + 1);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // compile outstanding from request to done
  logic                         compile_busy_q;
  slot_t                        compile_slot_q;
  logic  [COMPILE_CYCLES_W-1:0] compile_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compile_busy_q   <= 1'b0;
      compile_slot_q   <= '0;
      compile_cycles_q <= '0;
    end else begin
      if (regs_code_compile_valid) begin
        compile_busy_q   <= 1'b1;
        compile_slot_q   <= regs_code_compile_slot;
        compile_cycles_q <= '0;
      end else if (code_regs_compile_done) begin
        compile_busy_q <= 1'b0;
      end else if (compile_busy_q) begin
        compile_cycles_q <= compile_cycles_q + 1'b1;
      end
    end
  end

  ugr_code_compile_one_at_a_time :
  assert property (regs_code_compile_valid |-> !compile_busy_q);

  ugr_code_compile_done_requested :
  assert property (code_regs_compile_done |-> compile_busy_q);

  ugr_code_compile_in_budget :
  assert property (compile_busy_q |-> 32'(compile_cycles_q) < CODE_COMPILE_CYCLES_MAX);

  ugr_code_compile_error_known :
  assert property (code_regs_compile_done |-> code_regs_compile_error inside {
        CODE_ERR_NONE,
        CODE_ERR_ROWS,
        CODE_ERR_COL_WEIGHT,
        CODE_ERR_LAYER_WEIGHT,
        CODE_ERR_CIRCS,
        CODE_ERR_THRESH,
        CODE_ERR_MS_LIMIT
      });

  // slot settings change only for the compiled slot, and only on success
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_cfg
    ugr_code_cfg_written_on_success :
    assert property (!$stable(
        code_slot_cfg[slot]
    ) |-> code_regs_compile_done && code_regs_compile_error == CODE_ERR_NONE &&
        compile_slot_q == SLOT_W'(slot));
  end

  // shadow port
  logic shadow_take;
  logic read_pending_q;

  assign shadow_take = regs_code_shadow_valid && code_regs_shadow_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_pending_q <= 1'b0;
    else if (shadow_take && !regs_code_shadow_req.write) read_pending_q <= 1'b1;
    else if (code_regs_shadow_rvalid) read_pending_q <= 1'b0;
  end

  ugr_code_shadow_request_held :
  assert property (regs_code_shadow_valid && !code_regs_shadow_ready |=>
      regs_code_shadow_valid && $stable(
      regs_code_shadow_req
  ));

  ugr_code_shadow_one_outstanding :
  assert property (shadow_take |-> !read_pending_q);

  ugr_code_shadow_rvalid_requested :
  assert property (code_regs_shadow_rvalid |-> read_pending_q);

  ugr_code_shadow_closed_while_compiling :
  assert property (compile_busy_q && !code_regs_compile_done |-> !code_regs_shadow_ready);

  ugr_code_shadow_closed_before_init :
  assert property (!code_init_done |-> !code_regs_shadow_ready);

  ugr_code_shadow_entry_in_range :
  assert property (regs_code_shadow_valid && regs_code_shadow_req.sel == CODE_SHADOW_MATRIX |->
      32'(regs_code_shadow_req.row) < ROWS_MAX && 32'(regs_code_shadow_req.col) < COLS_MAX);

  ugr_code_init_done_stays :
  assert property (code_init_done |=> code_init_done);

  // list reads
  logic          [READERS-1:0] list_valid;
  code_col_req_t [READERS-1:0] list_req;

  assign list_valid = {verify_code_valid, bf_code_dec_valid, bf_code_load_valid};
  assign list_req   = {verify_code_req, bf_code_dec_req, bf_code_load_req};

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    ugr_code_list_request_in_range :
    assert property (  list_valid[reader] |->
        32'(list_req[reader].slot) < NUM_SLOTS && 32'(list_req[reader].pair) < PAIRS_MAX);
  end

  // layer list reads
  ugr_code_layer_request_in_range :
  assert property (ms_code_layer_valid |->
      32'(ms_code_layer_req.slot) < NUM_SLOTS && 32'(ms_code_layer_req.index) < CIRCS_MAX);

  // an entry of a compiled slot that is not being recompiled pairs an even with an odd column
  logic [CODE_LIST_LATENCY-1:0] layer_live_q;
  logic [CODE_LIST_LATENCY-1:0][ROW_W-1:0] layer_rows_q;
  logic [CODE_LIST_LATENCY-1:0] layer_head_q;
  logic [CODE_LIST_LATENCY-1:0] layer_tail_q;
  logic layer_live;
  logic layer_head;
  logic layer_tail;

  assign layer_live = ms_code_layer_valid && code_slot_cfg[ms_code_layer_req.slot].rows != '0 &&
      ms_code_layer_req.index < code_slot_cfg[ms_code_layer_req.slot].ms_slots &&
      !(compile_busy_q && compile_slot_q == ms_code_layer_req.slot) &&
      !(regs_code_compile_valid && regs_code_compile_slot == ms_code_layer_req.slot);

  assign layer_head = layer_live && ms_code_layer_req.index == '0;
  assign layer_tail = layer_live &&
      ms_code_layer_req.index == code_slot_cfg[ms_code_layer_req.slot].ms_slots - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_live_q <= '0;
      layer_rows_q <= '0;
      layer_head_q <= '0;
      layer_tail_q <= '0;
    end else begin
      layer_head_q <= {layer_head_q[CODE_LIST_LATENCY-2:0], layer_head};
      layer_tail_q <= {layer_tail_q[CODE_LIST_LATENCY-2:0], layer_tail};
      layer_live_q <= {layer_live_q[CODE_LIST_LATENCY-2:0], layer_live};
      layer_rows_q <= {
        layer_rows_q[CODE_LIST_LATENCY-2:0], code_slot_cfg[ms_code_layer_req.slot].rows
      };
    end
  end

  ugr_code_layer_entry_shape :
  assert property (layer_live_q[CODE_LIST_LATENCY-1] |->
      (code_ms_layer.circ[0].valid || code_ms_layer.circ[1].valid) &&
      (!code_ms_layer.circ[0].valid || !code_ms_layer.circ[0].col[0]) &&
      (!code_ms_layer.circ[1].valid || code_ms_layer.circ[1].col[0]) &&
      code_ms_layer.layer < layer_rows_q[CODE_LIST_LATENCY-1]);

  ugr_code_layer_list_first :
  assert property (layer_head_q[CODE_LIST_LATENCY-1] |-> code_ms_layer.layer_first);

  ugr_code_layer_list_last :
  assert property (layer_tail_q[CODE_LIST_LATENCY-1] |-> code_ms_layer.layer_last);

  ugr_code_ms_slots_bounded :
  assert property (code_regs_compile_done && code_regs_compile_error == CODE_ERR_NONE |->
      2 * 32'(code_slot_cfg[compile_slot_q].ms_slots) >= 32'(code_slot_cfg[compile_slot_q].circs) &&
      code_slot_cfg[compile_slot_q].ms_slots <= code_slot_cfg[compile_slot_q].circs);

endmodule

bind ugr_code ugr_code_chk u_ugr_code_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .code_init_done         (code_init_done),
    .regs_code_shadow_valid (regs_code_shadow_valid),
    .regs_code_shadow_req   (regs_code_shadow_req),
    .code_regs_shadow_ready (code_regs_shadow_ready),
    .code_regs_shadow_rvalid(code_regs_shadow_rvalid),
    .regs_code_compile_valid(regs_code_compile_valid),
    .regs_code_compile_slot (regs_code_compile_slot),
    .code_regs_compile_done (code_regs_compile_done),
    .code_regs_compile_error(code_regs_compile_error),
    .code_slot_cfg          (code_slot_cfg),
    .bf_code_load_valid     (bf_code_load_valid),
    .bf_code_load_req       (bf_code_load_req),
    .bf_code_dec_valid      (bf_code_dec_valid),
    .bf_code_dec_req        (bf_code_dec_req),
    .verify_code_valid      (verify_code_valid),
    .verify_code_req        (verify_code_req),
    .ms_code_layer_valid    (ms_code_layer_valid),
    .ms_code_layer_req      (ms_code_layer_req),
    .code_ms_layer          (code_ms_layer)
);
