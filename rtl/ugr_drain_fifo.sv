module ugr_drain_fifo
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // codeword being drained
    input tag_t  drain_fifo_tag,
    input slot_t drain_fifo_slot,
    input age_t  drain_fifo_age,

    // pair landing from the read issued in the cycle before
    input  logic        drain_fifo_push_valid,
    input  pair_t       drain_fifo_push_pair,
    input  pair_valid_t drain_fifo_push_cols_valid,
    input  logic        drain_fifo_push_last,
    input  pair_data_t  drain_fifo_push_data,
    output logic        fifo_drain_room,
    output logic        fifo_drain_done_valid,

    // stream to ugr_verify
    output logic      fifo_verify_dec_valid,
    output dec_pair_t fifo_verify_dec,
    input  logic      verify_fifo_dec_ready
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        last;
    pair_data_t  data;
  } entry_t;

  entry_t push_entry;
  entry_t head_entry;
  logic head_valid;
  logic [FIFO_COUNT_W-1:0] count;
  logic pop;
  logic [FIFO_COUNT_W:0] reserved;

  assign pop = fifo_verify_dec_valid && verify_fifo_dec_ready;

  // room means a read issued now still has an entry when it lands
  assign reserved = (FIFO_COUNT_W + 1)'(count) + (FIFO_COUNT_W + 1)'(drain_fifo_push_valid) -
      (FIFO_COUNT_W + 1)'(pop);
  assign fifo_drain_room = (reserved < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));

  always_comb begin
    push_entry.pair = drain_fifo_push_pair;
    push_entry.cols_valid = drain_fifo_push_cols_valid;
    push_entry.last = drain_fifo_push_last;
    push_entry.data = drain_fifo_push_data;
  end

  ugr_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (drain_fifo_push_valid),
      .push_data (push_entry),
      .head_valid(head_valid),
      .head_data (head_entry),
      .pop       (pop),
      .count     (count)
  );

  assign fifo_drain_done_valid = pop && head_entry.last;

  // head entry under the codeword fields
  assign fifo_verify_dec_valid = head_valid;
  always_comb begin
    fifo_verify_dec.tag = drain_fifo_tag;
    fifo_verify_dec.slot = drain_fifo_slot;
    fifo_verify_dec.age = drain_fifo_age;
    fifo_verify_dec.stripe = '0;
    fifo_verify_dec.converged = 1'b0;
    fifo_verify_dec.pair = head_entry.pair;
    fifo_verify_dec.cols_valid = head_entry.cols_valid;
    fifo_verify_dec.last = head_entry.last;
    fifo_verify_dec.data = head_entry.data;
  end

endmodule
