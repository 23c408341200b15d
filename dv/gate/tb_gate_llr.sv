`timescale 1ns / 10ps

module tb_gate_llr;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 32;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;

  logic                 sbuf_llr_rd_valid;
  logic        [ 528:0] sbuf_llr_rd_rsp;
  logic        [  15:0] regs_llr_erased_thresh;
  logic                 ms_llr_table_valid;
  logic        [   6:0] ms_llr_table_req;
  logic        [  39:0] regs_llr_table_row;
  logic                 sbuf_llr_soft_rsp_valid;
  logic        [ 782:0] sbuf_llr_soft_rsp;

  logic                 llr_bf_pair_valid;
  logic        [ 528:0] llr_bf_pair;
  logic                 llr_bf_count_valid;
  logic        [  22:0] llr_bf_count;
  logic                 llr_regs_table_valid;
  logic        [   6:0] llr_regs_table_req;
  logic                 llr_ms_col_valid;
  logic        [1550:0] llr_ms_col;

  logic        [   3:0] control;
  int unsigned          errors = 0;

  always #1.111 clk = ~clk;

  ugr_llr dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sbuf_llr_rd_valid      (sbuf_llr_rd_valid),
      .sbuf_llr_rd_rsp        (sbuf_llr_rd_rsp),
      .regs_llr_erased_thresh (regs_llr_erased_thresh),
      .llr_bf_pair_valid      (llr_bf_pair_valid),
      .llr_bf_pair            (llr_bf_pair),
      .llr_bf_count_valid     (llr_bf_count_valid),
      .llr_bf_count           (llr_bf_count),
      .ms_llr_table_valid     (ms_llr_table_valid),
      .ms_llr_table_req       (ms_llr_table_req),
      .llr_regs_table_valid   (llr_regs_table_valid),
      .llr_regs_table_req     (llr_regs_table_req),
      .regs_llr_table_row     (regs_llr_table_row),
      .sbuf_llr_soft_rsp_valid(sbuf_llr_soft_rsp_valid),
      .sbuf_llr_soft_rsp      (sbuf_llr_soft_rsp),
      .llr_ms_col_valid       (llr_ms_col_valid),
      .llr_ms_col             (llr_ms_col)
  );

  assign control = {llr_bf_pair_valid, llr_bf_count_valid, llr_regs_table_valid, llr_ms_col_valid};

  task automatic check_control(input string phase);
    if ($isunknown(control)) begin
      errors++;
      $display("FAIL %s t=%0t control outputs %b (pair, count, table, col valid)", phase, $time,
               control);
    end
  endtask

  // valids idle and data unknown, as from upstream units that are held in reset
  initial begin
    sbuf_llr_rd_valid       = 1'b0;
    ms_llr_table_valid      = 1'b0;
    sbuf_llr_soft_rsp_valid = 1'b0;
    sbuf_llr_rd_rsp         = 'x;
    regs_llr_erased_thresh  = 'x;
    ms_llr_table_req        = 'x;
    regs_llr_table_row      = 'x;
    sbuf_llr_soft_rsp       = 'x;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_control("in reset");
    rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_control("after reset");
    end

    if (errors == 0) begin
      $display("PASS %0d control outputs known for %0d cycles after reset", $bits(control),
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
