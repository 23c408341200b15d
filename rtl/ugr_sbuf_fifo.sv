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

  logic [ ADDR_W-1:0] rd_ptr;
  logic [ ADDR_W-1:0] wr_ptr;
  logic [COUNT_W-1:0] stored;
  logic               inflight;
  logic [  WIDTH-1:0] ram_rd_data;

  logic               head_free;
  logic               bypass;
  logic               ram_write;
  logic               ram_read;

  // a push into an empty queue goes straight to the head register
  assign head_free = !head_valid || pop;
  assign bypass = push && head_free && stored == 0 && !inflight;
  assign ram_write = push && !bypass;
  assign ram_read = head_free && stored != 0 && !inflight;

  ugr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr),
      .wr_data(push_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else if (ram_read) begin
      rd_ptr <= rd_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (ram_write) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= '0;
    end else if (ram_write || ram_read) begin
      stored <= stored + COUNT_W'(ram_write) - COUNT_W'(ram_read);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= 1'b0;
    end else if (ram_read || inflight) begin
      inflight <= ram_read;
    end
  end

  // head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_free || inflight) begin
      head_valid <= bypass || inflight;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass || inflight) begin
      head_data <= inflight ? ram_rd_data : push_data;
    end
  end

endmodule
