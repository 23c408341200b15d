module ugr_verify_stats
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions from ugr_seq
    input logic        seq_verify_stat_valid,
    input stat_event_t seq_verify_stat,

    // reads and clears from ugr_regs
    input  logic                   regs_verify_stat_valid,
    input  stat_req_t              regs_verify_stat_req,
    output logic      [STAT_W-1:0] verify_regs_stat_rdata
);

  localparam int unsigned READ_STAGES = 2;
  localparam int unsigned HIST1_END = 4;
  localparam int unsigned HIST2_END = 8;
  localparam int unsigned HIST3_END = 16;

  if (STAT_RD_LATENCY != READ_STAGES) begin : g_bad_latency
    $error("ugr_verify_stats reads in %0d cycles, not %0d", READ_STAGES, STAT_RD_LATENCY);
  end

  typedef logic [STAT_W-1:0] counter_t;
  typedef counter_t [STAT_COUNTERS-1:0] die_counters_t;
  typedef logic [DIE_W-1:0] die_t;

  function automatic counter_t add_sat(counter_t value, counter_t amount);
    logic [STAT_W:0] sum;
    sum = {1'b0, value} + {1'b0, amount};
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  function automatic logic [STAT_COUNTER_W-1:0] hist_bin(logic [ITER_W-1:0] iterations);
    if (iterations == '0) return STAT_COUNTER_W'(UGR_STAT_ITER_HIST0);
    if (iterations < ITER_W'(HIST1_END)) return STAT_COUNTER_W'(UGR_STAT_ITER_HIST1);
    if (iterations < ITER_W'(HIST2_END)) return STAT_COUNTER_W'(UGR_STAT_ITER_HIST2);
    if (iterations < ITER_W'(HIST3_END)) return STAT_COUNTER_W'(UGR_STAT_ITER_HIST3);
    return STAT_COUNTER_W'(UGR_STAT_ITER_HIST4);
  endfunction

  function automatic die_counters_t update(die_counters_t old, cpl_status_e status,
                                           logic [BIT_COUNT_W-1:0] corrected_bits,
                                           logic [ITER_W-1:0] iterations);
    die_counters_t result;
    logic          decoded;
    result = old;
    decoded = status inside {CPL_CLEAN, CPL_HARD, CPL_RETRY, CPL_SOFT, CPL_UNCORRECTABLE};
    result[UGR_STAT_CODEWORDS] = add_sat(old[UGR_STAT_CODEWORDS], counter_t'(1));
    if (decoded) begin
      result[UGR_STAT_CORR_SUM] = add_sat(old[UGR_STAT_CORR_SUM], counter_t'(corrected_bits));
      if (counter_t'(corrected_bits) > old[UGR_STAT_CORR_MAX]) begin
        result[UGR_STAT_CORR_MAX] = counter_t'(corrected_bits);
      end
      result[UGR_STAT_ITER_SUM] = add_sat(old[UGR_STAT_ITER_SUM], counter_t'(iterations));
      result[hist_bin(iterations)] = add_sat(old[hist_bin(iterations)], counter_t'(1));
    end
    if (status == CPL_PARITY) begin
      result[UGR_STAT_PARITY] = add_sat(old[UGR_STAT_PARITY], counter_t'(1));
    end else begin
      result[UGR_STAT_CLEAN+int'(status)] =
          add_sat(old[UGR_STAT_CLEAN+int'(status)], counter_t'(1));
    end
    return result;
  endfunction

  // The 4,352 counter bits are flops rather than a wrapped ram, because the update pipeline and
  // the register read each need a read port in the same cycle and reset must clear them without
  // a walk.
  die_counters_t [      NUM_DIES-1:0] counters_q;

  // s1 event and request
  logic                               event_s1_q;
  stat_event_t                        event_in_s1_q;
  logic                               clear_s1_q;
  logic                               read_s1_q;
  die_t                               request_die_s1_q;
  logic          [STAT_COUNTER_W-1:0] request_counter_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s1_q <= 1'b0;
      clear_s1_q <= 1'b0;
      read_s1_q  <= 1'b0;
    end else if (seq_verify_stat_valid || regs_verify_stat_valid || event_s1_q || clear_s1_q ||
                 read_s1_q) begin
      event_s1_q <= seq_verify_stat_valid;
      clear_s1_q <= regs_verify_stat_valid && regs_verify_stat_req.clear;
      read_s1_q  <= regs_verify_stat_valid && !regs_verify_stat_req.clear;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_verify_stat_valid) event_in_s1_q <= seq_verify_stat;
  end

  always_ff @(posedge clk) begin
    if (regs_verify_stat_valid) begin
      request_die_s1_q     <= regs_verify_stat_req.die;
      request_counter_s1_q <= regs_verify_stat_req.counter;
    end
  end

  // s2 update and write-back
  logic          event_s2_q;
  stat_event_t   event_in_s2_q;
  die_counters_t old_s2_q;
  die_counters_t new_s2;
  logic          clear_s2_q;
  die_t          clear_die_s2_q;

  assign new_s2 = update(
      old_s2_q, event_in_s2_q.status, event_in_s2_q.corrected_bits, event_in_s2_q.iterations
  );

  // A clear that arrived with the event goes first, then the write of the stage ahead.
  function automatic die_counters_t current(die_t die, logic clear_now);
    if (clear_now) return '0;
    if (event_s2_q && event_in_s2_q.die == die) return new_s2;
    if (clear_s2_q && clear_die_s2_q == die) return '0;
    return counters_q[die];
  endfunction

  die_counters_t old_s1;

  always_comb begin
    old_s1 = current(event_in_s1_q.die, clear_s1_q && request_die_s1_q == event_in_s1_q.die);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s2_q <= 1'b0;
      clear_s2_q <= 1'b0;
    end else if (event_s1_q || clear_s1_q || event_s2_q || clear_s2_q) begin
      event_s2_q <= event_s1_q;
      clear_s2_q <= clear_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (event_s1_q) begin
      event_in_s2_q <= event_in_s1_q;
      old_s2_q      <= old_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_s1_q) clear_die_s2_q <= request_die_s1_q;
  end

  for (genvar die = 0; die < NUM_DIES; die++) begin : g_die
    logic write_event;
    logic write_clear;
    logic write_en;

    assign write_event = event_s2_q && event_in_s2_q.die == DIE_W'(die);
    assign write_clear = clear_s2_q && clear_die_s2_q == DIE_W'(die);
    assign write_en    = write_event || write_clear;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) counters_q[die] <= '0;
      else if (write_en) counters_q[die] <= write_event ? new_s2 : '0;
    end
  end

  // register read
  die_counters_t read_counters;
  logic          read_en;

  assign read_en = read_s1_q;

  always_comb begin
    read_counters = current(request_die_s1_q, 1'b0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) verify_regs_stat_rdata <= '0;
    else if (read_en) begin
      verify_regs_stat_rdata <= (32'(request_counter_s1_q) < STAT_COUNTERS) ?
          read_counters[request_counter_s1_q] : '0;
    end
  end

endmodule
