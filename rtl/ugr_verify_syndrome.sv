module ugr_verify_syndrome
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // one pair with its column lists
    input logic        in_valid,
    input logic        in_first,
    input logic        in_last,
    input pair_valid_t in_cols_valid,
    input pair_data_t  in_data,
    input pair_list_t  in_list,

    // zero check after the last pair
    output logic done,
    output logic syndrome_ok
);

  localparam int unsigned SHIFT_STAGES = $clog2(LIFT);

  typedef line_t [1:0][COL_WEIGHT_MAX-1:0] rotated_t;
  typedef logic [1:0][COL_WEIGHT_MAX-1:0][ROWS_MAX-1:0] row_hits_t;

  // lane i of the result is lane (i + shift) mod 256 of the column
  function automatic line_t rotate_down(line_t column, logic [SHIFT_W-1:0] shift);
    line_t result;
    result = column;
    for (int stage = 0; stage < SHIFT_STAGES; stage++) begin
      if (shift[stage]) begin
        result = LIFT'({result, result} >> (1 << stage));
      end
    end
    return result;
  endfunction

  // r1: rotated columns and the row each one lands in
  rotated_t  rotated;
  row_hits_t hits;

  always_comb begin
    for (int col = 0; col < 2; col++) begin
      for (int entry = 0; entry < COL_WEIGHT_MAX; entry++) begin
        rotated[col][entry] = rotate_down(in_data[col], in_list[col][entry].shift);
        for (int row = 0; row < ROWS_MAX; row++) begin
          hits[col][entry][row] = in_cols_valid[col] && in_list[col][entry].valid &&
              in_list[col][entry].row == ROW_W'(row);
        end
      end
    end
  end

  logic      r1_valid_q;
  logic      r1_first_q;
  logic      r1_last_q;
  rotated_t  r1_rotated_q;
  row_hits_t r1_hits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_first_q <= 1'b0;
      r1_last_q  <= 1'b0;
    end else if (in_valid || r1_valid_q || r1_first_q || r1_last_q) begin
      r1_valid_q <= in_valid;
      r1_first_q <= in_valid && in_first;
      r1_last_q  <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      r1_rotated_q <= rotated;
      r1_hits_q    <= hits;
    end
  end

  // r2: syndrome accumulation, cleared by the first pair
  line_t [ROWS_MAX-1:0] syndrome_q;
  line_t [ROWS_MAX-1:0] syndrome_d;

  // rows of one column are distinct, so its terms for a row can be ored
  line_t [ROWS_MAX-1:0][1:0] column_term;

  always_comb begin
    for (int row = 0; row < ROWS_MAX; row++) begin
      for (int col = 0; col < 2; col++) begin
        column_term[row][col] = '0;
        for (int entry = 0; entry < COL_WEIGHT_MAX; entry++) begin
          column_term[row][col] |= r1_rotated_q[col][entry] & {LIFT{r1_hits_q[col][entry][row]}};
        end
      end
      syndrome_d[row] = (r1_first_q ? '0 : syndrome_q[row]) ^ column_term[row][0] ^
          column_term[row][1];
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) syndrome_q <= syndrome_d;
  end

  // r3: rows reduced, r4: verdict
  logic                r2_last_q;
  logic                r3_last_q;
  logic [ROWS_MAX-1:0] row_nonzero_q;
  logic [ROWS_MAX-1:0] row_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_last_q <= 1'b0;
      r3_last_q <= 1'b0;
    end else if (r1_last_q || r2_last_q || r3_last_q) begin
      r2_last_q <= r1_last_q;
      r3_last_q <= r2_last_q;
    end
  end

  always_comb begin
    for (int row = 0; row < ROWS_MAX; row++) begin
      row_nonzero[row] = |syndrome_q[row];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_nonzero_q <= '0;
    else if (r2_last_q) row_nonzero_q <= row_nonzero;
  end

  assign done        = r3_last_q;
  assign syndrome_ok = ~|row_nonzero_q;

endmodule
