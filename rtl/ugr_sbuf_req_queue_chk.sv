module ugr_sbuf_req_queue_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                         push_valid,
    input logic                         push_ready,
    input logic [            WIDTH-1:0] push_data,
    input logic                         head_valid,
    input logic [            WIDTH-1:0] head_data,
    input logic                         pop,
    input logic [    $clog2(DEPTH)-1:0] wr_ptr,
    input logic [    $clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH + 1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                          pushed;
  logic [COUNT_W-1:0]            expected;
  logic [  DEPTH-1:0][WIDTH-1:0] shadow;

  assign pushed = push_valid && push_ready;

  // shadow queue, shifted towards entry 0 at every pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
    end else if (pushed || pop) begin
      expected <= expected + COUNT_W'(pushed) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pushed || pop) begin
      for (int index = 0; index + 1 < DEPTH; index++) begin
        if (pop) begin
          shadow[index] <= shadow[index+1];
        end
      end
      if (pushed && 32'(expected) - 32'(pop) < DEPTH) begin
        shadow[32'(expected)-32'(pop)] <= push_data;
      end
    end
  end

  // handshakes
  ugr_sbuf_req_queue_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  ugr_sbuf_req_queue_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head_valid && $stable(
      head_data
  ));

  ugr_sbuf_req_queue_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data == shadow[0]);

  // occupancy
  ugr_sbuf_req_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    count == expected && 32'(count) <= DEPTH && head_valid == (count != '0) &&
      push_ready == (32'(count) < DEPTH));

  ugr_sbuf_req_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(wr_ptr) == (32'(rd_ptr) + 32'(count)) % DEPTH);

endmodule

bind ugr_sbuf_req_queue ugr_sbuf_req_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ugr_sbuf_req_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .head_valid(head_valid),
    .head_data (head_data),
    .pop       (pop),
    .wr_ptr    (wr_ptr),
    .rd_ptr    (rd_ptr),
    .count     (count)
);
