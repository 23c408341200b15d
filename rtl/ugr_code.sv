module ugr_code
  import ugr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic code_init_done,

    // shadow access and compile
    input  logic                              regs_code_shadow_valid,
    input  code_shadow_req_t                  regs_code_shadow_req,
    output logic                              code_regs_shadow_ready,
    output logic                              code_regs_shadow_rvalid,
    output logic             [APB_DATA_W-1:0] code_regs_shadow_rdata,
    input  logic                              regs_code_compile_valid,
    input  slot_t                             regs_code_compile_slot,
    output logic                              code_regs_compile_done,
    output code_err_e                         code_regs_compile_error,

    // per-slot settings
    output code_cfg_vec_t code_slot_cfg,

    // column lists, one copy per consumer
    input  logic                           bf_code_load_valid,
    input  code_col_req_t                  bf_code_load_req,
    output pair_list_t                     code_bf_load_list,
    input  logic          [BF_ENGINES-1:0] bf_code_dec_valid,
    input  code_col_req_t [BF_ENGINES-1:0] bf_code_dec_req,
    output pair_list_t    [BF_ENGINES-1:0] code_bf_dec_list,
    input  logic                           verify_code_valid,
    input  code_col_req_t                  verify_code_req,
    output pair_list_t                     code_verify_list,

    // layer list of the min-sum decoder
    input  logic            ms_code_layer_valid,
    input  code_layer_req_t ms_code_layer_req,
    output layer_slot_t     code_ms_layer
);

  localparam int unsigned SHADOW_W = ROWS_MAX * $bits(circ_entry_t);
  localparam int unsigned SHADOW_ADDR_W = $clog2(COLS_MAX);
  localparam int unsigned LIST_DEPTH = NUM_SLOTS * PAIRS_MAX;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int unsigned READERS = BF_ENGINES + 2;
  localparam int unsigned READER_VERIFY = BF_ENGINES + 1;

  typedef circ_entry_t [ROWS_MAX-1:0] shadow_word_t;

  typedef enum logic [1:0] {
    CODE_INIT,
    CODE_IDLE,
    CODE_ACCESS,
    CODE_COMPILE
  } code_state_e;

  code_state_e                                       state_q;
  code_state_e                                       state_d;
  logic                                              state_en;

  // shadow settings
  logic         [        ROW_W-1:0]                  dim_rows_q;
  logic         [    BF_ITER_W-1:0]                  bf_iter_q;
  logic         [  BF_WEIGHT_W-1:0]                  bf_weight_q;
  logic         [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] bf_thresh_q;
  logic         [    MS_ITER_W-1:0]                  ms_iter_q;
  logic         [  MS_OFFSET_W-1:0]                  ms_offset_q;
  logic                                              ms_fixed_q;

  // shadow matrix ram, one column per word
  logic                                              shadow_en;
  logic                                              shadow_we;
  logic         [SHADOW_ADDR_W-1:0]                  shadow_addr;
  shadow_word_t                                      shadow_wdata;
  shadow_word_t                                      shadow_rdata;

  ugr_ram_sp #(
      .WIDTH(SHADOW_W),
      .DEPTH(COLS_MAX)
  ) u_shadow (
      .clk  (clk),
      .en   (shadow_en),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(shadow_wdata),
      .rdata(shadow_rdata)
  );

  // default code walk
  logic         [ROW_W-1:0] init_row_q;
  logic         [COL_W-1:0] init_col_q;
  shadow_word_t             init_word_q;
  shadow_word_t             init_word;
  circ_entry_t              rom_entry;
  logic                     init_step;
  logic                     init_col_end;
  logic                     init_last;
  logic                     init_done_q;

  ugr_code_rom u_rom (
      .rom_row  (init_row_q),
      .rom_col  (init_col_q),
      .rom_entry(rom_entry)
  );

  assign init_step    = state_q == CODE_INIT;
  assign init_col_end = init_row_q == ROW_W'(ROWS_MAX - 1);
  assign init_last    = init_col_end && init_col_q == COL_W'(COLS_MAX - 1);

  always_comb begin
    init_word             = init_word_q;
    init_word[init_row_q] = rom_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q <= '0;
      init_col_q <= '0;
    end else if (init_step) begin
      init_row_q <= init_col_end ? '0 : init_row_q + 1'b1;
      init_col_q <= init_col_end ? init_col_q + 1'b1 : init_col_q;
    end
  end

  always_ff @(posedge clk) begin
    if (init_step) begin
      init_word_q <= init_word;
    end
  end

  logic init_done_en;
  assign init_done_en = init_step && init_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (init_done_en) init_done_q <= 1'b1;
  end

  assign code_init_done = init_done_q;

  // compile request, held until the shadow port is idle
  logic  compile_pending_q;
  slot_t compile_slot_q;
  logic  compile_start;
  logic  compile_skip;
  logic  compile_run;
  logic  compile_finished;
  logic  compile_done;
  logic  compile_pending_en;

  assign compile_start      = state_q == CODE_IDLE && compile_pending_q;
  assign compile_run        = compile_start && !compile_skip;
  assign compile_pending_en = regs_code_compile_valid || compile_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compile_pending_q <= 1'b0;
    else if (compile_pending_en) compile_pending_q <= regs_code_compile_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compile_slot_q <= '0;
    else if (regs_code_compile_valid) compile_slot_q <= regs_code_compile_slot;
  end

  // shadow access
  typedef struct packed {
    logic             write;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    circ_entry_t      entry;
  } access_t;

  access_t access_q;
  logic    access_take;
  logic    access_matrix;
  logic    access_en;
  shadow_word_t access_word;

  assign code_regs_shadow_ready = state_q == CODE_IDLE && !compile_pending_q;
  assign access_take            = regs_code_shadow_valid && code_regs_shadow_ready;
  assign access_matrix          = regs_code_shadow_req.sel == CODE_SHADOW_MATRIX;
  assign access_en              = access_take && access_matrix;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_q <= '0;
    else if (access_en) begin
      access_q <= '{
          write: regs_code_shadow_req.write,
          row: regs_code_shadow_req.row,
          col: regs_code_shadow_req.col,
          entry: '{
              valid: regs_code_shadow_req.wdata[UGR_CODE_ENTRY_VALID_LSB],
              shift: regs_code_shadow_req.wdata[UGR_CODE_ENTRY_SHIFT_LSB+:UGR_CODE_ENTRY_SHIFT_W]
          }
      };
    end
  end

  always_comb begin
    access_word               = shadow_rdata;
    access_word[access_q.row] = access_q.entry;
  end

  // settings writes
  logic settings_write;
  logic [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] bf_thresh_wdata;
  logic dim_en;
  logic bf_en;
  logic bf_thresh_en;
  logic ms_en;

  assign settings_write = access_take && regs_code_shadow_req.write;

  if (UGR_CODE_BF_THRESH_COUNT != BF_THRESHOLDS) begin : g_bad_thresholds
    $error(
        "CODE_BF_THRESH holds %0d thresholds, the decoder %0d",
        UGR_CODE_BF_THRESH_COUNT,
        BF_THRESHOLDS
    );
  end

  for (genvar k = 0; k < UGR_CODE_BF_THRESH_COUNT; k++) begin : g_thresh_wdata
    assign bf_thresh_wdata[k] = regs_code_shadow_req.wdata[k*UGR_CODE_BF_THRESH_STRIDE+
        UGR_CODE_BF_THRESH_T_LSB+:UGR_CODE_BF_THRESH_T_W];
  end
  assign dim_en = settings_write && regs_code_shadow_req.sel == CODE_SHADOW_DIM;
  assign bf_en = settings_write && regs_code_shadow_req.sel == CODE_SHADOW_BF &&
      !regs_code_shadow_req.bf_thresh;
  assign bf_thresh_en = settings_write && regs_code_shadow_req.sel == CODE_SHADOW_BF &&
      regs_code_shadow_req.bf_thresh;
  assign ms_en = settings_write && regs_code_shadow_req.sel == CODE_SHADOW_MS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dim_rows_q <= ROW_W'(ROWS_DEFAULT);
    else if (dim_en)
      dim_rows_q <= regs_code_shadow_req.wdata[UGR_CODE_DIM_ROWS_LSB+:UGR_CODE_DIM_ROWS_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_iter_q   <= BF_ITER_W'(BF_ITER_LIMIT_DEFAULT);
      bf_weight_q <= BF_WEIGHT_W'(BF_WEIGHT_DEFAULT);
    end else if (bf_en) begin
      bf_iter_q   <= regs_code_shadow_req.wdata[UGR_CODE_BF_ITER_LSB+:UGR_CODE_BF_ITER_W];
      bf_weight_q <= regs_code_shadow_req.wdata[UGR_CODE_BF_WEIGHT_LSB+:UGR_CODE_BF_WEIGHT_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bf_thresh_q <= BF_THRESH_DEFAULT;
    else if (bf_thresh_en) bf_thresh_q <= bf_thresh_wdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_iter_q   <= MS_ITER_W'(MS_ITER_LIMIT_DEFAULT);
      ms_offset_q <= MS_OFFSET_W'(MS_OFFSET_DEFAULT);
      ms_fixed_q  <= 1'b0;
    end else if (ms_en) begin
      ms_iter_q   <= regs_code_shadow_req.wdata[UGR_CODE_MS_ITER_LSB+:UGR_CODE_MS_ITER_W];
      ms_offset_q <= regs_code_shadow_req.wdata[UGR_CODE_MS_OFFSET_LSB+:UGR_CODE_MS_OFFSET_W];
      ms_fixed_q  <= regs_code_shadow_req.wdata[UGR_CODE_MS_FIXED_LSB];
    end
  end

  // read data
  logic [APB_DATA_W-1:0] settings_rdata;
  logic [APB_DATA_W-1:0] rdata_d;
  logic                  rvalid_d;
  logic                  rdata_en;

  always_comb begin
    settings_rdata = '0;
    case (regs_code_shadow_req.sel)
      CODE_SHADOW_DIM: settings_rdata[UGR_CODE_DIM_ROWS_LSB+:UGR_CODE_DIM_ROWS_W] = dim_rows_q;
      CODE_SHADOW_BF: begin
        if (regs_code_shadow_req.bf_thresh) begin
          for (int k = 0; k < UGR_CODE_BF_THRESH_COUNT; k++) begin
            settings_rdata[k*UGR_CODE_BF_THRESH_STRIDE+UGR_CODE_BF_THRESH_T_LSB+:
                UGR_CODE_BF_THRESH_T_W] = bf_thresh_q[k];
          end
        end else begin
          settings_rdata[UGR_CODE_BF_ITER_LSB+:UGR_CODE_BF_ITER_W]     = bf_iter_q;
          settings_rdata[UGR_CODE_BF_WEIGHT_LSB+:UGR_CODE_BF_WEIGHT_W] = bf_weight_q;
        end
      end
      CODE_SHADOW_MS: begin
        settings_rdata[UGR_CODE_MS_ITER_LSB+:UGR_CODE_MS_ITER_W]     = ms_iter_q;
        settings_rdata[UGR_CODE_MS_OFFSET_LSB+:UGR_CODE_MS_OFFSET_W] = ms_offset_q;
        settings_rdata[UGR_CODE_MS_FIXED_LSB]                        = ms_fixed_q;
      end
      default:         settings_rdata = '0;
    endcase
  end

  always_comb begin
    rvalid_d = 1'b0;
    rdata_d  = settings_rdata;
    if (state_q == CODE_ACCESS && !access_q.write) begin
      rvalid_d = 1'b1;
      rdata_d = '0;
      rdata_d[UGR_CODE_ENTRY_VALID_LSB] = shadow_rdata[access_q.row].valid;
      rdata_d[UGR_CODE_ENTRY_SHIFT_LSB+:UGR_CODE_ENTRY_SHIFT_W] = shadow_rdata[access_q.row].shift;
    end else if (access_take && !access_matrix && !regs_code_shadow_req.write) begin
      rvalid_d = 1'b1;
    end
  end

  assign rdata_en = rvalid_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_regs_shadow_rvalid <= 1'b0;
    else if (rvalid_d || code_regs_shadow_rvalid) code_regs_shadow_rvalid <= rvalid_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_regs_shadow_rdata <= '0;
    else if (rdata_en) code_regs_shadow_rdata <= rdata_d;
  end

  // column walk, then layer walk
  logic                           compile_ram_en;
  logic       [SHADOW_ADDR_W-1:0] compile_ram_addr;
  logic                           list_wr_en;
  logic       [  LIST_ADDR_W-1:0] list_wr_addr;
  pair_list_t                     list_wr_data;
  code_err_e                      compile_error;
  logic       [       CIRC_W-1:0] compile_circs;
  logic                           columns_done;
  logic                           layers_start;
  logic                           layers_done;
  logic                           layers_ram_en;
  logic       [SHADOW_ADDR_W-1:0] layers_ram_addr;
  logic       [       CIRC_W-1:0] layers_entries;

  ugr_code_compile u_compile (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (compile_run),
      .slot         (compile_slot_q),
      .rows         (dim_rows_q),
      .bf_weight    (bf_weight_q),
      .bf_thresh    (bf_thresh_q),
      .ms_iter_limit(ms_iter_q),
      .shadow_en    (compile_ram_en),
      .shadow_addr  (compile_ram_addr),
      .shadow_rdata (shadow_rdata),
      .list_wr_en   (list_wr_en),
      .list_wr_addr (list_wr_addr),
      .list_wr_data (list_wr_data),
      .done         (columns_done),
      .error        (compile_error),
      .circs        (compile_circs)
  );

  assign layers_start = columns_done && compile_error == CODE_ERR_NONE;
  assign compile_finished = (columns_done && compile_error != CODE_ERR_NONE) || layers_done;
  assign compile_done = compile_finished || compile_skip;

  ugr_code_layers u_layers (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (layers_start),
      .slot               (compile_slot_q),
      .rows               (dim_rows_q),
      .shadow_en          (layers_ram_en),
      .shadow_addr        (layers_ram_addr),
      .shadow_rdata       (shadow_rdata),
      .done               (layers_done),
      .entries            (layers_entries),
      .ms_code_layer_valid(ms_code_layer_valid),
      .ms_code_layer_req  (ms_code_layer_req),
      .code_ms_layer      (code_ms_layer)
  );

  // shadow ram port
  always_comb begin
    shadow_en    = 1'b0;
    shadow_we    = 1'b0;
    shadow_addr  = regs_code_shadow_req.col;
    shadow_wdata = access_word;
    case (state_q)
      CODE_INIT: begin
        shadow_en    = init_col_end;
        shadow_we    = 1'b1;
        shadow_addr  = init_col_q;
        shadow_wdata = init_word;
      end
      CODE_IDLE: begin
        shadow_en = access_en;
      end
      CODE_ACCESS: begin
        shadow_en   = access_q.write;
        shadow_we   = 1'b1;
        shadow_addr = access_q.col;
      end
      default: begin
        shadow_en   = compile_ram_en || layers_ram_en;
        shadow_addr = layers_ram_en ? layers_ram_addr : compile_ram_addr;
      end
    endcase
  end

  // state
  always_comb begin
    state_d = state_q;
    case (state_q)
      CODE_INIT: if (init_last) state_d = CODE_IDLE;
      CODE_IDLE: begin
        if (compile_run) state_d = CODE_COMPILE;
        else if (access_en) state_d = CODE_ACCESS;
      end
      CODE_ACCESS: state_d = CODE_IDLE;
      default: if (compile_finished) state_d = CODE_IDLE;
    endcase
  end

  assign state_en = state_d != state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= CODE_INIT;
    else if (state_en) state_q <= state_d;
  end

  // compile result and slot settings
  logic      compile_ok;
  code_cfg_t compile_cfg;

  assign compile_ok = compile_finished && compile_error == CODE_ERR_NONE;
  assign compile_cfg = '{
          rows: dim_rows_q,
          cols: COL_W'(dim_rows_q) + COL_W'(INFO_COLS),
          circs: compile_circs,
          bf_thresh: bf_thresh_q,
          bf_weight: bf_weight_q,
          bf_iter_limit: bf_iter_q,
          ms_offset: ms_offset_q,
          ms_iter_limit: ms_iter_q,
          ms_fixed: ms_fixed_q,
          ms_slots: layers_entries
      };

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_cfg
    logic cfg_en;
    assign cfg_en = compile_ok && compile_slot_q == SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) code_slot_cfg[slot] <= '0;
      else if (cfg_en) code_slot_cfg[slot] <= compile_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_regs_compile_done <= 1'b0;
    else if (compile_done || code_regs_compile_done) code_regs_compile_done <= compile_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_regs_compile_error <= CODE_ERR_NONE;
    else if (compile_done) code_regs_compile_error <= compile_skip ? CODE_ERR_NONE : compile_error;
  end

  // A slot keeps the result of the last compile until the shadow changes. A request for a slot
  // that still holds it is answered at once with no error, and the slot settings and lists are
  // left as they are. Any accepted shadow write counts as a change, also one of the same value.
  logic [NUM_SLOTS-1:0] slot_current_q;
  logic                 shadow_changed;
  logic                 slot_current_en;

  assign shadow_changed  = access_take && regs_code_shadow_req.write;
  assign slot_current_en = shadow_changed || compile_finished;
  assign compile_skip    = compile_start && slot_current_q[compile_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_current_q <= '0;
    else if (slot_current_en) begin
      if (shadow_changed) slot_current_q <= '0;
      else slot_current_q[compile_slot_q] <= compile_error == CODE_ERR_NONE;
    end
  end

  // column lists
  logic          [READERS-1:0] list_rd_valid;
  code_col_req_t [READERS-1:0] list_rd_req;
  pair_list_t    [READERS-1:0] list_rd_data;

  assign list_rd_valid[0]             = bf_code_load_valid;
  assign list_rd_req[0]               = bf_code_load_req;
  assign list_rd_valid[READER_VERIFY] = verify_code_valid;
  assign list_rd_req[READER_VERIFY]   = verify_code_req;
  assign code_bf_load_list            = list_rd_data[0];
  assign code_verify_list             = list_rd_data[READER_VERIFY];

  for (genvar engine = 0; engine < BF_ENGINES; engine++) begin : g_dec_reader
    assign list_rd_valid[engine+1] = bf_code_dec_valid[engine];
    assign list_rd_req[engine+1] = bf_code_dec_req[engine];
    assign code_bf_dec_list[engine] = list_rd_data[engine+1];
  end

  ugr_code_lists #(
      .READERS(READERS)
  ) u_lists (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (list_wr_en),
      .wr_addr (list_wr_addr),
      .wr_data (list_wr_data),
      .rd_valid(list_rd_valid),
      .rd_req  (list_rd_req),
      .rd_data (list_rd_data)
  );

endmodule
