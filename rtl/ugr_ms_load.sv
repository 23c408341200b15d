module ugr_ms_load
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job from the set pool
    input  logic                      pool_load_start_valid,
    input  tag_t                      pool_load_start_tag,
    input  slot_t                     pool_load_start_slot,
    input  logic    [SOFT_SLOT_W-1:0] pool_load_start_soft_slot,
    input  logic    [    PTYPE_W-1:0] pool_load_start_ptype,
    input  logic    [   BUCKET_W-1:0] pool_load_start_bucket,
    input  assist_t                   pool_load_start_assist,
    input  logic    [      COL_W-1:0] pool_load_start_cols,
    output logic                      load_pool_idle,

    // soft plane reads
    output logic                     ms_llr_table_valid,
    output llr_rd_req_t              ms_llr_table_req,
    output logic                     ms_sbuf_soft_rd_valid,
    input  logic                     sbuf_ms_soft_rd_ready,
    output soft_rd_req_t             ms_sbuf_soft_rd_req,
    input  logic                     llr_ms_col_valid,
    input  logic         [COL_W-1:0] llr_ms_col_col,
    input  logic                     llr_ms_col_last,
    input  llr_col_t                 llr_ms_col_llr,
    input  line_t                    llr_ms_col_hard,

    output logic                   ms_sbuf_slot_release_valid,
    output logic [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot,

    // posterior writes into the set being loaded
    output logic       [1:0] load_post_wr_en,
    output bank_addr_t       load_post_wr_addr,
    output post_word_t       load_post_wr_data,
    output logic       [1:0] load_frame_wr_en,

    output logic                   load_pool_done_valid,
    output logic [BIT_COUNT_W-1:0] load_pool_done_count
);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_TABLE,
    LOAD_WAIT,
    LOAD_READ,
    LOAD_COLS
  } load_state_e;

  localparam int unsigned TABLE_WAIT = LLR_RD_LATENCY;
  localparam int unsigned TABLE_WAIT_W = $clog2(TABLE_WAIT + 1);
  localparam llr_t LLR_LOWEST = {1'b1, {(LLR_W - 1) {1'b0}}};

  load_state_e state_q;
  tag_t tag_q;
  slot_t slot_q;
  logic [SOFT_SLOT_W-1:0] soft_slot_q;
  logic [PTYPE_W-1:0] ptype_q;
  logic [BUCKET_W-1:0] bucket_q;
  assist_t assist_q;
  logic [COL_W-1:0] last_col_q;
  logic [COL_W-1:0] rd_col_q;
  logic [TABLE_WAIT_W-1:0] wait_q;
  logic start;
  logic rd_fire;

  logic col_valid_q;
  logic [COL_W-1:0] col_q;
  logic col_last_q;
  llr_col_t col_llr_q;
  line_t col_hard_q;
  logic count_valid_q;
  logic count_last_q;
  line_groups_t count_groups_q;
  logic sum_valid_q;
  logic sum_last_q;
  lane_count_t sum_q;
  logic [BIT_COUNT_W-1:0] total_q;
  post_word_t word;
  line_t channel_dec;

  assign start = pool_load_start_valid && (state_q == LOAD_IDLE);
  assign load_pool_idle = (state_q == LOAD_IDLE);
  assign rd_fire = ms_sbuf_soft_rd_valid && sbuf_ms_soft_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      slot_q <= '0;
      soft_slot_q <= '0;
      ptype_q <= '0;
      bucket_q <= '0;
      assist_q <= '0;
      last_col_q <= '0;
    end else if (start) begin
      tag_q <= pool_load_start_tag;
      slot_q <= pool_load_start_slot;
      soft_slot_q <= pool_load_start_soft_slot;
      ptype_q <= pool_load_start_ptype;
      bucket_q <= pool_load_start_bucket;
      assist_q <= pool_load_start_assist;
      last_col_q <= pool_load_start_cols - 1'b1;
    end
  end

  // table row, then soft reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= LOAD_IDLE;
      wait_q   <= '0;
      rd_col_q <= '0;
    end else if (start || (state_q != LOAD_IDLE)) begin
      case (state_q)
        LOAD_IDLE: begin
          state_q  <= LOAD_TABLE;
          rd_col_q <= '0;
        end
        LOAD_TABLE: begin
          state_q <= LOAD_WAIT;
          wait_q  <= '0;
        end
        LOAD_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == TABLE_WAIT_W'(TABLE_WAIT - 1)) state_q <= LOAD_READ;
        end
        LOAD_READ: begin
          if (rd_fire) begin
            rd_col_q <= rd_col_q + 1'b1;
            if (rd_col_q == last_col_q) state_q <= LOAD_COLS;
          end
        end
        LOAD_COLS: begin
          if (sum_valid_q && sum_last_q) state_q <= LOAD_IDLE;
        end
        default: state_q <= LOAD_IDLE;
      endcase
    end
  end

  assign ms_llr_table_valid = (state_q == LOAD_TABLE);
  assign ms_llr_table_req.slot = slot_q;
  assign ms_llr_table_req.ptype = ptype_q;
  assign ms_llr_table_req.bucket = bucket_q;
  assign ms_llr_table_req.assist = assist_q;

  assign ms_sbuf_soft_rd_valid = (state_q == LOAD_READ);
  assign ms_sbuf_soft_rd_req.tag = tag_q;
  assign ms_sbuf_soft_rd_req.soft_slot = soft_slot_q;
  assign ms_sbuf_soft_rd_req.col = rd_col_q;
  assign ms_sbuf_soft_rd_req.last = (rd_col_q == last_col_q);

  // column writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
    end else if (col_valid_q || llr_ms_col_valid) begin
      col_valid_q <= llr_ms_col_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_ms_col_valid) begin
      col_q <= llr_ms_col_col;
      col_last_q <= llr_ms_col_last;
      col_llr_q <= llr_ms_col_llr;
      col_hard_q <= llr_ms_col_hard;
    end
  end

  assign ms_sbuf_slot_release_valid = col_valid_q && col_last_q;
  assign ms_sbuf_slot_release_slot  = soft_slot_q;

  always_comb begin
    for (int unsigned l = 0; l < LIFT; l++) begin
      word[l].hard = col_hard_q[l];
      word[l].post = (col_llr_q[l] == LLR_LOWEST) ? -post_t'(CHANNEL_MAX) :
          post_t'({col_llr_q[l][LLR_W-1], col_llr_q[l]});
      channel_dec[l] = col_llr_q[l][LLR_W-1];
    end
  end

  assign load_post_wr_en   = col_valid_q ? (col_q[0] ? 2'b10 : 2'b01) : 2'b00;
  assign load_post_wr_addr = bank_addr_t'(col_q >> 1);
  assign load_post_wr_data = word;
  assign load_frame_wr_en  = load_post_wr_en;

  // differences from the hard page
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_last_q <= 1'b0;
      sum_valid_q <= 1'b0;
      sum_last_q <= 1'b0;
    end else if (col_valid_q || count_valid_q || sum_valid_q) begin
      count_valid_q <= col_valid_q;
      count_last_q <= col_valid_q && col_last_q;
      sum_valid_q <= count_valid_q;
      sum_last_q <= count_valid_q && count_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (col_valid_q) begin
      count_groups_q <= line_groups(channel_dec ^ col_hard_q);
    end
    if (count_valid_q) begin
      sum_q <= line_ones(count_groups_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (start || sum_valid_q) begin
      total_q <= start ? '0 : total_q + BIT_COUNT_W'(sum_q);
    end
  end

  assign load_pool_done_valid = sum_valid_q && sum_last_q;
  assign load_pool_done_count = total_q + BIT_COUNT_W'(sum_q);

endmodule
