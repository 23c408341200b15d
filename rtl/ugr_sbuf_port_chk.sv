module ugr_sbuf_port_chk
  import ugr_pkg::*;
#(
    parameter int unsigned LINE_SLOTS   = 4,
    parameter int unsigned SLOT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                        read_valid,
    input tag_t                        read_tag,
    input logic     [    STROBE_W-1:0] read_strobes,
    input tag_vec_t                    outstanding,
    input logic                        push,
    input logic                        pop,
    input logic     [SLOT_COUNT_W-1:0] slot_count,
    input logic                        lane_gnt,
    input logic                        line_req,
    input logic                        write_line,
    input logic                        pending_any,
    input logic                        sense_tvalid,
    input logic                        sense_tready,
    input logic                        first,
    input logic                        read_end_valid,
    input logic                        flush,
    input logic                        flushing
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);


  // a tag has at most one read outstanding, with a strobe count of 1, 2, 4 or 6
  ugr_sbuf_port_one_read :
  assert property (read_valid |-> !outstanding[read_tag]);

  ugr_sbuf_port_strobes :
  assert property (read_valid |-> read_strobes inside {3'd1, 3'd2, 3'd4, 3'd6});

  ugr_sbuf_port_read_not_flushed :
  assert property (!(read_valid && flush));

  // line slots
  ugr_sbuf_port_no_overflow :
  assert property (push |-> 32'(slot_count) < LINE_SLOTS || pop);

  ugr_sbuf_port_no_underflow :
  assert property (pop |-> slot_count != 0);

  ugr_sbuf_port_grant_requested :
  assert property (lane_gnt |-> line_req);

  ugr_sbuf_port_new_packet_resolved :
  assert property (sense_tvalid && sense_tready && first |-> !pending_any);

  ugr_sbuf_port_line_once :
  assert property (write_line |-> push);

  ugr_sbuf_port_no_end_at_flush :
  assert property (flush |=> !read_end_valid);

  // a single flag tracks the marker, so a flush never meets one still owed
  ugr_sbuf_port_flush_single :
  assert property (flush |-> !flushing);

endmodule

bind ugr_sbuf_port ugr_sbuf_port_chk #(
    .LINE_SLOTS  (LINE_SLOTS),
    .SLOT_COUNT_W(SLOT_COUNT_W)
) u_ugr_sbuf_port_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_valid    (read_valid),
    .read_tag      (read_id.tag),
    .read_strobes  (read_strobes),
    .outstanding   (outstanding_q),
    .push          (push),
    .pop           (pop),
    .slot_count    (slot_count_q),
    .lane_gnt      (lane_gnt),
    .line_req      (line_req),
    .write_line    (write_line),
    .pending_any   (pending_any),
    .sense_tvalid  (sense_tvalid),
    .sense_tready  (sense_tready),
    .first         (first),
    .read_end_valid(read_end_valid),
    .flush         (flush),
    .flushing      (flushing_q)
);
