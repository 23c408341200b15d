module ugr_bf
  import ugr_pkg::*;
  import ugr_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode requests and results
    input  logic        seq_bf_req_valid,
    input  bf_req_t     seq_bf_req,
    output logic        bf_seq_req_ready,
    output logic        bf_seq_result_valid,
    output dec_result_t bf_seq_result,
    input  logic        seq_bf_result_ready,
    input  tag_vec_t    intake_abort_vec,

    // hard plane load
    output logic         bf_sbuf_rd_valid,
    output sbuf_rd_req_t bf_sbuf_rd_req,
    input  logic         sbuf_bf_rd_ready,
    input  logic         llr_bf_pair_valid,
    input  hard_pair_t   llr_bf_pair,
    input  logic         llr_bf_count_valid,
    input  hard_count_t  llr_bf_count,

    // code
    input  code_cfg_vec_t                  code_slot_cfg,
    output logic                           bf_code_load_valid,
    output code_col_req_t                  bf_code_load_req,
    input  pair_list_t                     code_bf_load_list,
    output logic          [BF_ENGINES-1:0] bf_code_dec_valid,
    output code_col_req_t [BF_ENGINES-1:0] bf_code_dec_req,
    input  pair_list_t    [BF_ENGINES-1:0] code_bf_dec_list,

    // drains, one per engine
    output logic      [BF_ENGINES-1:0] bf_verify_dec_valid,
    output dec_pair_t [BF_ENGINES-1:0] bf_verify_dec,
    input  logic      [BF_ENGINES-1:0] verify_bf_dec_ready
);

  localparam int unsigned ENGINE_W = $clog2(BF_ENGINES);
  localparam int unsigned WAIT_COUNT_W = $clog2(BF_BUFFERS + 1);

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [ENGINE_W-1:0] engine_t;

  // buffer pool
  buf_state_e [BF_BUFFERS-1:0] buf_state_q;
  engine_t [BF_BUFFERS-1:0] buf_engine_q;
  logic [BF_BUFFERS-1:0] buf_any_stream_q;
  engine_t [BF_BUFFERS-1:0] buf_stream_q;
  bf_req_t [BF_BUFFERS-1:0] buf_job_q;
  dec_result_t [BF_BUFFERS-1:0] buf_result_q;
  logic [BF_BUFFERS-1:0] buf_step;
  buf_state_e [BF_BUFFERS-1:0] buf_state_d;
  engine_t [BF_BUFFERS-1:0] buf_engine_d;
  logic [BF_BUFFERS-1:0] buf_any_stream_d;
  engine_t [BF_BUFFERS-1:0] buf_stream_d;

  logic [BF_BUFFERS-1:0] buf_y_en;
  logic [BF_BUFFERS-1:0] buf_y_we;
  logic [BF_BUFFERS-1:0][Y_ADDR_W-1:0] buf_y_addr;
  line_t [BF_BUFFERS-1:0][1:0] buf_y_wr_data;
  line_t [BF_BUFFERS-1:0][1:0] buf_y_rd_data;
  logic [BF_BUFFERS-1:0] buf_d_rd_en;
  logic [BF_BUFFERS-1:0][D_ADDR_W-1:0] buf_d_rd_addr;
  diff_pair_t [BF_BUFFERS-1:0] buf_d_rd_data;
  logic [BF_BUFFERS-1:0] buf_d_wr_en;
  logic [BF_BUFFERS-1:0][D_ADDR_W-1:0] buf_d_wr_addr;
  diff_pair_t [BF_BUFFERS-1:0] buf_d_wr_data;

  // load engine
  logic req_fire;
  logic free_found;
  buf_t free_buf;
  buf_t load_buf_q;
  logic load_idle;
  logic load_y_wr_en;
  logic [Y_ADDR_W-1:0] load_y_wr_addr;
  line_t [1:0] load_y_wr_data;
  logic load_d_wr_en;
  logic [D_ADDR_W-1:0] load_d_wr_addr;
  logic load_done_valid;
  logic [BIT_COUNT_W-1:0] load_done_ones;
  logic load_done_erased;
  logic [SYN_WEIGHT_W-1:0] load_done_weight;
  logic load_erased;
  logic load_clean;

  // loaded codewords in order
  logic wait_valid;
  logic [WAIT_COUNT_W-1:0] wait_count;
  logic wait_push;
  logic wait_pop;
  buf_t wait_buf;

  // decode engines
  logic [BF_ENGINES-1:0] dec_idle;
  logic [BF_ENGINES-1:0] dec_start;
  engine_t dec_start_engine;
  buf_t [BF_ENGINES-1:0] dec_buf_q;
  logic [BF_ENGINES-1:0] dec_y_rd_en;
  logic [BF_ENGINES-1:0][Y_ADDR_W-1:0] dec_y_rd_addr;
  logic [BF_ENGINES-1:0] dec_d_rd_en;
  logic [BF_ENGINES-1:0][D_ADDR_W-1:0] dec_d_rd_addr;
  logic [BF_ENGINES-1:0] dec_d_wr_en;
  logic [BF_ENGINES-1:0][D_ADDR_W-1:0] dec_d_wr_addr;
  diff_pair_t [BF_ENGINES-1:0] dec_d_wr_data;
  logic [BF_ENGINES-1:0] dec_done_valid;
  logic [BF_ENGINES-1:0] dec_done_converged;
  logic [BF_ENGINES-1:0] dec_done_aborted;
  logic [BF_ENGINES-1:0][ITER_W-1:0] dec_done_iterations;
  logic [BF_ENGINES-1:0][BIT_COUNT_W-1:0] dec_done_corrected;

  // results
  logic res_valid_q;
  dec_result_t res_q;
  buf_t res_buf_q;
  buf_t res_ptr_q;
  logic res_found;
  buf_t res_pick;
  logic res_fire;
  logic res_drain;

  // drain streams
  logic [BF_ENGINES-1:0] drain_idle;
  logic [BF_ENGINES-1:0] drain_start;
  logic [BF_ENGINES-1:0] drain_done;
  buf_t [BF_ENGINES-1:0] drain_buf_q;
  buf_t [BF_ENGINES-1:0] drain_ptr_q;
  buf_t [BF_ENGINES-1:0] drain_pick;
  logic [BF_ENGINES-1:0] drain_rd_en;
  logic [BF_ENGINES-1:0][Y_ADDR_W-1:0] drain_y_rd_addr;
  logic [BF_ENGINES-1:0][D_ADDR_W-1:0] drain_d_rd_addr;

  // load into lowest free buffer
  always_comb begin
    free_found = 1'b0;
    free_buf   = '0;
    for (int unsigned b = BF_BUFFERS; b > 0; b--) begin
      if (buf_state_q[b-1] == BUF_FREE) begin
        free_found = 1'b1;
        free_buf   = buf_t'(b - 1);
      end
    end
  end

  assign bf_seq_req_ready = load_idle && free_found;
  assign req_fire = seq_bf_req_valid && bf_seq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_buf_q <= '0;
    end else if (req_fire) begin
      load_buf_q <= free_buf;
    end
  end

  ugr_bf_load u_load (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_load_start_valid(req_fire),
      .pool_load_start_tag  (seq_bf_req.tag),
      .pool_load_start_slot (seq_bf_req.slot),
      .pool_load_start_cols (code_slot_cfg[seq_bf_req.slot].cols),
      .load_pool_idle       (load_idle),
      .bf_sbuf_rd_valid     (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req       (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready     (sbuf_bf_rd_ready),
      .llr_bf_pair_valid    (llr_bf_pair_valid),
      .llr_bf_pair          (llr_bf_pair),
      .llr_bf_count_valid   (llr_bf_count_valid),
      .llr_bf_count         (llr_bf_count),
      .bf_code_load_valid   (bf_code_load_valid),
      .bf_code_load_req     (bf_code_load_req),
      .code_bf_load_list    (code_bf_load_list),
      .load_buf_y_wr_en     (load_y_wr_en),
      .load_buf_y_wr_addr   (load_y_wr_addr),
      .load_buf_y_wr_data   (load_y_wr_data),
      .load_buf_d_wr_en     (load_d_wr_en),
      .load_buf_d_wr_addr   (load_d_wr_addr),
      .load_pool_done_valid (load_done_valid),
      .load_pool_done_ones  (load_done_ones),
      .load_pool_done_erased(load_done_erased),
      .load_pool_done_weight(load_done_weight)
  );

  // erased and clean skip decode
  assign load_erased = buf_job_q[load_buf_q].erase_check && load_done_erased;
  assign load_clean  = !load_erased && (load_done_weight == '0);
  assign wait_push   = load_done_valid && !load_erased && !load_clean;

  // oldest codeword, first idle engine
  always_comb begin
    dec_start = '0;
    dec_start_engine = '0;
    for (int unsigned e = BF_ENGINES; e > 0; e--) begin
      if (dec_idle[e-1] && wait_valid) begin
        dec_start = '0;
        dec_start[e-1] = 1'b1;
        dec_start_engine = engine_t'(e - 1);
      end
    end
  end

  assign wait_pop = (dec_start != '0);

  ugr_fifo #(
      .WIDTH($bits(buf_t)),
      .DEPTH(BF_BUFFERS)
  ) u_wait_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (wait_push),
      .push_data (load_buf_q),
      .head_valid(wait_valid),
      .head_data (wait_buf),
      .pop       (wait_pop),
      .count     (wait_count)
  );

  for (genvar e = 0; e < BF_ENGINES; e++) begin : g_engine
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_buf_q[e] <= '0;
      end else if (dec_start[e]) begin
        dec_buf_q[e] <= wait_buf;
      end
    end

    ugr_bf_dec u_dec (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .pool_dec_start_valid    (dec_start[e]),
        .pool_dec_start_tag      (buf_job_q[wait_buf].tag),
        .pool_dec_start_slot     (buf_job_q[wait_buf].slot),
        .pool_dec_start_thresh   (code_slot_cfg[buf_job_q[wait_buf].slot].bf_thresh),
        .pool_dec_start_weight   (code_slot_cfg[buf_job_q[wait_buf].slot].bf_weight),
        .pool_dec_start_limit    (code_slot_cfg[buf_job_q[wait_buf].slot].bf_iter_limit),
        .pool_dec_start_cols     (code_slot_cfg[buf_job_q[wait_buf].slot].cols),
        .dec_pool_idle           (dec_idle[e]),
        .intake_abort_vec        (intake_abort_vec),
        .bf_code_dec_valid       (bf_code_dec_valid[e]),
        .bf_code_dec_req         (bf_code_dec_req[e]),
        .code_bf_dec_list        (code_bf_dec_list[e]),
        .dec_buf_y_rd_en         (dec_y_rd_en[e]),
        .dec_buf_y_rd_addr       (dec_y_rd_addr[e]),
        .buf_dec_y_rd_data       (buf_y_rd_data[dec_buf_q[e]]),
        .dec_buf_d_rd_en         (dec_d_rd_en[e]),
        .dec_buf_d_rd_addr       (dec_d_rd_addr[e]),
        .buf_dec_d_rd_data       (buf_d_rd_data[dec_buf_q[e]]),
        .dec_buf_d_wr_en         (dec_d_wr_en[e]),
        .dec_buf_d_wr_addr       (dec_d_wr_addr[e]),
        .dec_buf_d_wr_data       (dec_d_wr_data[e]),
        .dec_pool_done_valid     (dec_done_valid[e]),
        .dec_pool_done_converged (dec_done_converged[e]),
        .dec_pool_done_aborted   (dec_done_aborted[e]),
        .dec_pool_done_iterations(dec_done_iterations[e]),
        .dec_pool_done_corrected (dec_done_corrected[e])
    );
  end

  // results in rotating order
  always_comb begin
    res_found = 1'b0;
    res_pick  = '0;
    for (int unsigned i = 0; i < BF_BUFFERS; i++) begin
      buf_t b;
      b = res_ptr_q + buf_t'(i);
      if (!res_found && (buf_state_q[b] == BUF_RESULT)) begin
        res_found = 1'b1;
        res_pick  = b;
      end
    end
  end

  assign res_fire  = bf_seq_result_valid && seq_bf_result_ready;
  assign res_drain = res_q.converged && !res_q.erased && !res_q.aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_buf_q   <= '0;
      res_ptr_q   <= '0;
    end else if (res_fire || (!res_valid_q && res_found)) begin
      res_valid_q <= !res_fire;
      if (res_fire) begin
        res_ptr_q <= res_buf_q + 1'b1;
      end else begin
        res_buf_q <= res_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!res_valid_q && res_found) begin
      res_q <= buf_result_q[res_pick];
    end
  end

  assign bf_seq_result_valid = res_valid_q;
  assign bf_seq_result = res_q;

  // drains: a decoded codeword uses its engine's stream, a clean one either stream
  always_comb begin
    logic [BF_ENGINES-1:0] found;
    found = '0;
    drain_pick = '0;
    for (int unsigned s = 0; s < BF_ENGINES; s++) begin
      for (int unsigned i = 0; i < BF_BUFFERS; i++) begin
        buf_t b;
        logic taken;
        b = drain_ptr_q[s] + buf_t'(i);
        taken = 1'b0;
        for (int unsigned o = 0; o < s; o++) begin
          taken = taken || (found[o] && (drain_pick[o] == b));
        end
        if (!found[s] && !taken && drain_idle[s] && (buf_state_q[b] == BUF_DRAIN_WAIT) &&
            (buf_any_stream_q[b] || (buf_engine_q[b] == engine_t'(s)))) begin
          found[s] = 1'b1;
          drain_pick[s] = b;
        end
      end
    end
    drain_start = found;
  end

  for (genvar s = 0; s < BF_ENGINES; s++) begin : g_stream
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_buf_q[s] <= '0;
        drain_ptr_q[s] <= '0;
      end else if (drain_start[s]) begin
        drain_buf_q[s] <= drain_pick[s];
        drain_ptr_q[s] <= drain_pick[s] + 1'b1;
      end
    end

    ugr_bf_drain u_drain (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .pool_drain_start_valid (drain_start[s]),
        .pool_drain_start_tag   (buf_job_q[drain_pick[s]].tag),
        .pool_drain_start_slot  (buf_job_q[drain_pick[s]].slot),
        .pool_drain_start_age   (buf_job_q[drain_pick[s]].age),
        .pool_drain_start_stripe(buf_job_q[drain_pick[s]].stripe),
        .pool_drain_start_cols  (code_slot_cfg[buf_job_q[drain_pick[s]].slot].cols),
        .drain_pool_idle        (drain_idle[s]),
        .drain_pool_done_valid  (drain_done[s]),
        .drain_buf_rd_en        (drain_rd_en[s]),
        .drain_buf_y_rd_addr    (drain_y_rd_addr[s]),
        .drain_buf_d_rd_addr    (drain_d_rd_addr[s]),
        .buf_drain_y_rd_data    (buf_y_rd_data[drain_buf_q[s]]),
        .buf_drain_d_rd_data    (buf_d_rd_data[drain_buf_q[s]]),
        .bf_verify_dec_valid    (bf_verify_dec_valid[s]),
        .bf_verify_dec          (bf_verify_dec[s]),
        .verify_bf_dec_ready    (verify_bf_dec_ready[s])
    );
  end

  // buffer ownership
  for (genvar b = 0; b < BF_BUFFERS; b++) begin : g_buf
    always_comb begin
      buf_step[b] = 1'b0;
      buf_state_d[b] = buf_state_q[b];
      buf_engine_d[b] = buf_engine_q[b];
      buf_any_stream_d[b] = buf_any_stream_q[b];
      buf_stream_d[b] = buf_stream_q[b];
      case (buf_state_q[b])
        BUF_FREE: begin
          if (req_fire && (free_buf == buf_t'(b))) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = BUF_LOAD;
          end
        end
        BUF_LOAD: begin
          if (load_done_valid && (load_buf_q == buf_t'(b))) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = wait_push ? BUF_WAIT : BUF_RESULT;
            buf_any_stream_d[b] = 1'b1;
          end
        end
        BUF_WAIT: begin
          if (wait_pop && (wait_buf == buf_t'(b))) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = BUF_DEC;
            buf_engine_d[b] = dec_start_engine;
            buf_any_stream_d[b] = 1'b0;
          end
        end
        BUF_DEC: begin
          if (dec_done_valid[buf_engine_q[b]]) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = BUF_RESULT;
          end
        end
        BUF_RESULT: begin
          if (res_fire && (res_buf_q == buf_t'(b))) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = res_drain ? BUF_DRAIN_WAIT : BUF_FREE;
          end
        end
        BUF_DRAIN_WAIT: begin
          for (int unsigned s = 0; s < BF_ENGINES; s++) begin
            if (drain_start[s] && (drain_pick[s] == buf_t'(b))) begin
              buf_step[b] = 1'b1;
              buf_state_d[b] = BUF_DRAIN;
              buf_stream_d[b] = engine_t'(s);
            end
          end
        end
        BUF_DRAIN: begin
          if (drain_done[buf_stream_q[b]]) begin
            buf_step[b] = 1'b1;
            buf_state_d[b] = BUF_FREE;
          end
        end
        default: begin
          buf_step[b] = 1'b1;
          buf_state_d[b] = BUF_FREE;
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_state_q[b] <= BUF_FREE;
        buf_engine_q[b] <= '0;
        buf_any_stream_q[b] <= 1'b0;
        buf_stream_q[b] <= '0;
      end else if (buf_step[b]) begin
        buf_state_q[b] <= buf_state_d[b];
        buf_engine_q[b] <= buf_engine_d[b];
        buf_any_stream_q[b] <= buf_any_stream_d[b];
        buf_stream_q[b] <= buf_stream_d[b];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_job_q[b] <= '0;
      end else if (req_fire && (free_buf == buf_t'(b))) begin
        buf_job_q[b] <= seq_bf_req;
      end
    end

    // page and decode fields
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_result_q[b] <= '0;
      end else if (load_done_valid && (load_buf_q == buf_t'(b))) begin
        buf_result_q[b].tag <= buf_job_q[b].tag;
        buf_result_q[b].converged <= load_clean;
        buf_result_q[b].clean <= load_clean;
        buf_result_q[b].erased <= load_erased;
        buf_result_q[b].aborted <= 1'b0;
        buf_result_q[b].iterations <= '0;
        buf_result_q[b].corrected_bits <= '0;
        buf_result_q[b].syndrome_weight <= load_done_weight;
        buf_result_q[b].ones <= load_done_ones;
      end else if ((buf_state_q[b] == BUF_DEC) && dec_done_valid[buf_engine_q[b]]) begin
        buf_result_q[b].converged <= dec_done_converged[buf_engine_q[b]];
        buf_result_q[b].aborted <= dec_done_aborted[buf_engine_q[b]];
        buf_result_q[b].iterations <= dec_done_iterations[buf_engine_q[b]];
        buf_result_q[b].corrected_bits <= dec_done_corrected[buf_engine_q[b]];
      end
    end

    // ram ports follow the owner
    always_comb begin
      buf_y_en[b] = 1'b0;
      buf_y_we[b] = 1'b0;
      buf_y_addr[b] = '0;
      buf_y_wr_data[b] = load_y_wr_data;
      buf_d_rd_en[b] = 1'b0;
      buf_d_rd_addr[b] = '0;
      buf_d_wr_en[b] = 1'b0;
      buf_d_wr_addr[b] = '0;
      buf_d_wr_data[b] = '0;
      case (buf_state_q[b])
        BUF_LOAD: begin
          buf_y_en[b] = load_y_wr_en;
          buf_y_we[b] = 1'b1;
          buf_y_addr[b] = load_y_wr_addr;
          buf_d_wr_en[b] = load_d_wr_en;
          buf_d_wr_addr[b] = load_d_wr_addr;
        end
        BUF_DEC: begin
          buf_y_en[b] = dec_y_rd_en[buf_engine_q[b]];
          buf_y_addr[b] = dec_y_rd_addr[buf_engine_q[b]];
          buf_d_rd_en[b] = dec_d_rd_en[buf_engine_q[b]];
          buf_d_rd_addr[b] = dec_d_rd_addr[buf_engine_q[b]];
          buf_d_wr_en[b] = dec_d_wr_en[buf_engine_q[b]];
          buf_d_wr_addr[b] = dec_d_wr_addr[buf_engine_q[b]];
          buf_d_wr_data[b] = dec_d_wr_data[buf_engine_q[b]];
        end
        BUF_DRAIN: begin
          buf_y_en[b] = drain_rd_en[buf_stream_q[b]];
          buf_y_addr[b] = drain_y_rd_addr[buf_stream_q[b]];
          buf_d_rd_en[b] = drain_rd_en[buf_stream_q[b]];
          buf_d_rd_addr[b] = drain_d_rd_addr[buf_stream_q[b]];
        end
        default: ;
      endcase
    end

    ugr_bf_buf u_buf (
        .clk      (clk),
        .y_en     (buf_y_en[b]),
        .y_we     (buf_y_we[b]),
        .y_addr   (buf_y_addr[b]),
        .y_wr_data(buf_y_wr_data[b]),
        .y_rd_data(buf_y_rd_data[b]),
        .d_rd_en  (buf_d_rd_en[b]),
        .d_rd_addr(buf_d_rd_addr[b]),
        .d_rd_data(buf_d_rd_data[b]),
        .d_wr_en  (buf_d_wr_en[b]),
        .d_wr_addr(buf_d_wr_addr[b]),
        .d_wr_data(buf_d_wr_data[b])
    );
  end

endmodule
