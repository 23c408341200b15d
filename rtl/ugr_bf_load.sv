module ugr_bf_load
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
  import ugr_line_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job from the buffer pool
    input  logic              pool_load_start_valid,
    input  tag_t              pool_load_start_tag,
    input  slot_t             pool_load_start_slot,
    input  logic  [COL_W-1:0] pool_load_start_cols,
    output logic              load_pool_idle,

    // plane reads
    output logic         bf_sbuf_rd_valid,
    output sbuf_rd_req_t bf_sbuf_rd_req,
    input  logic         sbuf_bf_rd_ready,
    input  logic         llr_bf_pair_valid,
    input  hard_pair_t   llr_bf_pair,
    input  logic         llr_bf_count_valid,
    input  hard_count_t  llr_bf_count,

    // column lists
    output logic          bf_code_load_valid,
    output code_col_req_t bf_code_load_req,
    input  pair_list_t    code_bf_load_list,

    // buffer writes
    output logic                 load_buf_y_wr_en,
    output logic  [Y_ADDR_W-1:0] load_buf_y_wr_addr,
    output line_t [         1:0] load_buf_y_wr_data,
    output logic                 load_buf_d_wr_en,
    output logic  [D_ADDR_W-1:0] load_buf_d_wr_addr,

    // load outcome
    output logic                    load_pool_done_valid,
    output logic [ BIT_COUNT_W-1:0] load_pool_done_ones,
    output logic                    load_pool_done_erased,
    output logic [SYN_WEIGHT_W-1:0] load_pool_done_weight
);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_RUN,
    LOAD_OUT,
    LOAD_SUM,
    LOAD_DONE
  } load_state_e;

  localparam int unsigned ARRIVE_STAGES = 3;
  localparam int unsigned SUM_STAGES = 2;

  load_state_e state_q;
  tag_t tag_q;
  slot_t slot_q;
  logic [COL_W-1:0] cols_q;
  pair_t last_pair_q;
  pair_t req_pair_q;
  logic req_done_q;
  logic last_seen_q;
  logic count_seen_q;
  logic [BIT_COUNT_W-1:0] ones_q;
  logic erased_q;
  logic [SYN_CNT_W-1:0] out_cnt_q;
  logic [SYN_WEIGHT_W-1:0] weight_q;

  logic start;
  logic req_fire;
  logic arrive_all;
  logic out_en;
  logic out_last;
  logic [SUM_STAGES:1] sum_valid_q;

  // arrival pipeline
  logic [ARRIVE_STAGES:1] arrive_valid_q;
  line_t [1:0] y_s1_q;
  line_t [1:0] y_s2_q;
  line_t [PAIR_CIRCS-1:0] rot_s3_q;
  row_hot_t [PAIR_CIRCS-1:0] hot_s3_q;
  line_t [ROWS_MAX-1:0] acc_q;
  line_t [1:0] y_masked;
  line_t [PAIR_CIRCS-1:0] rot_s2;
  row_hot_t [PAIR_CIRCS-1:0] hot_s2;
  line_t [ROWS_MAX-1:0] acc_delta;
  group_count_t [1:0][LINE_GROUPS-1:0] group_q;
  logic [PAIR_COUNT_W-1:0] pair_weight;
  logic [PAIR_COUNT_W-1:0] pair_weight_q;

  assign start = pool_load_start_valid && (state_q == LOAD_IDLE);
  assign load_pool_idle = (state_q == LOAD_IDLE);

  // plane requests
  assign bf_sbuf_rd_valid = (state_q == LOAD_RUN) && !req_done_q;
  assign bf_sbuf_rd_req.tag = tag_q;
  assign bf_sbuf_rd_req.pair = req_pair_q;
  assign bf_sbuf_rd_req.cols_valid = {({req_pair_q, 1'b1} < cols_q), 1'b1};
  assign bf_sbuf_rd_req.first = (req_pair_q == '0);
  assign bf_sbuf_rd_req.last = (req_pair_q == last_pair_q);
  assign req_fire = bf_sbuf_rd_valid && sbuf_bf_rd_ready;

  // arrivals and list fetch
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      y_masked[h] = llr_bf_pair.cols_valid[h] ? llr_bf_pair.data[h] : '0;
    end
  end

  assign bf_code_load_valid = llr_bf_pair_valid;
  assign bf_code_load_req.slot = slot_q;
  assign bf_code_load_req.pair = llr_bf_pair.pair;

  assign arrive_all = last_seen_q && (arrive_valid_q == '0) && !llr_bf_pair_valid;

  // rotate into check order
  always_comb begin
    for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
      rot_s2[k] = rotate_down(y_s2_q[k/COL_WEIGHT_MAX],
                              code_bf_load_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].shift);
      hot_s2[k] = row_hot(
        code_bf_load_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].valid,
        code_bf_load_list[k/COL_WEIGHT_MAX][k%COL_WEIGHT_MAX].row
      );
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < ROWS_MAX; r++) begin
      acc_delta[r] = '0;
      for (int unsigned k = 0; k < PAIR_CIRCS; k++) begin
        acc_delta[r] = acc_delta[r] ^ (rot_s3_q[k] & {LIFT{hot_s3_q[k][r]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q <= '0;
    end else if (state_q != LOAD_IDLE) begin
      arrive_valid_q <= {arrive_valid_q[ARRIVE_STAGES-1:1], llr_bf_pair_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (llr_bf_pair_valid) begin
      y_s1_q <= y_masked;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid_q[1]) begin
      y_s2_q <= y_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid_q[2]) begin
      rot_s3_q <= rot_s2;
      hot_s3_q <= hot_s2;
    end
  end

  // buffer writes
  assign out_en = (state_q == LOAD_OUT);
  assign out_last = out_en && (out_cnt_q == SYN_CNT_W'(SYN_ROWS_PER_HALF - 1));

  assign load_buf_y_wr_en = llr_bf_pair_valid || out_en;
  assign load_buf_y_wr_addr = out_en ? Y_ADDR_W'(SYN_BASE + out_cnt_q) : Y_ADDR_W'(llr_bf_pair.pair);
  assign load_buf_y_wr_data = out_en ? {acc_q[1], acc_q[0]} : y_masked;
  assign load_buf_d_wr_en = llr_bf_pair_valid;
  assign load_buf_d_wr_addr = D_ADDR_W'(llr_bf_pair.pair);

  // syndrome accumulator, shifted out two rows per cycle so it ends cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (out_en) begin
      acc_q <= {{2{line_t'('0)}}, acc_q[ROWS_MAX-1:2]};
    end else if (arrive_valid_q[3]) begin
      acc_q <= acc_q ^ acc_delta;
    end
  end

  // load syndrome weight
  always_ff @(posedge clk) begin
    if (out_en) begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned g = 0; g < LINE_GROUPS; g++) begin
          group_q[h][g] <= group_ones(acc_q[h][g*POP_GROUP+:POP_GROUP]);
        end
      end
    end
  end

  assign pair_weight = {1'b0, line_ones(group_q[0])} + {1'b0, line_ones(group_q[1])};

  always_ff @(posedge clk) begin
    if (sum_valid_q[1]) begin
      pair_weight_q <= pair_weight;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else if (state_q != LOAD_IDLE) begin
      sum_valid_q <= {sum_valid_q[SUM_STAGES-1:1], out_en};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= '0;
    end else if (start) begin
      weight_q <= '0;
    end else if (sum_valid_q[2]) begin
      weight_q <= weight_q + SYN_WEIGHT_W'(pair_weight_q);
    end
  end

  // job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOAD_IDLE;
    end else if (start || (state_q != LOAD_IDLE)) begin
      case (state_q)
        LOAD_IDLE: if (start) state_q <= LOAD_RUN;
        LOAD_RUN:  if (arrive_all) state_q <= LOAD_OUT;
        LOAD_OUT:  if (out_last) state_q <= LOAD_SUM;
        LOAD_SUM:  if ((sum_valid_q == '0) && count_seen_q) state_q <= LOAD_DONE;
        LOAD_DONE: state_q <= LOAD_IDLE;
        default:   state_q <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      slot_q <= '0;
      cols_q <= '0;
      last_pair_q <= '0;
    end else if (start) begin
      tag_q <= pool_load_start_tag;
      slot_q <= pool_load_start_slot;
      cols_q <= pool_load_start_cols;
      last_pair_q <= pair_t'((pool_load_start_cols - 1'b1) >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pair_q <= '0;
      req_done_q <= 1'b0;
    end else if (start) begin
      req_pair_q <= '0;
      req_done_q <= 1'b0;
    end else if (req_fire) begin
      req_pair_q <= req_pair_q + 1'b1;
      req_done_q <= (req_pair_q == last_pair_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q <= 1'b0;
    end else if (start || (llr_bf_pair_valid && llr_bf_pair.last)) begin
      last_seen_q <= !start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cnt_q <= '0;
    end else if (start || out_en) begin
      out_cnt_q <= start ? '0 : out_cnt_q + 1'b1;
    end
  end

  // ones count and erased flag of the page
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_seen_q <= 1'b0;
      ones_q <= '0;
      erased_q <= 1'b0;
    end else if (start) begin
      count_seen_q <= 1'b0;
    end else if (llr_bf_count_valid && (state_q != LOAD_IDLE)) begin
      count_seen_q <= 1'b1;
      ones_q <= llr_bf_count.ones;
      erased_q <= llr_bf_count.erased;
    end
  end

  assign load_pool_done_valid  = (state_q == LOAD_DONE);
  assign load_pool_done_ones   = ones_q;
  assign load_pool_done_erased = erased_q;
  assign load_pool_done_weight = weight_q;

endmodule
