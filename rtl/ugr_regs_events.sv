module ugr_regs_events
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes
    input logic [       UGR_IRQ_W-1:0] apb_events_wdata,
    input logic                        apb_events_irq_status_write,
    input logic                        apb_events_irq_enable_write,
    input logic [NUM_ERR_COUNTERS-1:0] apb_events_err_write,
    input logic [       NUM_CHANS-1:0] apb_events_flush,
    input logic [       NUM_CHANS-1:0] apb_events_stop,

    // event sources
    input logic                            epoch_done_pulse,
    input logic                            epoch_error_pulse,
    input logic                            intake_regs_dup_tag,
    input chan_state_vec_t                 intake_regs_chan_state,
    input logic                            out_regs_xfer_error,
    input logic                            seq_regs_sense_timeout,
    input logic            [NUM_CHANS-1:0] seq_regs_cancel_timeout,
    input logic            [NUM_CHANS-1:0] seq_regs_flush_done,
    input logic            [NUM_CHANS-1:0] sbuf_regs_stale,
    input logic            [NUM_CHANS-1:0] sbuf_regs_malformed,
    input logic                            seq_regs_stripe_error,

    // state
    output logic [       UGR_IRQ_W-1:0]                      events_irq_status,
    output logic [       UGR_IRQ_W-1:0]                      events_irq_enable,
    output logic [NUM_ERR_COUNTERS-1:0][UGR_ERR_COUNT_W-1:0] events_err_count,
    output logic [       NUM_CHANS-1:0]                      events_cancel_error,
    output logic                                             irq
);

  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_CHANS + 1);

  if (int'(ERR_STRIPE) + 1 != NUM_ERR_COUNTERS) begin : g_bad_err_count
    $error(
        "err_counter_e names %0d counters, NUM_ERR_COUNTERS is %0d",
        int'(ERR_STRIPE) + 1,
        NUM_ERR_COUNTERS
    );
  end

  logic [       UGR_IRQ_W-1:0]                    irq_event;
  logic                                           irq_status_en;
  logic [NUM_ERR_COUNTERS-1:0][EVENT_COUNT_W-1:0] err_events;
  logic                                           cancel_error_en;
  logic [       NUM_CHANS-1:0]                    chan_idle_cond;
  logic [       NUM_CHANS-1:0]                    chan_idle_cond_q;
  logic                                           chan_idle_en;
  logic [       NUM_CHANS-1:0]                    chan_stop_s1_q;
  logic                                           chan_stop_en;
  logic [       NUM_CHANS-1:0]                    chan_idle_raise;

  // cancel-timeout status
  assign cancel_error_en = (seq_regs_cancel_timeout != '0) || (apb_events_flush != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_cancel_error <= '0;
    end else if (cancel_error_en) begin
      events_cancel_error <= (events_cancel_error & ~apb_events_flush) | seq_regs_cancel_timeout;
    end
  end

  // channel idle cause
  for (genvar chan = 0; chan < NUM_CHANS; chan++) begin : g_idle_cond
    assign chan_idle_cond[chan] = intake_regs_chan_state[chan].quiescing &&
        intake_regs_chan_state[chan].idle;
  end

  assign chan_idle_en = chan_idle_cond != chan_idle_cond_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_idle_cond_q <= '0;
    end else if (chan_idle_en) begin
      chan_idle_cond_q <= chan_idle_cond;
    end
  end

  // The command reaches the channel state a cycle after its pulse, so the pulse is delayed to
  // meet the state it has set. A channel already quiescing and idle has no rising edge to show.
  assign chan_stop_en = (apb_events_stop != '0) || (chan_stop_s1_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_stop_s1_q <= '0;
    end else if (chan_stop_en) begin
      chan_stop_s1_q <= apb_events_stop;
    end
  end

  assign chan_idle_raise = chan_idle_cond & (~chan_idle_cond_q | chan_stop_s1_q);

  // interrupt status
  always_comb begin
    irq_event = '0;
    irq_event[UGR_IRQ_COMMIT_DONE_LSB] = epoch_done_pulse;
    irq_event[UGR_IRQ_COMMIT_ERROR_LSB] = epoch_error_pulse;
    irq_event[UGR_IRQ_DUP_TAG_LSB] = intake_regs_dup_tag;
    irq_event[UGR_IRQ_SENSE_ERROR_LSB] = (sbuf_regs_malformed != '0) || seq_regs_sense_timeout;
    irq_event[UGR_IRQ_CANCEL_TIMEOUT_LSB] = seq_regs_cancel_timeout != '0;
    irq_event[UGR_IRQ_XFER_ERROR_LSB] = out_regs_xfer_error;
    irq_event[UGR_IRQ_CHAN_IDLE_LSB] = chan_idle_raise != '0;
    irq_event[UGR_IRQ_FLUSH_DONE_LSB] = seq_regs_flush_done != '0;
    irq_event[UGR_IRQ_STALE_PAGE_LSB] = sbuf_regs_stale != '0;
    irq_event[UGR_IRQ_STRIPE_ERROR_LSB] = seq_regs_stripe_error;
  end

  assign irq_status_en = apb_events_irq_status_write || (irq_event != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_irq_status <= '0;
    end else if (irq_status_en) begin
      events_irq_status <= (events_irq_status &
          ~(apb_events_irq_status_write ? apb_events_wdata : '0)) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_irq_enable <= '0;
    end else if (apb_events_irq_enable_write) begin
      events_irq_enable <= apb_events_wdata;
    end
  end

  assign irq = (events_irq_status & events_irq_enable) != '0;

  // error counters
  function automatic logic [EVENT_COUNT_W-1:0] ones(input logic [NUM_CHANS-1:0] bits);
    logic [EVENT_COUNT_W-1:0] count = '0;
    for (int chan = 0; chan < NUM_CHANS; chan++) begin
      count = count + EVENT_COUNT_W'(bits[chan]);
    end
    return count;
  endfunction

  assign err_events[ERR_DUP_TAG] = EVENT_COUNT_W'(intake_regs_dup_tag);
  assign err_events[ERR_STALE] = ones(sbuf_regs_stale);
  assign err_events[ERR_MALFORMED] = ones(sbuf_regs_malformed);
  assign err_events[ERR_SENSE_TIMEOUT] = EVENT_COUNT_W'(seq_regs_sense_timeout);
  assign err_events[ERR_CANCEL_TIMEOUT] = ones(seq_regs_cancel_timeout);
  assign err_events[ERR_XFER] = EVENT_COUNT_W'(out_regs_xfer_error);
  assign err_events[ERR_STRIPE] = EVENT_COUNT_W'(seq_regs_stripe_error);

  for (genvar index = 0; index < NUM_ERR_COUNTERS; index++) begin : g_err
    logic                       count_en;
    logic [UGR_ERR_COUNT_W-1:0] base;
    logic [  UGR_ERR_COUNT_W:0] sum;

    assign count_en = apb_events_err_write[index] || (err_events[index] != '0);
    assign base = apb_events_err_write[index] ? '0 : events_err_count[index];
    assign sum = {1'b0, base} + (UGR_ERR_COUNT_W + 1)'(err_events[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        events_err_count[index] <= '0;
      end else if (count_en) begin
        events_err_count[index] <= sum[UGR_ERR_COUNT_W] ? '1 : sum[UGR_ERR_COUNT_W-1:0];
      end
    end
  end

endmodule
