module ugr_verify_stats_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                      seq_verify_stat_valid,
    input stat_event_t                                               seq_verify_stat,
    input logic                                                      regs_verify_stat_valid,
    input stat_req_t                                                 regs_verify_stat_req,
    input logic        [NUM_DIES-1:0][STAT_COUNTERS-1:0][STAT_W-1:0] counters_q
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

  localparam int unsigned UPDATE_STAGES = 2;

  // reference count per die
  logic [NUM_DIES-1:0][STAT_W-1:0] codewords_q;

  for (genvar die = 0; die < NUM_DIES; die++) begin : g_die
    logic counted;
    logic cleared;

    assign counted = seq_verify_stat_valid && seq_verify_stat.die == DIE_W'(die);
    assign cleared = regs_verify_stat_valid && regs_verify_stat_req.clear &&
        regs_verify_stat_req.die == DIE_W'(die);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) codewords_q[die] <= '0;
      else if (cleared) codewords_q[die] <= STAT_W'(counted);
      else if (counted && codewords_q[die] != '1) codewords_q[die] <= codewords_q[die] + 1'b1;
    end

    ugr_verify_stats_no_update_lost :
    assert property (counters_q[die][0] == $past(codewords_q[die], UPDATE_STAGES));

    // counter sums
    logic [STAT_W+2:0] status_total;
    logic [STAT_W+2:0] decoded_total;
    logic [STAT_W+2:0] hist_total;

    always_comb begin
      status_total  = '0;
      decoded_total = '0;
      hist_total    = '0;
      for (int status = 0; status <= int'(CPL_ABORTED); status++) begin
        status_total += (STAT_W + 3)'(counters_q[die][UGR_STAT_CLEAN+status]);
        if (status <= int'(CPL_UNCORRECTABLE)) begin
          decoded_total += (STAT_W + 3)'(counters_q[die][UGR_STAT_CLEAN+status]);
        end
      end
      status_total += (STAT_W + 3)'(counters_q[die][UGR_STAT_PARITY]);
      for (int bin = UGR_STAT_ITER_HIST0; bin <= UGR_STAT_ITER_HIST4; bin++) begin
        hist_total += (STAT_W + 3)'(counters_q[die][bin]);
      end
    end

    ugr_verify_stats_status_sum :
    assert property (counters_q[die][0] != '1 |->
        status_total == (STAT_W + 3)'(counters_q[die][0]) && hist_total == decoded_total);

    ugr_verify_stats_max_within_sum :
    assert property (counters_q[die][2] <= counters_q[die][1]);
  end

  // the checks read the counters, not the event fields that feed them
  logic unused;
  assign unused = ^{seq_verify_stat.status, seq_verify_stat.corrected_bits,
                    seq_verify_stat.iterations, regs_verify_stat_req.counter};

endmodule

bind ugr_verify_stats ugr_verify_stats_chk u_ugr_verify_stats_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_verify_stat_valid (seq_verify_stat_valid),
    .seq_verify_stat       (seq_verify_stat),
    .regs_verify_stat_valid(regs_verify_stat_valid),
    .regs_verify_stat_req  (regs_verify_stat_req),
    .counters_q            (counters_q)
);
