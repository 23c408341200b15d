module ugr_sbuf_freelist
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic init_done,

    output logic             pop_valid,
    output logic [SEG_W-1:0] pop_id,
    input  logic             pop,

    input logic             push,
    input logic [SEG_W-1:0] push_id
);

  // Six ids share one word, so the 768 ids fill a 128 x 60 register file exactly.
  localparam int unsigned WORD_IDS = 6;
  localparam int unsigned WORD_W = WORD_IDS * SEG_W;
  localparam int unsigned WORDS = NUM_SEGS / WORD_IDS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned WORD_COUNT_W = WORD_ADDR_W + 1;
  localparam int unsigned ID_COUNT_W = $clog2(WORD_IDS + 1);
  localparam int unsigned GROUPS = GEN_BANKS / SEG_LINES;
  localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned GROUP_W = SEG_W - ROW_ADDR_W;

  typedef logic [SEG_W-1:0] seg_id_t;
  typedef seg_id_t [WORD_IDS-1:0] seg_word_t;

  logic                         init_busy_q;
  logic      [ WORD_ADDR_W-1:0] init_word_q;
  seg_word_t                    init_data;

  logic                         ram_rd_en;
  logic      [ WORD_ADDR_W-1:0] ram_rd_addr;
  seg_word_t                    ram_rd_data;
  logic                         ram_wr_en;
  logic      [ WORD_ADDR_W-1:0] ram_wr_addr;
  seg_word_t                    ram_wr_data;

  logic      [ WORD_ADDR_W-1:0] rd_ptr_q;
  logic      [ WORD_ADDR_W-1:0] wr_ptr_q;
  logic      [WORD_COUNT_W-1:0] words_q;
  logic                         refill_inflight_q;

  seg_word_t                    out_ids_q;
  logic      [  ID_COUNT_W-1:0] out_count_q;
  seg_word_t                    in_ids_q;
  logic      [  ID_COUNT_W-1:0] in_count_q;

  logic      [  ID_COUNT_W-1:0] in_slot;
  logic                         pop_out;
  logic                         pop_in;
  logic                         in_full;
  logic                         word_write;
  logic                         refill;

  // reset walk: word w holds rows 2w and 2w + 1, groups 0 to 2 each
  always_comb begin
    for (int slot = 0; slot < WORD_IDS; slot++) begin
      init_data[slot] = {init_word_q, 1'(slot / GROUPS), GROUP_W'(slot % GROUPS)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_word_q <= '0;
    end else if (init_busy_q) begin
      init_word_q <= init_word_q + 1'b1;
      init_busy_q <= init_word_q != WORD_ADDR_W'(WORDS - 1);
    end
  end

  assign init_done = !init_busy_q;

  // pop from the output stage, or from the input stage when the RAM has nothing left
  assign pop_valid = out_count_q != 0 || in_count_q != 0;
  assign pop_out = pop && out_count_q != 0;
  assign pop_in = pop && out_count_q == 0;
  assign pop_id = (out_count_q != 0) ? out_ids_q[ID_COUNT_W'(WORD_IDS)-out_count_q] : in_ids_q[in_count_q-1'b1];

  assign in_full = in_count_q == ID_COUNT_W'(WORD_IDS);
  assign word_write = push && !pop_in && in_full;

  assign refill = !refill_inflight_q && words_q != 0 && !init_busy_q &&
      (out_count_q == 0 || (out_count_q == 1 && pop_out));

  // word RAM
  assign ram_rd_en = refill;
  assign ram_rd_addr = rd_ptr_q;
  assign ram_wr_en = init_busy_q || word_write;
  assign ram_wr_addr = init_busy_q ? init_word_q : wr_ptr_q;
  assign ram_wr_data = init_busy_q ? init_data : in_ids_q;

  ugr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_words (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // word pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (init_busy_q || word_write || refill) begin
      words_q <= init_busy_q ? WORD_COUNT_W'(WORDS) :
          words_q + WORD_COUNT_W'(word_write) - WORD_COUNT_W'(refill);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (refill) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (word_write) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_inflight_q <= 1'b0;
    end else if (refill || refill_inflight_q) begin
      refill_inflight_q <= refill;
    end
  end

  // output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (refill_inflight_q) begin
      out_count_q <= ID_COUNT_W'(WORD_IDS);
    end else if (pop_out) begin
      out_count_q <= out_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_inflight_q) begin
      out_ids_q <= ram_rd_data;
    end
  end

  // input stage, used as a stack so a push and a pop in one cycle swap the top id
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= '0;
    end else if (push && !pop_in) begin
      in_count_q <= in_full ? ID_COUNT_W'(1) : in_count_q + 1'b1;
    end else if (pop_in && !push) begin
      in_count_q <= in_count_q - 1'b1;
    end
  end

  assign in_slot = (pop_in || in_full) ? in_count_q - 1'b1 : in_count_q;

  always_ff @(posedge clk) begin
    if (push) begin
      if (word_write) begin
        in_ids_q[0] <= push_id;
      end else begin
        in_ids_q[in_slot] <= push_id;
      end
    end
  end

endmodule
