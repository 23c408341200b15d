module ugr_regs_code_tb
  import ugr_pkg::*;
;

  localparam int unsigned WAIT_LIMIT = 20000;
  localparam int unsigned SKIP_COMMIT_MAX = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  logic                                      top_init_done;
  logic                                      regs_init_done;
  logic                                      code_init_done;
  logic             [        APB_ADDR_W-1:0] apb_paddr = '0;
  logic                                      apb_psel = 1'b0;
  logic                                      apb_penable = 1'b0;
  logic                                      apb_pwrite = 1'b0;
  logic             [        APB_DATA_W-1:0] apb_pwdata = '0;
  logic                                      apb_pready;
  logic             [        APB_DATA_W-1:0] apb_prdata;
  logic                                      apb_pslverr;
  logic                                      irq;

  chan_cmd_t                                 regs_intake_chan_cmd;
  epoch_t                                    regs_epoch_active;
  logic                                      regs_epoch_valid;
  offsets_t                                  regs_seq_retry_offsets;
  retry_rows_t                               regs_seq_retry_rows;
  soft_cfg_vec_t                             regs_seq_soft_cfg;
  timeout_t                                  regs_seq_sense_timeout;
  timeout_t                                  regs_seq_cancel_timeout;
  llr_row_t                                  regs_llr_table_row;
  logic             [           PRIOR_W-1:0] regs_llr_prior;
  logic                                      regs_xor_open_valid;
  stripe_open_t                              regs_xor_open;
  logic             [           STRIPES-1:0] regs_xor_close;
  logic             [       BIT_COUNT_W-1:0] regs_llr_erased_thresh;
  logic             [HIST_GROUP_SHIFT_W-1:0] regs_track_group_shift;
  est_cfg_vec_t                              regs_track_est_cfg;
  logic                                      regs_track_clear;
  logic                                      regs_verify_stat_valid;
  stat_req_t                                 regs_verify_stat_req;
  logic             [        AXI_ADDR_W-1:0] regs_out_data_base;
  logic             [        AXI_ADDR_W-1:0] regs_out_meta_base;
  cal_cfg_t                                  regs_cal_cfg;
  logic                                      regs_cal_apply_valid;
  logic             [        NUM_PTYPES-1:0] regs_cal_apply_mask;
  logic                                      regs_cal_clear_valid;
  logic             [        NUM_PTYPES-1:0] regs_cal_clear_mask;
  logic                                      regs_cal_samples_clear;
  soft_cfg_t        [        NUM_PTYPES-1:0] regs_cal_shadow_soft_cfg;
  logic                                      regs_cal_bin_rd_valid;
  cal_bin_rd_t                               regs_cal_bin_rd;

  logic                                      regs_code_shadow_valid;
  code_shadow_req_t                          regs_code_shadow_req;
  logic                                      code_regs_shadow_ready;
  logic                                      code_regs_shadow_rvalid;
  logic             [        APB_DATA_W-1:0] code_regs_shadow_rdata;
  logic                                      regs_code_compile_valid;
  slot_t                                     regs_code_compile_slot;
  logic                                      code_regs_compile_done;
  code_err_e                                 code_regs_compile_error;
  code_cfg_vec_t                             code_slot_cfg;
  pair_list_t                                code_bf_load_list;
  pair_list_t       [        BF_ENGINES-1:0] code_bf_dec_list;
  pair_list_t                                code_verify_list;
  layer_slot_t                               code_ms_layer;

  assign top_init_done = regs_init_done && code_init_done;

  // no job is ever admitted, so every commit swaps as soon as its copy and compile end
  ugr_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .top_init_done           (top_init_done),
      .regs_init_done          (regs_init_done),
      .apb_paddr               (apb_paddr),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               ('1),
      .apb_pprot               ('0),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_intake_chan_cmd    (regs_intake_chan_cmd),
      .regs_epoch_active       (regs_epoch_active),
      .regs_epoch_valid        (regs_epoch_valid),
      .intake_regs_admit_valid (1'b0),
      .intake_regs_admit_slot  ('0),
      .intake_regs_chan_state  ({NUM_CHANS{4'b0001}}),
      .intake_regs_dup_tag     (1'b0),
      .intake_regs_stripe_held ('0),
      .out_regs_live_dec_valid (1'b0),
      .out_regs_live_dec_slot  ('0),
      .out_regs_xfer_error     (1'b0),
      .seq_regs_retry_valid    (1'b0),
      .seq_regs_retry_req      ('0),
      .regs_seq_retry_offsets  (regs_seq_retry_offsets),
      .regs_seq_retry_rows     (regs_seq_retry_rows),
      .regs_seq_soft_cfg       (regs_seq_soft_cfg),
      .regs_seq_sense_timeout  (regs_seq_sense_timeout),
      .regs_seq_cancel_timeout (regs_seq_cancel_timeout),
      .seq_regs_sense_timeout  (1'b0),
      .seq_regs_cancel_timeout ('0),
      .seq_regs_chan_synced    ('1),
      .seq_regs_flush_done     ('0),
      .sbuf_regs_stale         ('0),
      .sbuf_regs_malformed     ('0),
      .regs_code_shadow_valid  (regs_code_shadow_valid),
      .regs_code_shadow_req    (regs_code_shadow_req),
      .code_regs_shadow_ready  (code_regs_shadow_ready),
      .code_regs_shadow_rvalid (code_regs_shadow_rvalid),
      .code_regs_shadow_rdata  (code_regs_shadow_rdata),
      .regs_code_compile_valid (regs_code_compile_valid),
      .regs_code_compile_slot  (regs_code_compile_slot),
      .code_regs_compile_done  (code_regs_compile_done),
      .code_regs_compile_error (code_regs_compile_error),
      .llr_regs_table_valid    (1'b0),
      .llr_regs_table_req      ('0),
      .regs_llr_table_row      (regs_llr_table_row),
      .regs_llr_prior          (regs_llr_prior),
      .regs_llr_erased_thresh  (regs_llr_erased_thresh),
      .regs_track_group_shift  (regs_track_group_shift),
      .regs_track_est_cfg      (regs_track_est_cfg),
      .regs_track_clear        (regs_track_clear),
      .track_regs_clear_busy   (1'b0),
      .regs_verify_stat_valid  (regs_verify_stat_valid),
      .regs_verify_stat_req    (regs_verify_stat_req),
      .xor_slot_status         ('0),
      .regs_xor_open_valid     (regs_xor_open_valid),
      .regs_xor_open           (regs_xor_open),
      .regs_xor_close          (regs_xor_close),
      .seq_regs_stripe_error   (1'b0),
      .verify_regs_stat_rdata  ('0),
      .regs_out_data_base      (regs_out_data_base),
      .regs_out_meta_base      (regs_out_meta_base),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_cal_apply_valid    (regs_cal_apply_valid),
      .regs_cal_apply_mask     (regs_cal_apply_mask),
      .regs_cal_clear_valid    (regs_cal_clear_valid),
      .regs_cal_clear_mask     (regs_cal_clear_mask),
      .regs_cal_samples_clear  (regs_cal_samples_clear),
      .regs_cal_shadow_soft_cfg(regs_cal_shadow_soft_cfg),
      .cal_regs_status         ('0),
      .cal_regs_record         ('0),
      .regs_cal_bin_rd_valid   (regs_cal_bin_rd_valid),
      .regs_cal_bin_rd         (regs_cal_bin_rd),
      .cal_regs_bin_rd_ready   (1'b0),
      .cal_regs_bin_rvalid     (1'b0),
      .cal_regs_bin_rdata      ('0),
      .cal_regs_llr_wr_valid   (1'b0),
      .cal_regs_llr_wr         ('0)
  );

  ugr_code u_code (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .code_init_done         (code_init_done),
      .regs_code_shadow_valid (regs_code_shadow_valid),
      .regs_code_shadow_req   (regs_code_shadow_req),
      .code_regs_shadow_ready (code_regs_shadow_ready),
      .code_regs_shadow_rvalid(code_regs_shadow_rvalid),
      .code_regs_shadow_rdata (code_regs_shadow_rdata),
      .regs_code_compile_valid(regs_code_compile_valid),
      .regs_code_compile_slot (regs_code_compile_slot),
      .code_regs_compile_done (code_regs_compile_done),
      .code_regs_compile_error(code_regs_compile_error),
      .code_slot_cfg          (code_slot_cfg),
      .bf_code_load_valid     (1'b0),
      .bf_code_load_req       ('0),
      .code_bf_load_list      (code_bf_load_list),
      .bf_code_dec_valid      ('0),
      .bf_code_dec_req        ('0),
      .code_bf_dec_list       (code_bf_dec_list),
      .verify_code_valid      (1'b0),
      .verify_code_req        ('0),
      .code_verify_list       (code_verify_list),
      .ms_code_layer_valid    (1'b0),
      .ms_code_layer_req      ('0),
      .code_ms_layer          (code_ms_layer)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle_count = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ugr_regs_code_tb: ERROR at %0t: %s", $time, what);
    end
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    int unsigned waits = 0;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    while (!apb_pready) begin
      waits++;
      if (waits > WAIT_LIMIT) $fatal(1, "ugr_regs_code_tb FAIL: apb access to %h hangs", addr);
      @(posedge clk);
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write of %h to %h refused", wdata, addr));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of %h refused", addr));
  endtask

  // The COMMIT write is taken at the edge that ends its access cycle, and busy is watched at
  // every edge from there on, so the count runs from that edge to the first edge with busy low.
  int unsigned commit_start;
  int unsigned commit_cycles;

  task automatic commit(output int unsigned cycles, output logic [31:0] status);
    write_ok(UGR_REG_COMMIT, 32'h1);
    commit_start = cycle_count;
    while (u_regs.epoch_busy || cycle_count == commit_start) begin
      @(posedge clk);
      if (cycle_count - commit_start > WAIT_LIMIT) $fatal(1, "ugr_regs_code_tb FAIL: commit hangs");
    end
    cycles = cycle_count - commit_start;
    read(UGR_REG_COMMIT_STATUS, status);
  endtask

  // Reference of the skip rule: a commit compiles unless no CODE shadow write was accepted since
  // the last compile without error and the staging slot holds that compile. A refused code ends
  // after the column walk, so only the commits that succeed are timed as compiles.
  bit          slot_holds        [NUM_SLOTS];
  int unsigned staging = 2;
  int unsigned compiled_max = 0;
  int unsigned compiled_min = '1;
  int unsigned skipped_max = 0;
  int unsigned skipped_min = '1;
  int unsigned skipped = 0;

  task automatic commit_and_check(input bit code_ok, input string what);
    int unsigned cycles;
    logic [31:0] status;
    logic [31:0] epoch_before;
    logic [31:0] epoch_after;
    bit expect_skip;
    expect_skip = slot_holds[staging];
    read(UGR_REG_EPOCH, epoch_before);
    commit(cycles, status);
    read(UGR_REG_EPOCH, epoch_after);
    if (code_ok) begin
      check(status == 32'h0, $sformatf("%s: COMMIT_STATUS %h", what, status));
      check(epoch_after[15:0] == epoch_before[15:0] + 16'd1, $sformatf("%s: no swap", what));
      slot_holds[staging] = 1'b1;
      staging = (staging + 2) % NUM_SLOTS;
    end else begin
      check(status[UGR_COMMIT_STATUS_ERROR_LSB] && status[6:4] == 3'(CODE_ERR_MS_LIMIT), $sformatf(
            "%s: COMMIT_STATUS %h, expected cause 6", what, status));
      check(epoch_after == epoch_before, $sformatf("%s: epoch changed", what));
      slot_holds[staging] = 1'b0;
    end
    if (expect_skip) begin
      skipped++;
      if (cycles > skipped_max) skipped_max = cycles;
      if (cycles < skipped_min) skipped_min = cycles;
      check(cycles <= SKIP_COMMIT_MAX, $sformatf("%s: %0d cycles, expected a skip", what, cycles));
    end else if (!code_ok) begin
      check(cycles > COLS_MAX, $sformatf("%s: %0d cycles, too few for a column walk", what, cycles
            ));
    end else begin
      if (cycles > compiled_max) compiled_max = cycles;
      if (cycles < compiled_min) compiled_min = cycles;
      check(cycles > SKIP_COMMIT_MAX, $sformatf("%s: %0d cycles, expected a compile", what, cycles
            ));
    end
    $display("FIGURE regs_code commit %s %s %0d cycles", what,
             expect_skip ? "skipped" : "compiled", cycles);
  endtask

  task automatic code_write(input logic [15:0] addr, input logic [31:0] wdata);
    write_ok(addr, wdata);
    foreach (slot_holds[slot]) slot_holds[slot] = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    read(UGR_REG_STATUS, data);
    check(data[0], "init_done after the first access");

    // after reset no slot holds a compile: three compiles, then skips
    for (int round = 0; round < 6; round++) commit_and_check(1'b1, $sformatf("reset %0d", round));

    // a write of the value already held counts as a change
    read(UGR_REG_CODE_MS, data);
    code_write(UGR_REG_CODE_MS, data);
    for (int round = 0; round < 4; round++) commit_and_check(1'b1, $sformatf("ms %0d", round));

    // a write to the CODE window, then a refused limit of 0, then the old settings again
    read(UGR_WIN_CODE, data);
    code_write(UGR_WIN_CODE, data);
    commit_and_check(1'b1, "window");
    code_write(UGR_REG_CODE_MS, 32'h100);
    commit_and_check(1'b0, "limit 0");
    commit_and_check(1'b0, "limit 0 again");
    code_write(UGR_REG_CODE_MS, 32'h10A);
    for (int round = 0; round < 4; round++) commit_and_check(1'b1, $sformatf("back %0d", round));

    // writes outside the CODE shadow change nothing
    write_ok(UGR_WIN_RETRY, 32'h0102_0304);
    write_ok(UGR_WIN_LLR_CFG, 32'h0000_0302);
    commit_and_check(1'b1, "retry write");

    $display("FIGURE regs_code commit_compiled_cycles %0d to %0d commit_skipped_cycles %0d to %0d",
             compiled_min, compiled_max, skipped_min, skipped_max);
    check(skipped != 0, "no commit skipped its compile");
    if (errors != 0) begin
      $display("ugr_regs_code_tb: %0d of %0d checks failed", errors, checks);
      $fatal(1, "ugr_regs_code_tb FAIL");
    end
    $display("ugr_regs_code_tb PASS, %0d checks, %0d commits skipped", checks, skipped);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "ugr_regs_code_tb FAIL: time-out");
  end

endmodule
