module ugr_intake_queue
  import ugr_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic              head_valid,
    output logic [ WIDTH-1:0] head_data,
    output logic [LIVE_W-1:0] count
);

  localparam int unsigned DEPTH = NUM_TAGS;
  localparam int unsigned ADDR_W = TAG_W;

  logic [ ADDR_W:0] wr_ptr_q;
  logic [ ADDR_W:0] rd_ptr_q;
  logic [ ADDR_W:0] rd_ptr_next;
  logic [WIDTH-1:0] ram_rdata;
  logic             bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic             bypass;
  logic             bypass_en;

  assign rd_ptr_next = rd_ptr_q + (ADDR_W + 1)'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q + (ADDR_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_next;
    end
  end

  // The ram reads the next head every cycle. A push into the entry being read returns the old
  // word, so that entry is taken from a bypass register for one cycle.
  ugr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(rd_ptr_next[ADDR_W-1:0]),
      .rd_data(ram_rdata),
      .wr_en  (push),
      .wr_addr(wr_ptr_q[ADDR_W-1:0]),
      .wr_data(push_data)
  );

  assign bypass = push && (wr_ptr_q == rd_ptr_next);
  assign bypass_en = bypass || bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (bypass_en) begin
      bypass_q <= bypass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_data_q <= '0;
    end else if (bypass) begin
      bypass_data_q <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + LIVE_W'(1) : count - LIVE_W'(1);
    end
  end

  assign head_valid = count != '0;
  assign head_data  = bypass_q ? bypass_data_q : ram_rdata;

endmodule
