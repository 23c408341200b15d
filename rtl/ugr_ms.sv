module ugr_ms
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode requests and results
    input  logic        seq_ms_req_valid,
    output logic        ms_seq_req_ready,
    input  ms_req_t     seq_ms_req,
    output logic        ms_seq_result_valid,
    input  logic        seq_ms_result_ready,
    output dec_result_t ms_seq_result,
    input  tag_vec_t    intake_abort_vec,

    // code
    input  code_cfg_vec_t   code_slot_cfg,
    output logic            ms_code_layer_valid,
    output code_layer_req_t ms_code_layer_req,
    input  layer_slot_t     code_ms_layer,

    // soft plane load
    output logic                           ms_llr_table_valid,
    output llr_rd_req_t                    ms_llr_table_req,
    output logic                           ms_sbuf_soft_rd_valid,
    input  logic                           sbuf_ms_soft_rd_ready,
    output soft_rd_req_t                   ms_sbuf_soft_rd_req,
    input  logic                           llr_ms_col_valid,
    input  soft_col_t                      llr_ms_col,
    output logic                           ms_sbuf_slot_release_valid,
    output logic         [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot,

    // drain to ugr_verify
    output logic      ms_verify_dec_valid,
    input  logic      verify_ms_dec_ready,
    output dec_pair_t ms_verify_dec
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(MS_SETS + 1);

  // set pool
  set_state_e [MS_SETS-1:0] set_state_q;
  set_state_e [MS_SETS-1:0] set_state_d;
  logic [MS_SETS-1:0] set_step;
  ms_req_t [MS_SETS-1:0] set_job_q;
  logic [MS_SETS-1:0][BIT_COUNT_W-1:0] set_count_q;
  dec_result_t [MS_SETS-1:0] set_result_q;
  set_t load_ptr_q;
  set_t load_set_q;
  set_t dec_ptr_q;
  set_t dec_set_q;
  set_t res_ptr_q;
  set_t drain_set_q;

  // posterior set ports
  logic [MS_SETS-1:0][1:0] post_rd_en;
  bank_addr_t [MS_SETS-1:0][1:0] post_rd_addr;
  post_word_t [MS_SETS-1:0][1:0] post_rd_data;
  logic [MS_SETS-1:0][1:0] post_wr_en;
  bank_addr_t [MS_SETS-1:0][1:0] post_wr_addr;
  post_word_t [MS_SETS-1:0][1:0] post_wr_data;
  bank_addr_t [MS_SETS-1:0][1:0] frame_rd_addr;
  logic [MS_SETS-1:0][1:0][SHIFT_W-1:0] frame_rd_value;
  logic [MS_SETS-1:0][1:0] frame_wr_en;
  bank_addr_t [MS_SETS-1:0][1:0] frame_wr_addr;
  logic [MS_SETS-1:0][1:0][SHIFT_W-1:0] frame_wr_value;

  // load
  logic req_fire;
  logic load_idle;
  logic [1:0] load_wr_en;
  bank_addr_t load_wr_addr;
  post_word_t load_wr_data;
  logic [1:0] load_frame_wr_en;
  logic load_done_valid;
  logic [BIT_COUNT_W-1:0] load_done_count;

  // decode
  logic dec_idle;
  logic dec_start;
  logic [1:0] dec_rd_en;
  bank_addr_t [1:0] dec_rd_addr;
  logic [1:0] dec_wr_en;
  bank_addr_t [1:0] dec_wr_addr;
  post_word_t [1:0] dec_wr_data;
  bank_addr_t [1:0] dec_frame_rd_addr;
  logic [1:0][SHIFT_W-1:0] dec_frame_wr_value;
  logic dec_done_valid;
  logic dec_done_converged;
  logic dec_done_aborted;
  logic [ITER_W-1:0] dec_done_iterations;
  logic [BIT_COUNT_W-1:0] dec_done_corrected;

  // results and drains
  logic res_fire;
  logic res_drains;
  logic queue_push;
  logic queue_valid;
  set_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic drain_idle;
  logic drain_start;
  logic drain_done;
  logic drain_rd_en;
  bank_addr_t drain_rd_addr;

  // requests load into the sets in turn
  assign ms_seq_req_ready = load_idle && (set_state_q[load_ptr_q] == SET_FREE);
  assign req_fire = seq_ms_req_valid && ms_seq_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ptr_q <= '0;
      load_set_q <= '0;
    end else if (req_fire) begin
      load_ptr_q <= load_ptr_q + 1'b1;
      load_set_q <= load_ptr_q;
    end
  end

  ugr_ms_load u_load (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pool_load_start_valid     (req_fire),
      .pool_load_start_tag       (seq_ms_req.tag),
      .pool_load_start_slot      (seq_ms_req.slot),
      .pool_load_start_soft_slot (seq_ms_req.soft_slot),
      .pool_load_start_ptype     (seq_ms_req.ptype),
      .pool_load_start_bucket    (seq_ms_req.bucket),
      .pool_load_start_assist    (seq_ms_req.assist),
      .pool_load_start_cols      (code_slot_cfg[seq_ms_req.slot].cols),
      .load_pool_idle            (load_idle),
      .ms_llr_table_valid        (ms_llr_table_valid),
      .ms_llr_table_req          (ms_llr_table_req),
      .ms_sbuf_soft_rd_valid     (ms_sbuf_soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (sbuf_ms_soft_rd_ready),
      .ms_sbuf_soft_rd_req       (ms_sbuf_soft_rd_req),
      .llr_ms_col_valid          (llr_ms_col_valid),
      .llr_ms_col_col            (llr_ms_col.col),
      .llr_ms_col_last           (llr_ms_col.last),
      .llr_ms_col_llr            (llr_ms_col.llr),
      .llr_ms_col_hard           (llr_ms_col.hard),
      .ms_sbuf_slot_release_valid(ms_sbuf_slot_release_valid),
      .ms_sbuf_slot_release_slot (ms_sbuf_slot_release_slot),
      .load_post_wr_en           (load_wr_en),
      .load_post_wr_addr         (load_wr_addr),
      .load_post_wr_data         (load_wr_data),
      .load_frame_wr_en          (load_frame_wr_en),
      .load_pool_done_valid      (load_done_valid),
      .load_pool_done_count      (load_done_count)
  );

  // loaded sets decode in the same turn
  assign dec_start = dec_idle && (set_state_q[dec_ptr_q] == SET_READY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_ptr_q <= '0;
      dec_set_q <= '0;
    end else if (dec_start) begin
      dec_ptr_q <= dec_ptr_q + 1'b1;
      dec_set_q <= dec_ptr_q;
    end
  end

  ugr_ms_dec u_dec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pool_dec_start_valid    (dec_start),
      .pool_dec_start_tag      (set_job_q[dec_ptr_q].tag),
      .pool_dec_start_slot     (set_job_q[dec_ptr_q].slot),
      .pool_dec_start_rows     (code_slot_cfg[set_job_q[dec_ptr_q].slot].rows),
      .pool_dec_start_entries  (code_slot_cfg[set_job_q[dec_ptr_q].slot].ms_slots),
      .pool_dec_start_offset   (code_slot_cfg[set_job_q[dec_ptr_q].slot].ms_offset),
      .pool_dec_start_limit    (code_slot_cfg[set_job_q[dec_ptr_q].slot].ms_iter_limit),
      .pool_dec_start_fixed    (code_slot_cfg[set_job_q[dec_ptr_q].slot].ms_fixed),
      .pool_dec_start_count    (set_count_q[dec_ptr_q]),
      .dec_pool_idle           (dec_idle),
      .intake_abort_vec        (intake_abort_vec),
      .ms_code_layer_valid     (ms_code_layer_valid),
      .ms_code_layer_req       (ms_code_layer_req),
      .code_ms_layer           (code_ms_layer),
      .dec_post_rd_en          (dec_rd_en),
      .dec_post_rd_addr        (dec_rd_addr),
      .post_dec_rd_data        (post_rd_data[dec_set_q]),
      .dec_post_wr_en          (dec_wr_en),
      .dec_post_wr_addr        (dec_wr_addr),
      .dec_post_wr_data        (dec_wr_data),
      .dec_frame_rd_addr       (dec_frame_rd_addr),
      .post_dec_frame_rd_value (frame_rd_value[dec_set_q]),
      .dec_frame_wr_value      (dec_frame_wr_value),
      .dec_pool_done_valid     (dec_done_valid),
      .dec_pool_done_converged (dec_done_converged),
      .dec_pool_done_aborted   (dec_done_aborted),
      .dec_pool_done_iterations(dec_done_iterations),
      .dec_pool_done_corrected (dec_done_corrected)
  );

  // results in request order
  assign ms_seq_result_valid = (set_state_q[res_ptr_q] == SET_RESULT);
  assign ms_seq_result = set_result_q[res_ptr_q];
  assign res_fire = ms_seq_result_valid && seq_ms_result_ready;
  assign res_drains = (ms_seq_result.converged || set_job_q[res_ptr_q].drain_always) &&
      !ms_seq_result.aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ptr_q <= '0;
    end else if (res_fire) begin
      res_ptr_q <= res_ptr_q + 1'b1;
    end
  end

  // drains in result order
  assign queue_push  = res_fire && res_drains;
  assign drain_start = drain_idle && queue_valid;

  ugr_fifo #(
      .WIDTH($bits(set_t)),
      .DEPTH(MS_SETS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (queue_push),
      .push_data (res_ptr_q),
      .head_valid(queue_valid),
      .head_data (queue_head),
      .pop       (drain_start),
      .count     (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_set_q <= '0;
    end else if (drain_start) begin
      drain_set_q <= queue_head;
    end
  end

  ugr_ms_drain u_drain (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pool_drain_start_valid    (drain_start),
      .pool_drain_start_tag      (set_job_q[queue_head].tag),
      .pool_drain_start_slot     (set_job_q[queue_head].slot),
      .pool_drain_start_age      (set_job_q[queue_head].age),
      .pool_drain_start_stripe   (set_job_q[queue_head].stripe),
      .pool_drain_start_converged(set_result_q[queue_head].converged),
      .pool_drain_start_cols     (code_slot_cfg[set_job_q[queue_head].slot].cols),
      .drain_pool_idle           (drain_idle),
      .drain_pool_done_valid     (drain_done),
      .drain_post_rd_en          (drain_rd_en),
      .drain_post_rd_addr        (drain_rd_addr),
      .post_drain_rd_data        (post_rd_data[drain_set_q]),
      .post_drain_frame_rd_value (frame_rd_value[drain_set_q]),
      .ms_verify_dec_valid       (ms_verify_dec_valid),
      .ms_verify_dec             (ms_verify_dec),
      .verify_ms_dec_ready       (verify_ms_dec_ready)
  );

  // set ownership
  for (genvar s = 0; s < MS_SETS; s++) begin : g_set
    always_comb begin
      set_step[s] = 1'b0;
      set_state_d[s] = set_state_q[s];
      case (set_state_q[s])
        SET_FREE: begin
          if (req_fire && (load_ptr_q == set_t'(s))) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_LOAD;
          end
        end
        SET_LOAD: begin
          if (load_done_valid) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_READY;
          end
        end
        SET_READY: begin
          if (dec_start && (dec_ptr_q == set_t'(s))) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_DEC;
          end
        end
        SET_DEC: begin
          if (dec_done_valid) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_RESULT;
          end
        end
        SET_RESULT: begin
          if (res_fire && (res_ptr_q == set_t'(s))) begin
            set_step[s] = 1'b1;
            set_state_d[s] = res_drains ? SET_WAIT : SET_FREE;
          end
        end
        SET_WAIT: begin
          if (drain_start && (queue_head == set_t'(s))) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_DRAIN;
          end
        end
        SET_DRAIN: begin
          if (drain_done) begin
            set_step[s] = 1'b1;
            set_state_d[s] = SET_FREE;
          end
        end
        default: begin
          set_step[s] = 1'b1;
          set_state_d[s] = SET_FREE;
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_state_q[s] <= SET_FREE;
      end else if (set_step[s]) begin
        set_state_q[s] <= set_state_d[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_job_q[s] <= '0;
      end else if (req_fire && (load_ptr_q == set_t'(s))) begin
        set_job_q[s] <= seq_ms_req;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_count_q[s] <= '0;
      end else if (load_done_valid && (load_set_q == set_t'(s))) begin
        set_count_q[s] <= load_done_count;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_result_q[s] <= '0;
      end else if (dec_done_valid && (dec_set_q == set_t'(s))) begin
        set_result_q[s].tag <= set_job_q[s].tag;
        set_result_q[s].converged <= dec_done_converged;
        set_result_q[s].clean <= 1'b0;
        set_result_q[s].erased <= 1'b0;
        set_result_q[s].aborted <= dec_done_aborted;
        set_result_q[s].iterations <= dec_done_iterations;
        set_result_q[s].corrected_bits <= dec_done_corrected;
        set_result_q[s].syndrome_weight <= '0;
        set_result_q[s].ones <= '0;
      end
    end

    // ram ports follow the owner
    always_comb begin
      post_rd_en[s] = '0;
      post_rd_addr[s] = {drain_rd_addr, drain_rd_addr};
      post_wr_en[s] = '0;
      post_wr_addr[s] = dec_wr_addr;
      post_wr_data[s] = dec_wr_data;
      frame_rd_addr[s] = {drain_rd_addr, drain_rd_addr};
      frame_wr_en[s] = '0;
      frame_wr_addr[s] = dec_wr_addr;
      frame_wr_value[s] = dec_frame_wr_value;
      case (set_state_q[s])
        SET_LOAD: begin
          post_wr_en[s] = load_wr_en;
          post_wr_addr[s] = {load_wr_addr, load_wr_addr};
          post_wr_data[s] = {load_wr_data, load_wr_data};
          frame_wr_en[s] = load_frame_wr_en;
          frame_wr_addr[s] = {load_wr_addr, load_wr_addr};
          frame_wr_value[s] = '0;
        end
        SET_DEC: begin
          post_rd_en[s] = dec_rd_en;
          post_rd_addr[s] = dec_rd_addr;
          post_wr_en[s] = dec_wr_en;
          frame_rd_addr[s] = dec_frame_rd_addr;
          frame_wr_en[s] = dec_wr_en;
        end
        SET_DRAIN: begin
          post_rd_en[s] = {drain_rd_en, drain_rd_en};
        end
        default: ;
      endcase
    end

    ugr_ms_post u_post (
        .clk           (clk),
        .rd_en         (post_rd_en[s]),
        .rd_addr       (post_rd_addr[s]),
        .rd_data       (post_rd_data[s]),
        .wr_en         (post_wr_en[s]),
        .wr_addr       (post_wr_addr[s]),
        .wr_data       (post_wr_data[s]),
        .frame_rd_addr (frame_rd_addr[s]),
        .frame_rd_value(frame_rd_value[s]),
        .frame_wr_en   (frame_wr_en[s]),
        .frame_wr_addr (frame_wr_addr[s]),
        .frame_wr_value(frame_wr_value[s])
    );
  end

endmodule
