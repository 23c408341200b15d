module ugr_intake_queue_fv
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input tag_t push_data,
    input logic pop,
    input logic watch
);

  localparam int unsigned DEPTH = NUM_TAGS;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // unit under proof
  logic              head_valid;
  tag_t              head_data;
  logic [LIVE_W-1:0] count;

  ugr_intake_queue #(
      .WIDTH(TAG_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .count     (count)
  );

  // ugr_intake pops only a valid head and holds at most one entry per tag
  always_comb begin
    if (rst_n) begin
      if (pop) assume (head_valid);
      if (push) assume ((32'(count) < DEPTH) || pop);
    end
  end

  // One pushed entry, picked by the solver, is followed to its pop. The entries ahead of it are
  // counted down at each pop, so it must be at the head with its data when the count is zero.
  logic              watching_q;
  tag_t              watched_q;
  logic [LIVE_W-1:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else if (!watching_q) begin
      if (push && watch) begin
        watching_q <= 1'b1;
        watched_q  <= push_data;
        ahead_q    <= count - LIVE_W'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        watching_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - LIVE_W'(1);
      end
    end
  end

  // where the watched entry sits, and the pointers
  logic [TAG_W:0] wr_ptr;
  logic [TAG_W:0] rd_ptr;
  tag_t           watched_slot;

  assign wr_ptr = u_queue.wr_ptr_q;
  assign rd_ptr = u_queue.rd_ptr_q;
  assign watched_slot = rd_ptr[TAG_W-1:0] + TAG_W'(ahead_q);

  always_comb begin
    if (rst_n) begin
      ugr_intake_queue_fv_pointers : assert (count == LIVE_W'(wr_ptr - rd_ptr));
      if (count != '0) begin
        ugr_intake_queue_fv_head :
        assert (head_data == u_queue.u_ram.g_flop.mem[rd_ptr[TAG_W-1:0]]);
      end
      if (watching_q) begin
        ugr_intake_queue_fv_slot : assert (u_queue.u_ram.g_flop.mem[watched_slot] == watched_q);
      end
      ugr_intake_queue_fv_count : assert ((32'(count) <= DEPTH) && (head_valid == (count != '0)));
      if (watching_q) begin
        ugr_intake_queue_fv_kept : assert (ahead_q < count);
        if (ahead_q == '0) begin
          ugr_intake_queue_fv_order : assert (head_data == watched_q);
        end
      end
    end
  end

endmodule
