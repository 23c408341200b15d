module ugr_code_layers
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // start after the column walk
    input logic              start,
    input slot_t             slot,
    input logic  [ROW_W-1:0] rows,

    // shadow matrix reads
    output logic                               shadow_en,
    output logic        [$clog2(COLS_MAX)-1:0] shadow_addr,
    input  circ_entry_t [        ROWS_MAX-1:0] shadow_rdata,

    // result
    output logic              done,
    output logic [CIRC_W-1:0] entries,

    // ugr_ms read port
    input  logic            ms_code_layer_valid,
    input  code_layer_req_t ms_code_layer_req,
    output layer_slot_t     code_ms_layer
);

  localparam int unsigned SLOT_DEPTH = CIRCS_MAX;
  localparam int unsigned LIST_DEPTH = NUM_SLOTS * SLOT_DEPTH;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned POS_W = $clog2(LAYER_WEIGHT_MAX + 1);
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned TURN_CYCLES = 3;
  localparam int unsigned TURN_W = $clog2(TURN_CYCLES);
  localparam int unsigned READ_STAGES = 2;

  if (CODE_LIST_LATENCY != READ_STAGES) begin : g_bad_latency
    $error("ugr_code_layers reads in %0d cycles, not %0d", READ_STAGES, CODE_LIST_LATENCY);
  end

  typedef struct packed {
    layer_circ_t      circ;
    logic [ROW_W-1:0] layer;
    logic             first;
    logic             last;
  } even_word_t;

  typedef logic [1:0][GROUPS-1:0][POS_W-1:0] group_count_t;

  // pass and column walk
  typedef enum logic [1:0] {
    LAYERS_IDLE,
    LAYERS_WALK,
    LAYERS_TURN
  } layers_state_e;

  layers_state_e                   state_q;
  logic          [      ROW_W-1:0] rows_q;
  logic          [      COL_W-1:0] cols_q;
  logic          [LIST_ADDR_W-1:0] slot_base_q;
  logic          [      ROW_W-1:0] pass_q;
  logic          [      COL_W-1:0] col_q;
  logic          [     TURN_W-1:0] turn_q;
  logic                            walk_last;
  logic                            turn_last;
  logic                            pass_last;
  logic                            swap;
  logic                            walk_en;

  assign walk_last = state_q == LAYERS_WALK && col_q == cols_q - 1'b1;
  assign turn_last = state_q == LAYERS_TURN && turn_q == TURN_W'(TURN_CYCLES - 1);
  assign pass_last = pass_q == rows_q;
  assign swap      = turn_last;
  assign walk_en   = start || state_q != LAYERS_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LAYERS_IDLE;
      pass_q  <= '0;
      col_q   <= '0;
      turn_q  <= '0;
    end else if (walk_en) begin
      if (start) begin
        state_q <= LAYERS_WALK;
        pass_q  <= '0;
        col_q   <= '0;
      end else if (walk_last) begin
        state_q <= LAYERS_TURN;
        turn_q  <= '0;
      end else if (state_q == LAYERS_WALK) begin
        col_q <= col_q + 1'b1;
      end else if (turn_last) begin
        state_q <= pass_last ? LAYERS_IDLE : LAYERS_WALK;
        pass_q  <= pass_q + 1'b1;
        col_q   <= '0;
      end else begin
        turn_q <= turn_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q      <= '0;
      cols_q      <= '0;
      slot_base_q <= '0;
    end else if (start) begin
      rows_q      <= rows;
      cols_q      <= COL_W'(rows) + COL_W'(INFO_COLS);
      slot_base_q <= LIST_ADDR_W'(slot) * LIST_ADDR_W'(SLOT_DEPTH);
    end
  end

  assign shadow_en   = state_q == LAYERS_WALK;
  assign shadow_addr = col_q;

  // Pass p counts row p and places the circulants of row p - 1.
  logic             count_on_q;
  logic [ROW_W-1:0] count_row_q;
  logic [ROW_W-1:0] count_prev_q;
  logic [ROW_W-1:0] count_next_q;
  logic             write_on_q;
  logic [ROW_W-1:0] write_row_q;
  logic [ROW_W-1:0] write_prev_q;
  logic [ROW_W-1:0] write_next_q;
  logic [ROW_W-1:0] next_pass;
  logic             rows_en;

  assign next_pass = pass_q + 1'b1;
  assign rows_en   = start || swap;

  // Row 0 follows row R - 1 because iterations wrap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_on_q   <= 1'b0;
      count_row_q  <= '0;
      count_prev_q <= '0;
      count_next_q <= '0;
      write_on_q   <= 1'b0;
      write_row_q  <= '0;
      write_prev_q <= '0;
      write_next_q <= '0;
    end else if (rows_en) begin
      if (start) begin
        count_on_q   <= 1'b1;
        count_row_q  <= '0;
        count_prev_q <= rows - 1'b1;
        count_next_q <= ROW_W'(1);
        write_on_q   <= 1'b0;
      end else begin
        count_on_q   <= next_pass < rows_q;
        count_row_q  <= next_pass;
        count_prev_q <= pass_q;
        count_next_q <= next_pass + 1'b1 == rows_q ? '0 : next_pass + 1'b1;
        write_on_q   <= 1'b1;
        write_row_q  <= pass_q;
        write_prev_q <= pass_q == '0 ? rows_q - 1'b1 : pass_q - 1'b1;
        write_next_q <= next_pass == rows_q ? '0 : next_pass;
      end
    end
  end

  // s1 shadow word
  logic             s1_valid_q;
  logic [COL_W-1:0] s1_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_col_q   <= '0;
    end else if (shadow_en || s1_valid_q) begin
      s1_valid_q <= shadow_en;
      s1_col_q   <= col_q;
    end
  end

  // The group number is the order in the list: shared with the next layer only, with neither,
  // with both, with the previous layer only.
  function automatic logic [GROUP_W-1:0] group_of(logic prev_valid, logic next_valid);
    return {prev_valid, !next_valid};
  endfunction

  logic               count_hit;
  logic [GROUP_W-1:0] count_group;
  logic               write_hit;
  logic [GROUP_W-1:0] write_group;

  assign count_hit = s1_valid_q && count_on_q && shadow_rdata[count_row_q].valid;
  assign count_group = group_of(shadow_rdata[count_prev_q].valid, shadow_rdata[count_next_q].valid);
  assign write_hit = s1_valid_q && write_on_q && shadow_rdata[write_row_q].valid;
  assign write_group = group_of(shadow_rdata[write_prev_q].valid, shadow_rdata[write_next_q].valid);

  // counts per parity and group
  group_count_t count_q;
  logic         count_en;

  assign count_en = start || swap || count_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (count_en) begin
      if (start || swap) count_q <= '0;
      else count_q[s1_col_q[0]][count_group] <= count_q[s1_col_q[0]][count_group] + 1'b1;
    end
  end

  // layer layout at the swap
  group_count_t                        start_d;
  logic         [      1:0][POS_W-1:0] stream_length;
  logic         [POS_W-1:0]            layer_length;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      start_d[parity][0] = '0;
      for (int group = 1; group < GROUPS; group++) begin
        start_d[parity][group] = start_d[parity][group-1] + count_q[parity][group-1];
      end
      stream_length[parity] = start_d[parity][GROUPS-1] + count_q[parity][GROUPS-1];
    end
    layer_length = stream_length[0] > stream_length[1] ? stream_length[0] : stream_length[1];
  end

  group_count_t                   start_q;
  logic         [      POS_W-1:0] length_q;
  logic         [LIST_ADDR_W-1:0] row_base_q;
  logic         [     CIRC_W-1:0] total_q;
  logic                           pad_ram_q;
  logic         [      POS_W-1:0] pad_pos_q;
  logic                           layout_en;

  assign layout_en = start || swap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q    <= '0;
      length_q   <= '0;
      row_base_q <= '0;
      total_q    <= '0;
    end else if (layout_en) begin
      start_q    <= start ? '0 : start_d;
      length_q   <= start ? '0 : layer_length;
      row_base_q <= start ? '0 : slot_base_q + LIST_ADDR_W'(total_q);
      total_q    <= start ? '0 : total_q + CIRC_W'(layer_length);
    end
  end

  // s2 place in the stream
  logic                       s2_valid_q;
  logic                       s2_parity_q;
  logic         [GROUP_W-1:0] s2_group_q;
  logic         [  COL_W-1:0] s2_col_q;
  logic         [SHIFT_W-1:0] s2_shift_q;
  group_count_t               placed_q;
  logic                       placed_en;
  logic         [  POS_W-1:0] s2_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid_q <= 1'b0;
    else if (write_hit || s2_valid_q) s2_valid_q <= write_hit;
  end

  always_ff @(posedge clk) begin
    if (write_hit) begin
      s2_parity_q <= s1_col_q[0];
      s2_group_q  <= write_group;
      s2_col_q    <= s1_col_q;
      s2_shift_q  <= shadow_rdata[write_row_q].shift;
    end
  end

  assign s2_pos    = start_q[s2_parity_q][s2_group_q] + placed_q[s2_parity_q][s2_group_q];
  assign placed_en = swap || s2_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) placed_q <= '0;
    else if (placed_en) begin
      if (swap) placed_q <= '0;
      else placed_q[s2_parity_q][s2_group_q] <= placed_q[s2_parity_q][s2_group_q] + 1'b1;
    end
  end

  // s3 list write
  logic               s3_valid_q;
  logic               s3_parity_q;
  logic [  POS_W-1:0] s3_pos_q;
  logic [  COL_W-1:0] s3_col_q;
  logic [SHIFT_W-1:0] s3_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid_q <= 1'b0;
    else if (s2_valid_q || s3_valid_q) s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_parity_q <= s2_parity_q;
      s3_pos_q    <= s2_pos;
      s3_col_q    <= s2_col_q;
      s3_shift_q  <= s2_shift_q;
    end
  end

  // The shorter stream of a layer is filled up to the layer length with invalid entries. The
  // fill takes the cycles in which its ram has no circulant to write, and a pass has more
  // such cycles than a layer has entries.
  logic pad_on;
  logic pad_write;
  logic pad_en;

  assign pad_on    = pad_pos_q < length_q;
  assign pad_write = pad_on && !(s3_valid_q && s3_parity_q == pad_ram_q);
  assign pad_en    = layout_en || pad_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_ram_q <= 1'b0;
      pad_pos_q <= '0;
    end else if (pad_en) begin
      if (start) begin
        pad_ram_q <= 1'b0;
        pad_pos_q <= '0;
      end else if (swap) begin
        pad_ram_q <= stream_length[1] < stream_length[0];
        pad_pos_q <= stream_length[1] < stream_length[0] ? stream_length[1] : stream_length[0];
      end else begin
        pad_pos_q <= pad_pos_q + 1'b1;
      end
    end
  end

  // even and odd list rams
  logic        [      1:0]                  list_write;
  logic        [      1:0][LIST_ADDR_W-1:0] list_write_addr;
  logic        [POS_W-1:0]                  even_pos;
  even_word_t                               even_write_data;
  layer_circ_t                              odd_write_data;
  layer_circ_t                              s3_circ;
  logic        [      1:0]                  list_wr_en_q;
  logic        [      1:0][LIST_ADDR_W-1:0] list_wr_addr_q;
  even_word_t                               even_wr_data_q;
  layer_circ_t                              odd_wr_data_q;

  assign s3_circ = '{valid: 1'b1, col: s3_col_q, shift: s3_shift_q};

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      if (s3_valid_q && s3_parity_q == parity[0]) begin
        list_write[parity]      = 1'b1;
        list_write_addr[parity] = row_base_q + LIST_ADDR_W'(s3_pos_q);
      end else begin
        list_write[parity]      = pad_write && pad_ram_q == parity[0];
        list_write_addr[parity] = row_base_q + LIST_ADDR_W'(pad_pos_q);
      end
    end
    even_pos = s3_valid_q && !s3_parity_q ? s3_pos_q : pad_pos_q;
    even_write_data = '{
        circ: s3_valid_q && !s3_parity_q ? s3_circ : '0,
        layer: write_row_q,
        first: even_pos == '0,
        last: even_pos == length_q - 1'b1
    };
    odd_write_data = s3_valid_q && s3_parity_q ? s3_circ : '0;
  end

  // The ram writes are registered so that their enables are flops held low by the reset. In
  // simulation those flops are random until the first clock edge, which can therefore write one
  // stray entry. The entry is rewritten by the first compile of its slot before any read, or lies
  // beyond the entries of the slot. The last write is taken at the edge that ends the done cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) list_wr_en_q <= '0;
    else if (list_write != '0 || list_wr_en_q != '0) list_wr_en_q <= list_write;
  end

  always_ff @(posedge clk) begin
    if (list_write != '0) begin
      list_wr_addr_q <= list_write_addr;
      even_wr_data_q <= even_write_data;
      odd_wr_data_q  <= odd_write_data;
    end
  end

  // walk result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done <= 1'b0;
    else if ((swap && pass_last) || done) done <= swap && pass_last;
  end

  assign entries = total_q;

  // read port
  logic        [LIST_ADDR_W-1:0] rd_addr;
  logic                          rd_s1_valid_q;
  even_word_t                    even_rd_data;
  layer_circ_t                   odd_rd_data;

  assign rd_addr = LIST_ADDR_W'(ms_code_layer_req.slot) * LIST_ADDR_W'(SLOT_DEPTH) +
      LIST_ADDR_W'(ms_code_layer_req.index);

  ugr_ram_1r1w #(
      .WIDTH($bits(even_word_t)),
      .DEPTH(LIST_DEPTH)
  ) u_even (
      .clk    (clk),
      .rd_en  (ms_code_layer_valid),
      .rd_addr(rd_addr),
      .rd_data(even_rd_data),
      .wr_en  (list_wr_en_q[0]),
      .wr_addr(list_wr_addr_q[0]),
      .wr_data(even_wr_data_q)
  );

  ugr_ram_1r1w #(
      .WIDTH($bits(layer_circ_t)),
      .DEPTH(LIST_DEPTH)
  ) u_odd (
      .clk    (clk),
      .rd_en  (ms_code_layer_valid),
      .rd_addr(rd_addr),
      .rd_data(odd_rd_data),
      .wr_en  (list_wr_en_q[1]),
      .wr_addr(list_wr_addr_q[1]),
      .wr_data(odd_wr_data_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_s1_valid_q <= 1'b0;
    else if (ms_code_layer_valid || rd_s1_valid_q) rd_s1_valid_q <= ms_code_layer_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_ms_layer <= '0;
    end else if (rd_s1_valid_q) begin
      code_ms_layer <= '{
          circ: {odd_rd_data, even_rd_data.circ},
          layer: even_rd_data.layer,
          layer_first: even_rd_data.first,
          layer_last: even_rd_data.last
      };
    end
  end

endmodule
