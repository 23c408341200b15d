module ugr_seq_timer
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    // per-tag read state
    input tag_vec_t reading,
    input tag_vec_t restart,
    input tag_vec_t sense_armed,
    input tag_vec_t cancel_armed,

    // limits in units of TIMEOUT_UNIT_CYCLES, zero disables
    input timeout_t sense_timeout,
    input timeout_t cancel_timeout,

    // the tag visited this cycle and what fired for it
    output logic sweep_valid,
    output tag_t sweep_tag,
    output logic sweep_restart,
    output logic fire_sense,
    output logic fire_cancel
);

  // Every tag is visited once per NUM_TAGS cycles, so a count of visits measures time in steps
  // of NUM_TAGS cycles. The count restarts at the first visit after a read or cancel was
  // accepted, which bounds a timeout of T units to between T and T + 1 units.
  localparam int unsigned VISITS_PER_UNIT = TIMEOUT_UNIT_CYCLES / NUM_TAGS;
  localparam int unsigned VISIT_SHIFT = $clog2(VISITS_PER_UNIT);
  localparam int unsigned COUNT_W = TIMEOUT_W + VISIT_SHIFT;

  logic [  TAG_W-1:0] visit_tag_q;
  logic               visit_valid_q;
  logic [COUNT_W-1:0] count_rd;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] count_wr;
  logic [COUNT_W-1:0] sense_limit;
  logic [COUNT_W-1:0] cancel_limit;
  logic               visit_reading;
  logic               visit_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_tag_q   <= '0;
      visit_valid_q <= 1'b0;
    end else if (run) begin
      visit_tag_q   <= visit_tag_q + TAG_W'(1);
      visit_valid_q <= 1'b1;
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(NUM_TAGS)
  ) u_count_ram (
      .clk    (clk),
      .rd_en  (run),
      .rd_addr(visit_tag_q),
      .rd_data(count_rd),
      .wr_en  (sweep_valid),
      .wr_addr(sweep_tag),
      .wr_data(count_wr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid <= 1'b0;
      sweep_tag   <= '0;
    end else if (run) begin
      sweep_valid <= visit_valid_q;
      sweep_tag   <= visit_tag_q;
    end
  end

  assign visit_reading = reading[sweep_tag];
  assign visit_restart = restart[sweep_tag];

  assign sense_limit = {sense_timeout, VISIT_SHIFT'(0)};
  assign cancel_limit = {cancel_timeout, VISIT_SHIFT'(0)};
  assign count_next = (count_rd == '1) ? count_rd : count_rd + COUNT_W'(1);

  // counts of idle tags are cleared so that the RAM never returns unwritten data
  assign count_wr = (visit_reading && !visit_restart) ? count_next : '0;
  assign sweep_restart = sweep_valid && visit_reading && visit_restart;

  assign fire_sense = sweep_valid && visit_reading && !visit_restart && sense_armed[sweep_tag] &&
      sense_timeout != '0 && count_next >= sense_limit;
  assign fire_cancel = sweep_valid && visit_reading && !visit_restart &&
      cancel_armed[sweep_tag] && cancel_timeout != '0 && count_next >= cancel_limit;

endmodule
