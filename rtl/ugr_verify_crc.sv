module ugr_verify_crc
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // information pairs in order
    input logic       in_valid,
    input logic       in_first,
    input logic       in_final,
    input logic       in_zero_page,
    input pair_data_t in_data,

    // check against the stored value, three cycles after the final pair
    output logic crc_ok
);

  localparam int unsigned BLOCK_BITS = 2 * LIFT;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_BITS = BLOCK_BITS / GROUPS;
  localparam int unsigned FINAL_PAIR = (INFO_COLS - 1) / 2;
  localparam int unsigned TAIL_BITS = INFO_COLS * LIFT - CRC_W - FINAL_PAIR * BLOCK_BITS;
  localparam logic [CRC_W-1:0] POLY = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] INIT = '1;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_masks_t;
  typedef logic [CRC_W-1:0][BLOCK_BITS-1:0] data_masks_t;

  // one reflected step over a zero bit
  function automatic logic [CRC_W-1:0] zero_step(logic [CRC_W-1:0] state);
    return (state >> 1) ^ (state[0] ? POLY : '0);
  endfunction

  // masks[j][i] is bit j of the state after 'bits' zero bits from state bit i alone
  function automatic state_masks_t state_masks(int unsigned bits);
    state_masks_t masks;
    for (int i = 0; i < CRC_W; i++) begin
      logic [CRC_W-1:0] state;
      state = '0;
      state[i] = 1'b1;
      for (int unsigned step = 0; step < bits; step++) begin
        state = zero_step(state);
      end
      for (int j = 0; j < CRC_W; j++) begin
        masks[j][i] = state[j];
      end
    end
    return masks;
  endfunction

  // masks[j][k] is bit j of the state from block bit k alone, starting from zero
  function automatic data_masks_t data_masks();
    data_masks_t             masks;
    logic        [CRC_W-1:0] state;
    state = POLY;
    for (int k = BLOCK_BITS - 1; k >= 0; k--) begin
      for (int j = 0; j < CRC_W; j++) begin
        masks[j][k] = state[j];
      end
      state = zero_step(state);
    end
    return masks;
  endfunction

  function automatic logic [CRC_W-1:0] apply(state_masks_t masks, logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int j = 0; j < CRC_W; j++) begin
      result[j] = ^(masks[j] & state);
    end
    return result;
  endfunction

  localparam state_masks_t BLOCK_MASKS = state_masks(BLOCK_BITS);
  localparam state_masks_t TAIL_MASKS = state_masks(TAIL_BITS);
  localparam data_masks_t DATA_MASKS = data_masks();
  localparam logic [CRC_W-1:0] FIRST_STATE = apply(BLOCK_MASKS, INIT);

  // c1: data term in four partial sums; the final pair is aligned to the block end
  logic [BLOCK_BITS-1:0] block;
  logic [GROUPS-1:0][CRC_W-1:0] partial;

  always_comb begin
    block = {in_data[1], in_data[0]};
    if (in_final) begin
      block = {in_data[0][TAIL_BITS-1:0], (BLOCK_BITS - TAIL_BITS)'(0)};
    end
    for (int group = 0; group < GROUPS; group++) begin
      for (int j = 0; j < CRC_W; j++) begin
        partial[group][j] = ^(block[group*GROUP_BITS+:GROUP_BITS] &
                              DATA_MASKS[j][group*GROUP_BITS+:GROUP_BITS]);
      end
    end
  end

  logic                         c2_valid_q;
  logic                         c2_first_q;
  logic                         c2_final_q;
  logic [GROUPS-1:0][CRC_W-1:0] c2_partial_q;
  logic [ CRC_W-1:0]            stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
      c2_first_q <= 1'b0;
      c2_final_q <= 1'b0;
    end else if (in_valid || c2_valid_q || c2_first_q || c2_final_q) begin
      c2_valid_q <= in_valid;
      c2_first_q <= in_valid && in_first;
      c2_final_q <= in_valid && in_final;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) c2_partial_q <= partial;
  end

  logic stored_en;
  assign stored_en = in_valid && in_final;

  // A parity page of an even member count stores the CRC of its bytes XOR the CRC of a zero
  // page, so that term is removed from the stored value before the compare.
  always_ff @(posedge clk) begin
    if (stored_en) stored_q <= in_data[0][LIFT-1-:CRC_W] ^ (in_zero_page ? CRC_ZERO_PAGE : '0);
  end

  // c2: state update
  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] state_d;

  always_comb begin
    data_term = '0;
    for (int group = 0; group < GROUPS; group++) begin
      data_term ^= c2_partial_q[group];
    end
    if (c2_first_q) state_d = FIRST_STATE ^ data_term;
    else if (c2_final_q) state_d = apply(TAIL_MASKS, state_q) ^ data_term;
    else state_d = apply(BLOCK_MASKS, state_q) ^ data_term;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= '0;
    else if (c2_valid_q) state_q <= state_d;
  end

  // c3: compare with the stored value
  logic c3_final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3_final_q <= 1'b0;
    else if (c2_final_q || c3_final_q) c3_final_q <= c2_final_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_ok <= 1'b0;
    else if (c3_final_q) crc_ok <= ~state_q == stored_q;
  end

endmodule
