module ugr_ms_issue
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    input  logic                  dec_issue_start,
    input  slot_t                 dec_issue_slot,
    input  logic  [    ROW_W-1:0] dec_issue_rows,
    input  logic  [   CIRC_W-1:0] dec_issue_entries,
    input  logic  [MS_ITER_W-1:0] dec_issue_limit,
    input  logic                  dec_issue_abort,
    input  logic                  dec_issue_flush,
    input  logic                  dec_issue_q_space,
    output logic                  issue_dec_done,

    // layer list
    output logic            ms_code_layer_valid,
    output code_layer_req_t ms_code_layer_req,
    input  layer_slot_t     code_ms_layer,

    // frames of the decoding set
    output bank_addr_t [1:0]              issue_frame_rd_addr,
    input  logic       [1:0][SHIFT_W-1:0] post_issue_frame_rd_value,

    // landed writes, closed layers
    input logic [1:0]            phase2_issue_clear_en,
    input logic [1:0][COL_W-1:0] phase2_issue_clear_col,
    input logic                  phase2_issue_layer_done,

    // issued entry, read in this cycle
    output logic   issue_token_valid,
    output token_t issue_token
);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_RUN,
    ISSUE_DONE
  } issue_state_e;

  typedef struct packed {
    logic [CIRC_W-1:0]    index;
    logic [MS_ITER_W-1:0] iter;
  } fetch_t;

  localparam int unsigned PICK_W = $clog2(WINDOW);
  localparam int unsigned FETCH_COUNT_W = $clog2(WINDOW + CODE_LIST_LATENCY + 1);

  issue_state_e state_q;
  slot_t slot_q;
  logic [ROW_W-1:0] rows_q;
  logic [CIRC_W-1:0] last_index_q;
  logic [MS_ITER_W-1:0] limit_q;
  logic halt_q;

  // fetch
  logic [CIRC_W-1:0] fetch_index_q;
  logic [MS_ITER_W-1:0] fetch_iter_q;
  logic fetch_done_q;
  logic fetch_req;
  logic [CODE_LIST_LATENCY-1:0] pipe_valid_q;
  fetch_t [CODE_LIST_LATENCY-1:0] pipe_q;
  logic [FETCH_COUNT_W-1:0] inflight;
  logic arrive;
  entry_t arrival;
  logic [POS_W-1:0] pos_q;

  // window
  entry_t [WINDOW-1:0] window_q;
  logic [WINDOW_COUNT_W-1:0] count_q;
  logic [WINDOW-1:0] front;
  logic [WINDOW-1:0] ready;
  logic [WINDOW_COUNT_W-1:0] front_count;
  logic pick_found;
  logic [PICK_W-1:0] pick;
  entry_t picked;
  logic in_layer_q;
  logic last_done_q;
  logic last_final_q;
  logic starting;
  logic fire;
  logic layer_end;
  logic halt_now;

  // scoreboard
  logic [COLS_MAX-1:0] pending_q;
  logic [OPEN_W-1:0] open_q;

  logic running;

  assign running = (state_q == ISSUE_RUN) && !halt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      rows_q <= '0;
      last_index_q <= '0;
      limit_q <= '0;
    end else if (dec_issue_start) begin
      slot_q <= dec_issue_slot;
      rows_q <= dec_issue_rows;
      last_index_q <= dec_issue_entries - 1'b1;
      limit_q <= dec_issue_limit;
    end
  end

  // list fetch, WINDOW entries ahead
  assign inflight = FETCH_COUNT_W'($countones(pipe_valid_q)) + FETCH_COUNT_W'(count_q);
  assign fetch_req = running && !fetch_done_q && !dec_issue_flush &&
      (inflight < FETCH_COUNT_W'(WINDOW));

  assign ms_code_layer_valid = fetch_req;
  assign ms_code_layer_req.slot = slot_q;
  assign ms_code_layer_req.index = fetch_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      fetch_iter_q  <= '0;
      fetch_done_q  <= 1'b0;
    end else if (dec_issue_start || fetch_req) begin
      if (dec_issue_start) begin
        fetch_index_q <= '0;
        fetch_iter_q  <= '0;
        fetch_done_q  <= 1'b0;
      end else if (fetch_index_q == last_index_q) begin
        fetch_index_q <= '0;
        fetch_iter_q  <= fetch_iter_q + 1'b1;
        fetch_done_q  <= (fetch_iter_q + 1'b1 == limit_q);
      end else begin
        fetch_index_q <= fetch_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else if (dec_issue_start || dec_issue_flush || (pipe_valid_q != '0) || fetch_req) begin
      pipe_valid_q <= (dec_issue_start || dec_issue_flush) ? '0 :
          {pipe_valid_q[CODE_LIST_LATENCY-2:0], fetch_req};
    end
  end

  always_ff @(posedge clk) begin
    if ((pipe_valid_q != '0) || fetch_req) begin
      pipe_q <= {
        pipe_q[CODE_LIST_LATENCY-2:0], fetch_t'{index: fetch_index_q, iter: fetch_iter_q}
      };
    end
  end

  assign arrive = pipe_valid_q[CODE_LIST_LATENCY-1];

  always_comb begin
    arrival.circ = code_ms_layer.circ;
    arrival.row = code_ms_layer.layer;
    arrival.layer_first = code_ms_layer.layer_first;
    arrival.layer_last = code_ms_layer.layer_last;
    arrival.index = pipe_q[CODE_LIST_LATENCY-1].index;
    arrival.pos = code_ms_layer.layer_first ? '0 : pos_q + 1'b1;
    arrival.iter = pipe_q[CODE_LIST_LATENCY-1].iter;
    arrival.iter_last = (pipe_q[CODE_LIST_LATENCY-1].index == last_index_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (arrive) begin
      pos_q <= arrival.pos;
    end
  end

  // pick without write in flight
  always_comb begin
    logic cut;
    cut = 1'b0;
    front_count = '0;
    for (int unsigned k = 0; k < WINDOW; k++) begin
      cut = cut || ((k != 0) && window_q[k].layer_first);
      front[k] = (WINDOW_COUNT_W'(k) < count_q) && !cut;
      ready[k] = front[k] &&
          !(window_q[k].circ[0].valid && pending_q[window_q[k].circ[0].col]) &&
          !(window_q[k].circ[1].valid && pending_q[window_q[k].circ[1].col]);
      front_count = front_count + WINDOW_COUNT_W'(front[k]);
    end
    pick_found = 1'b0;
    pick = '0;
    for (int unsigned k = WINDOW; k > 0; k--) begin
      if (ready[k-1]) begin
        pick_found = 1'b1;
        pick = PICK_W'(k - 1);
      end
    end
  end

  assign picked = window_q[pick];
  assign starting = !in_layer_q;
  assign halt_now = running && starting && (count_q != '0) && dec_issue_abort;
  assign fire = running && !dec_issue_flush && pick_found && dec_issue_q_space &&
      (!starting || (!dec_issue_abort && (open_q < OPEN_W'(OPEN_LAYERS_MAX))));
  assign layer_end = (picked.layer_last || last_done_q) && (front_count == WINDOW_COUNT_W'(1));

  // window shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (dec_issue_start || dec_issue_flush || fire || arrive) begin
      if (dec_issue_start || dec_issue_flush) begin
        count_q <= '0;
      end else begin
        count_q <= count_q - WINDOW_COUNT_W'(fire) + WINDOW_COUNT_W'(arrive);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire || arrive) begin
      for (int unsigned k = 0; k < WINDOW; k++) begin
        entry_t kept;
        kept = (fire && (PICK_W'(k) >= pick) && (k + 1 < WINDOW)) ? window_q[k+1] : window_q[k];
        if (arrive && (WINDOW_COUNT_W'(k) == count_q - WINDOW_COUNT_W'(fire))) begin
          window_q[k] <= arrival;
        end else begin
          window_q[k] <= kept;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_layer_q   <= 1'b0;
      last_done_q  <= 1'b0;
      last_final_q <= 1'b0;
    end else if (dec_issue_start || dec_issue_flush || fire) begin
      if (dec_issue_start || dec_issue_flush || layer_end) begin
        in_layer_q   <= 1'b0;
        last_done_q  <= 1'b0;
        last_final_q <= 1'b0;
      end else begin
        in_layer_q   <= 1'b1;
        last_done_q  <= last_done_q || picked.layer_last;
        last_final_q <= last_final_q || (picked.layer_last && picked.iter_last);
      end
    end
  end

  // layers opened here and closed by phase 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (dec_issue_start || dec_issue_flush || (fire && starting) ||
                 phase2_issue_layer_done) begin
      if (dec_issue_start || dec_issue_flush) begin
        open_q <= '0;
      end else begin
        open_q <= open_q + OPEN_W'(fire && starting) - OPEN_W'(phase2_issue_layer_done);
      end
    end
  end

  // pending writes per column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (dec_issue_start || dec_issue_flush || fire || (phase2_issue_clear_en != '0)) begin
      if (dec_issue_start || dec_issue_flush) begin
        pending_q <= '0;
      end else begin
        for (int unsigned h = 0; h < 2; h++) begin
          if (phase2_issue_clear_en[h]) begin
            pending_q[phase2_issue_clear_col[h]] <= 1'b0;
          end
        end
        for (int unsigned h = 0; h < 2; h++) begin
          if (fire && picked.circ[h].valid) begin
            pending_q[picked.circ[h].col] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ISSUE_IDLE;
      halt_q  <= 1'b0;
    end else if (dec_issue_start || (state_q != ISSUE_IDLE)) begin
      case (state_q)
        ISSUE_IDLE: begin
          state_q <= ISSUE_RUN;
          halt_q  <= 1'b0;
        end
        ISSUE_RUN: begin
          if (dec_issue_flush || halt_now) begin
            halt_q <= 1'b1;
          end
          if (halt_q || (fetch_done_q && (inflight == '0))) begin
            state_q <= ISSUE_DONE;
          end
        end
        ISSUE_DONE: begin
          if (dec_issue_start) begin
            state_q <= ISSUE_RUN;
            halt_q  <= 1'b0;
          end
        end
        default: state_q <= ISSUE_IDLE;
      endcase
    end
  end

  assign issue_dec_done = (state_q == ISSUE_DONE);

  // rotation from the column frame
  for (genvar h = 0; h < 2; h++) begin : g_frame
    assign issue_frame_rd_addr[h] = bank_addr_t'(picked.circ[h].col >> 1);
  end

  assign issue_token_valid = fire;
  always_comb begin
    issue_token.meta.circ = picked.circ;
    issue_token.meta.pos = picked.pos;
    issue_token.meta.layer_start = starting;
    issue_token.meta.layer_end = layer_end;
    issue_token.meta.iter = picked.iter;
    issue_token.meta.iter_last = layer_end && (picked.layer_last ? picked.iter_last : last_final_q);
    for (int unsigned h = 0; h < 2; h++) begin
      issue_token.turn[h] = picked.circ[h].shift - post_issue_frame_rd_value[h];
    end
    issue_token.row   = picked.row;
    issue_token.index = picked.index;
  end

endmodule
