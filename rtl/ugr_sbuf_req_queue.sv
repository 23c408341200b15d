module ugr_sbuf_req_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    // the head is read straight from the slots, so a pop shows the next entry at once
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] slot   [DEPTH];
  logic [ ADDR_W-1:0] wr_ptr;
  logic [ ADDR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;
  logic               push;

  assign push_ready = count != COUNT_W'(DEPTH);
  assign push = push_valid && push_ready;
  assign head_valid = count != '0;
  assign head_data = slot[rd_ptr];

  always_ff @(posedge clk) begin
    if (push) begin
      slot[wr_ptr] <= push_data;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (push) begin
      wr_ptr <= wr_ptr == ADDR_W'(DEPTH - 1) ? '0 : wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else if (pop) begin
      rd_ptr <= rd_ptr == ADDR_W'(DEPTH - 1) ? '0 : rd_ptr + 1'b1;
    end
  end

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

endmodule
