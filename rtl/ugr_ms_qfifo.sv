module ugr_ms_qfifo
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic flush,

    input logic     wr_valid,
    input q_entry_t wr_entry,

    // head is shown ahead of the pop
    output logic     head_valid,
    output q_entry_t head,
    input  logic     pop
);

  logic [Q_ADDR_W-1:0] wr_ptr_q;
  logic [Q_ADDR_W-1:0] rd_ptr_q;
  logic [Q_COUNT_W-1:0] stored_q;
  logic shown_q;
  logic rd_en;

  assign rd_en = (stored_q != '0) && (!shown_q || pop);

  ugr_ram_1r1w #(
      .WIDTH($bits(q_entry_t)),
      .DEPTH(Q_DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(head),
      .wr_en  (wr_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      shown_q  <= 1'b0;
    end else if (flush || wr_valid || rd_en || pop) begin
      if (flush) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        stored_q <= '0;
        shown_q  <= 1'b0;
      end else begin
        if (wr_valid) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (rd_en) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        stored_q <= stored_q + Q_COUNT_W'(wr_valid) - Q_COUNT_W'(rd_en);
        shown_q  <= rd_en || (shown_q && !pop);
      end
    end
  end

  assign head_valid = shown_q;

endmodule
