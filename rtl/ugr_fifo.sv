module ugr_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // drops every entry, and wins over a push in the same cycle
    input logic flush,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    // head is shown ahead of the pop
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    input  logic               pop,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic [DEPTH-1:0][WIDTH-1:0] entries_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_LAST) ? '0 : ptr + 1'b1;
  endfunction

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[tail_q] <= push_data;
    end
  end

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (push || pop) begin
      if (push) begin
        tail_q <= ptr_next(tail_q);
      end
      if (pop) begin
        head_q <= ptr_next(head_q);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head_valid = (count_q != '0);
  assign head_data = entries_q[head_q];
  assign count = count_q;

endmodule
