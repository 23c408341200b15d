module ugr_sbuf_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;

  logic [ ADDR_W-1:0] rd_ptr_q;
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic               inflight_q;
  logic [  WIDTH-1:0] ram_rd_data;

  logic               head_free;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;

  // a push into an empty queue goes straight to the head register
  assign head_free = !head_valid || pop;
  assign bypass = push && head_free && stored_q == 0 && !inflight_q;
  assign ram_write = push && !bypass;
  assign ram_read = head_free && stored_q != 0 && !inflight_q;

  ugr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (ram_read) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (ram_write) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (ram_write || ram_read) begin
      stored_q <= stored_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
    end else if (ram_read || inflight_q) begin
      inflight_q <= ram_read;
    end
  end

  // head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free || inflight_q) begin
      head_valid <= bypass || inflight_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass || inflight_q) begin
      head_data <= inflight_q ? ram_rd_data : push_data;
    end
  end

endmodule
