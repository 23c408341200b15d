module ugr_regs_tables
  import ugr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic tables_init_done,

    // shadow access from the apb side
    input  logic                   apb_tables_retry_write,
    input  logic                   apb_tables_retry_read,
    input  logic                   apb_tables_llr_write,
    input  logic                   apb_tables_llr_read,
    input  logic                   apb_tables_retry_cfg_write,
    input  logic                   apb_tables_llr_cfg_write,
    input  logic                   apb_tables_llr_prior_write,
    input  logic [    PTYPE_W-1:0] apb_tables_ptype,
    input  logic [RETRY_ROW_W-1:0] apb_tables_row,
    input  logic [   BUCKET_W-1:0] apb_tables_bucket,
    input  logic                   apb_tables_half,
    input  logic [ APB_DATA_W-1:0] apb_tables_wdata,
    output logic                   tables_apb_read_grant,
    output logic [ APB_DATA_W-1:0] tables_apb_rdata,

    // fitted rows of a calibration apply, always taken
    input logic        cal_regs_llr_wr_valid,
    input cal_llr_wr_t cal_regs_llr_wr,

    // shadow settings per page type
    output logic       [NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] tables_apb_retry_rows,
    output est_cfg_t   [NUM_PTYPES-1:0]                    tables_apb_est_cfg,
    output soft_cfg_t  [NUM_PTYPES-1:0]                    tables_apb_soft_cfg,
    output prior_row_t [NUM_PTYPES-1:0]                    tables_apb_prior,

    // commit copy into the staging slot
    input  logic  epoch_tables_copy_start,
    input  slot_t epoch_tables_copy_slot,
    output logic  tables_epoch_copy_done,

    // slot reads
    input  logic                        seq_regs_retry_valid,
    input  retry_rd_req_t               seq_regs_retry_req,
    output offsets_t                    regs_seq_retry_offsets,
    input  logic                        llr_regs_table_valid,
    input  llr_rd_req_t                 llr_regs_table_req,
    output llr_row_t                    regs_llr_table_row,
    output logic          [PRIOR_W-1:0] regs_llr_prior,

    // slot settings
    output retry_rows_t   regs_seq_retry_rows,
    output soft_cfg_vec_t regs_seq_soft_cfg,
    output est_cfg_vec_t  regs_track_est_cfg
);

  localparam int unsigned RETRY_ENTRIES = NUM_PTYPES * RETRY_ROWS_MAX;
  localparam int unsigned RETRY_INDEX_W = $clog2(RETRY_ENTRIES);
  localparam int unsigned RETRY_WORD_W = NUM_LEVELS * OFFSET_W;
  localparam int unsigned LLR_ENTRIES = NUM_PTYPES * NUM_BUCKETS;
  localparam int unsigned LLR_INDEX_W = $clog2(LLR_ENTRIES);
  localparam int unsigned LLR_HALVES = 2;
  localparam int unsigned LLR_HALF_REGIONS = NUM_REGIONS / LLR_HALVES;
  localparam int unsigned LLR_HALF_W = LLR_HALF_REGIONS * LLR_W;
  localparam int unsigned LLR_ROW_W = NUM_REGIONS * LLR_W;

  // The table rams are addressed by {bank, index}. Banks 0 to 2 are the slots and bank 3 is the
  // RETRY shadow, so four banks fill the address space.
  localparam int unsigned BANKS = 1 << SLOT_W;
  localparam slot_t SHADOW_BANK = slot_t'(BANKS - 1);
  localparam int unsigned RETRY_RAM_DEPTH = BANKS * RETRY_ENTRIES;
  localparam int unsigned RETRY_RAM_ADDR_W = SLOT_W + RETRY_INDEX_W;
  localparam int unsigned LLR_RAM_DEPTH = BANKS * LLR_ENTRIES;
  localparam int unsigned LLR_RAM_ADDR_W = SLOT_W + LLR_INDEX_W;
  localparam int unsigned WALK_W = RETRY_RAM_ADDR_W;

  localparam logic [WALK_W-1:0] WALK_LAST = WALK_W'(RETRY_RAM_DEPTH - 1);
  localparam logic [RETRY_INDEX_W-1:0] RETRY_LAST = RETRY_INDEX_W'(RETRY_ENTRIES - 1);
  localparam logic [RETRY_INDEX_W-1:0] LLR_LAST = RETRY_INDEX_W'(LLR_ENTRIES - 1);
  localparam soft_cfg_t SOFT_CFG_RESET = '{pairs: SOFT_PAIRS_W'(1), step: '0};

  typedef logic [LLR_HALVES-1:0][LLR_HALF_W-1:0] llr_halves_t;

  // post-reset walk
  logic                                                  walk_q;
  logic        [          WALK_W-1:0]                    walk_index_q;
  logic                                                  walk_llr;
  logic                                                  walk_llr_shadow;
  logic                                                  walk_en;

  // copy engine
  logic                                                  copy_q;
  logic        [   RETRY_INDEX_W-1:0]                    copy_index_q;
  slot_t                                                 copy_slot_q;
  logic                                                  copy_en;
  logic                                                  copy_read;
  logic                                                  copy_llr;
  logic                                                  copy_s1_write_q;
  logic                                                  copy_s1_llr_q;
  logic        [   RETRY_INDEX_W-1:0]                    copy_s1_index_q;
  logic                                                  copy_s1_en;

  // retry ram: one read port shared by ugr_seq, the copy and apb
  logic                                                  retry_rd_en;
  logic        [RETRY_RAM_ADDR_W-1:0]                    retry_rd_addr;
  logic        [    RETRY_WORD_W-1:0]                    retry_rd_data;
  logic                                                  retry_wr_en;
  logic        [RETRY_RAM_ADDR_W-1:0]                    retry_wr_addr;
  logic        [    RETRY_WORD_W-1:0]                    retry_wr_data;

  // llr shadow halves and slot ram
  logic        [      LLR_HALVES-1:0]                    llr_en;
  logic        [      LLR_HALVES-1:0]                    llr_we;
  logic        [     LLR_INDEX_W-1:0]                    llr_addr;
  llr_halves_t                                           llr_wdata;
  llr_halves_t                                           apb_llr_wdata;
  llr_halves_t                                           cal_llr_wdata;
  llr_halves_t                                           llr_rdata;
  logic                                                  llr_slot_wr_en;
  logic        [  LLR_RAM_ADDR_W-1:0]                    llr_slot_wr_addr;
  logic        [       LLR_ROW_W-1:0]                    llr_slot_wr_data;
  logic        [       LLR_ROW_W-1:0]                    llr_slot_rd_data;

  // apb shadow access
  logic        [   RETRY_INDEX_W-1:0]                    apb_retry_index;
  logic        [     LLR_INDEX_W-1:0]                    apb_llr_index;
  logic                                                  apb_retry_grant;
  logic                                                  apb_llr_grant;
  logic                                                  apb_s1_llr_q;
  logic                                                  apb_s1_half_q;
  logic                                                  apb_rd_s1_en;
  logic        [      LLR_HALF_W-1:0]                    apb_llr_half_data;
  logic        [    RETRY_WORD_W-1:0]                    apb_retry_wdata;

  // shadow settings
  logic        [      NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] shadow_rows_q;
  est_cfg_t    [      NUM_PTYPES-1:0]                    shadow_est_q;
  soft_cfg_t   [      NUM_PTYPES-1:0]                    shadow_soft_q;
  prior_row_t  [      NUM_PTYPES-1:0]                    shadow_prior_q;

  // parity priors of the slots
  prior_row_t  [       NUM_SLOTS-1:0][   NUM_PTYPES-1:0] slot_prior_q;
  logic        [         PRIOR_W-1:0]                    prior_pick;
  logic        [         PRIOR_W-1:0]                    prior_s1_q;

  // slot read outputs
  logic                                                  retry_s1_valid_q;
  logic                                                  llr_s1_valid_q;
  logic                                                  rd_s1_en;

  // post-reset walk clears both table rams and the llr shadow
  assign walk_llr = walk_q && (32'(walk_index_q) < LLR_RAM_DEPTH);
  assign walk_llr_shadow = walk_q && (32'(walk_index_q) < LLR_ENTRIES);
  assign walk_en = walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_en) begin
      walk_q       <= walk_index_q != WALK_LAST;
      walk_index_q <= walk_index_q + WALK_W'(1);
    end
  end

  assign tables_init_done = !walk_q;

  // Copy engine, one shadow entry per cycle. A table read from ugr_seq has a fixed latency and
  // takes the retry read port first, so the copy stalls for that cycle.
  assign copy_read = copy_q && !seq_regs_retry_valid;
  assign copy_en = epoch_tables_copy_start || copy_read;
  assign copy_llr = copy_read && (copy_index_q <= LLR_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q       <= 1'b0;
      copy_index_q <= '0;
      copy_slot_q  <= '0;
    end else if (copy_en) begin
      copy_q       <= epoch_tables_copy_start || (copy_index_q != RETRY_LAST);
      copy_index_q <= epoch_tables_copy_start ? '0 : copy_index_q + RETRY_INDEX_W'(1);
      if (epoch_tables_copy_start) begin
        copy_slot_q <= epoch_tables_copy_slot;
      end
    end
  end

  assign copy_s1_en = copy_read || copy_s1_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_s1_write_q <= 1'b0;
      copy_s1_llr_q   <= 1'b0;
      copy_s1_index_q <= '0;
    end else if (copy_s1_en) begin
      copy_s1_write_q <= copy_read;
      copy_s1_llr_q   <= copy_llr;
      copy_s1_index_q <= copy_index_q;
    end
  end

  assign tables_epoch_copy_done = copy_s1_write_q && (copy_s1_index_q == RETRY_LAST);

  // retry read port: ugr_seq, then the copy, then apb
  assign apb_retry_index = {apb_tables_ptype, apb_tables_row};
  assign apb_llr_index = {apb_tables_ptype, apb_tables_bucket};
  assign apb_retry_grant = apb_tables_retry_read && !walk_q && !copy_q && !seq_regs_retry_valid;
  assign apb_llr_grant = apb_tables_llr_read && !walk_q && !copy_llr && !cal_regs_llr_wr_valid;
  assign tables_apb_read_grant = apb_retry_grant || apb_llr_grant;

  always_comb begin
    retry_rd_en   = seq_regs_retry_valid || copy_read || apb_retry_grant;
    retry_rd_addr = {SHADOW_BANK, apb_retry_index};
    if (seq_regs_retry_valid) begin
      retry_rd_addr = {seq_regs_retry_req.slot, seq_regs_retry_req.ptype, seq_regs_retry_req.row};
    end else if (copy_q) begin
      retry_rd_addr = {SHADOW_BANK, copy_index_q};
    end
  end

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_retry_wdata
    assign apb_retry_wdata[level*OFFSET_W+:OFFSET_W] =
        apb_tables_wdata[level*UGR_RETRY_OFFSET_STRIDE+UGR_RETRY_OFFSET_LSB+:UGR_RETRY_OFFSET_W];
  end

  // retry write port: walk, copy or apb, which never meet
  always_comb begin
    retry_wr_en   = 1'b0;
    retry_wr_addr = {SHADOW_BANK, apb_retry_index};
    retry_wr_data = apb_retry_wdata;
    if (walk_q) begin
      retry_wr_en   = 1'b1;
      retry_wr_addr = walk_index_q;
      retry_wr_data = '0;
    end else if (copy_s1_write_q) begin
      retry_wr_en   = 1'b1;
      retry_wr_addr = {copy_slot_q, copy_s1_index_q};
      retry_wr_data = retry_rd_data;
    end else begin
      retry_wr_en = apb_tables_retry_write;
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(RETRY_WORD_W),
      .DEPTH(RETRY_RAM_DEPTH)
  ) u_retry_ram (
      .clk    (clk),
      .rd_en  (retry_rd_en),
      .rd_addr(retry_rd_addr),
      .rd_data(retry_rd_data),
      .wr_en  (retry_wr_en),
      .wr_addr(retry_wr_addr),
      .wr_data(retry_wr_data)
  );

  // llr shadow halves
  for (genvar region = 0; region < LLR_HALF_REGIONS; region++) begin : g_llr_wdata
    assign apb_llr_wdata[0][region*LLR_W+:LLR_W] =
        apb_tables_wdata[region*UGR_LLR_ENTRY_STRIDE+UGR_LLR_ENTRY_LSB+:UGR_LLR_ENTRY_W];
  end

  assign apb_llr_wdata[1] = apb_llr_wdata[0];
  assign cal_llr_wdata = cal_regs_llr_wr.row;

  // A calibration row write never meets the walk or a copy, and it comes ahead of APB, whose
  // reads wait for the grant and whose writes are refused while an apply runs.
  always_comb begin
    llr_en    = '0;
    llr_we    = '0;
    llr_addr  = apb_llr_index;
    llr_wdata = apb_llr_wdata;
    if (walk_q) begin
      llr_en    = {LLR_HALVES{walk_llr_shadow}};
      llr_we    = {LLR_HALVES{walk_llr_shadow}};
      llr_addr  = walk_index_q[LLR_INDEX_W-1:0];
      llr_wdata = '0;
    end else if (copy_llr) begin
      llr_en   = '1;
      llr_addr = copy_index_q[LLR_INDEX_W-1:0];
    end else if (cal_regs_llr_wr_valid) begin
      llr_en    = '1;
      llr_we    = '1;
      llr_addr  = {cal_regs_llr_wr.ptype, cal_regs_llr_wr.bucket};
      llr_wdata = cal_llr_wdata;
    end else begin
      llr_en[apb_tables_half] = apb_tables_llr_write || apb_llr_grant;
      llr_we[apb_tables_half] = apb_tables_llr_write;
    end
  end

  for (genvar half = 0; half < LLR_HALVES; half++) begin : g_llr_shadow
    ugr_ram_sp #(
        .WIDTH(LLR_HALF_W),
        .DEPTH(LLR_ENTRIES)
    ) u_llr_shadow (
        .clk  (clk),
        .en   (llr_en[half]),
        .we   (llr_we[half]),
        .addr (llr_addr),
        .wdata(llr_wdata[half]),
        .rdata(llr_rdata[half])
    );
  end

  // The llr slots take banks 0 to 2 of their ram and bank 3 stays unused. At 128 entries the ram
  // maps to one macro, where 96 entries would be built from flops.
  assign llr_slot_wr_en = walk_llr || (copy_s1_write_q && copy_s1_llr_q);
  assign llr_slot_wr_addr = walk_q ? walk_index_q[LLR_RAM_ADDR_W-1:0] :
      {copy_slot_q, copy_s1_index_q[LLR_INDEX_W-1:0]};
  assign llr_slot_wr_data = walk_q ? '0 : llr_rdata;

  ugr_ram_1r1w #(
      .WIDTH(LLR_ROW_W),
      .DEPTH(LLR_RAM_DEPTH)
  ) u_llr_ram (
      .clk    (clk),
      .rd_en  (llr_regs_table_valid),
      .rd_addr({llr_regs_table_req.slot, llr_regs_table_req.ptype, llr_regs_table_req.bucket}),
      .rd_data(llr_slot_rd_data),
      .wr_en  (llr_slot_wr_en),
      .wr_addr(llr_slot_wr_addr),
      .wr_data(llr_slot_wr_data)
  );

  // apb read data, the cycle after the grant
  assign apb_rd_s1_en = tables_apb_read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_s1_llr_q  <= 1'b0;
      apb_s1_half_q <= 1'b0;
    end else if (apb_rd_s1_en) begin
      apb_s1_llr_q  <= apb_llr_grant;
      apb_s1_half_q <= apb_tables_half;
    end
  end

  assign apb_llr_half_data = llr_rdata[apb_s1_half_q];

  always_comb begin
    tables_apb_rdata = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      tables_apb_rdata[level*UGR_RETRY_OFFSET_STRIDE+UGR_RETRY_OFFSET_LSB+:UGR_RETRY_OFFSET_W] =
          retry_rd_data[level*OFFSET_W+:OFFSET_W];
    end
    if (apb_s1_llr_q) begin
      tables_apb_rdata = '0;
      for (int region = 0; region < LLR_HALF_REGIONS; region++) begin
        tables_apb_rdata[region*UGR_LLR_ENTRY_STRIDE+UGR_LLR_ENTRY_LSB+:UGR_LLR_ENTRY_W] =
            apb_llr_half_data[region*LLR_W+:LLR_W];
      end
    end
  end

  // shadow settings
  for (genvar ptype = 0; ptype < NUM_PTYPES; ptype++) begin : g_shadow_cfg
    logic retry_cfg_en;
    logic llr_cfg_en;
    logic llr_prior_en;

    assign retry_cfg_en = apb_tables_retry_cfg_write && (apb_tables_ptype == PTYPE_W'(ptype));
    assign llr_cfg_en   = apb_tables_llr_cfg_write && (apb_tables_ptype == PTYPE_W'(ptype));
    assign llr_prior_en = apb_tables_llr_prior_write && (apb_tables_ptype == PTYPE_W'(ptype));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_rows_q[ptype] <= '0;
        shadow_est_q[ptype]  <= '0;
      end else if (retry_cfg_en) begin
        shadow_rows_q[ptype] <= apb_tables_wdata[UGR_RETRY_CFG_ROWS_LSB+:UGR_RETRY_CFG_ROWS_W];
        shadow_est_q[ptype] <= '{
            gain_ones: apb_tables_wdata[UGR_RETRY_CFG_GAIN_ONES_LSB+:UGR_RETRY_CFG_GAIN_ONES_W],
            gain_syn: apb_tables_wdata[UGR_RETRY_CFG_GAIN_SYN_LSB+:UGR_RETRY_CFG_GAIN_SYN_W],
            limit: apb_tables_wdata[UGR_RETRY_CFG_LIMIT_LSB+:UGR_RETRY_CFG_LIMIT_W]
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_soft_q[ptype] <= SOFT_CFG_RESET;
      end else if (llr_cfg_en) begin
        shadow_soft_q[ptype] <= '{
            pairs: apb_tables_wdata[UGR_LLR_CFG_PAIRS_LSB+:UGR_LLR_CFG_PAIRS_W],
            step: apb_tables_wdata[UGR_LLR_CFG_STEP_LSB+:UGR_LLR_CFG_STEP_W]
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_prior_q[ptype] <= '0;
      end else if (llr_prior_en) begin
        for (int prior = 0; prior < PRIORS; prior++) begin
          shadow_prior_q[ptype][prior] <=
              apb_tables_wdata[prior*UGR_LLR_PRIOR_A_STRIDE+UGR_LLR_PRIOR_A_LSB+:UGR_LLR_PRIOR_A_W];
        end
      end
    end
  end

  assign tables_apb_retry_rows = shadow_rows_q;
  assign tables_apb_est_cfg = shadow_est_q;
  assign tables_apb_soft_cfg = shadow_soft_q;
  assign tables_apb_prior = shadow_prior_q;

  // slot settings stay in flops
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic cfg_en;

    assign cfg_en = epoch_tables_copy_start && (epoch_tables_copy_slot == slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_retry_rows[slot] <= '0;
        regs_track_est_cfg[slot]  <= '0;
        regs_seq_soft_cfg[slot]   <= {NUM_PTYPES{SOFT_CFG_RESET}};
        slot_prior_q[slot]        <= '0;
      end else if (cfg_en) begin
        regs_seq_retry_rows[slot] <= shadow_rows_q;
        regs_track_est_cfg[slot]  <= shadow_est_q;
        regs_seq_soft_cfg[slot]   <= shadow_soft_q;
        slot_prior_q[slot]        <= shadow_prior_q;
      end
    end
  end

  // slot read data is registered once more after the ram
  assign rd_s1_en = seq_regs_retry_valid || llr_regs_table_valid || retry_s1_valid_q || llr_s1_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_s1_valid_q <= 1'b0;
      llr_s1_valid_q   <= 1'b0;
    end else if (rd_s1_en) begin
      retry_s1_valid_q <= seq_regs_retry_valid;
      llr_s1_valid_q   <= llr_regs_table_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_retry_offsets <= '0;
    end else if (retry_s1_valid_q) begin
      regs_seq_retry_offsets <= retry_rd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_llr_table_row <= '0;
    end else if (llr_s1_valid_q) begin
      regs_llr_table_row <= llr_slot_rd_data;
    end
  end

  // parity prior A[prior + 1], staged beside the table row
  always_comb begin
    prior_pick = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (llr_regs_table_req.slot == slot_t'(slot)) begin
        prior_pick = slot_prior_q[slot][llr_regs_table_req.ptype][llr_regs_table_req.assist.prior];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_s1_q <= '0;
    end else if (llr_regs_table_valid) begin
      prior_s1_q <= prior_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_llr_prior <= '0;
    end else if (llr_s1_valid_q) begin
      regs_llr_prior <= prior_s1_q;
    end
  end

endmodule
