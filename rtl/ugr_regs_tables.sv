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
    input  logic [    PTYPE_W-1:0] apb_tables_ptype,
    input  logic [RETRY_ROW_W-1:0] apb_tables_row,
    input  logic [   BUCKET_W-1:0] apb_tables_bucket,
    input  logic                   apb_tables_half,
    input  logic [ APB_DATA_W-1:0] apb_tables_wdata,
    output logic                   tables_apb_read_grant,
    output logic [ APB_DATA_W-1:0] tables_apb_rdata,

    // shadow settings per page type
    output logic      [NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] tables_apb_retry_rows,
    output est_cfg_t  [NUM_PTYPES-1:0]                    tables_apb_est_cfg,
    output soft_cfg_t [NUM_PTYPES-1:0]                    tables_apb_soft_cfg,

    // commit copy into the staging slot
    input  logic  epoch_tables_copy_start,
    input  slot_t epoch_tables_copy_slot,
    output logic  tables_epoch_copy_done,
    output logic  tables_copy_active,

    // slot reads
    input  logic          seq_regs_retry_valid,
    input  retry_rd_req_t seq_regs_retry_req,
    output offsets_t      regs_seq_retry_offsets,
    input  logic          llr_regs_table_valid,
    input  llr_rd_req_t   llr_regs_table_req,
    output llr_row_t      regs_llr_table_row,

    // slot settings
    output retry_rows_t   regs_seq_retry_rows,
    output soft_cfg_vec_t regs_seq_soft_cfg,
    output est_cfg_vec_t  regs_track_est_cfg
);

  localparam int unsigned RETRY_ENTRIES = NUM_PTYPES * RETRY_ROWS_MAX;
  localparam int unsigned RETRY_ADDR_W = $clog2(RETRY_ENTRIES);
  localparam int unsigned RETRY_WORD_W = NUM_LEVELS * OFFSET_W;
  localparam int unsigned LLR_ENTRIES = NUM_PTYPES * NUM_BUCKETS;
  localparam int unsigned LLR_ADDR_W = $clog2(LLR_ENTRIES);
  localparam int unsigned LLR_HALVES = 2;
  localparam int unsigned LLR_HALF_REGIONS = NUM_REGIONS / LLR_HALVES;
  localparam int unsigned LLR_HALF_W = LLR_HALF_REGIONS * LLR_W;
  localparam int unsigned LLR_ROW_W = NUM_REGIONS * LLR_W;
  localparam int unsigned BYTE_W = 8;

  localparam logic [RETRY_ADDR_W-1:0] RETRY_LAST = RETRY_ADDR_W'(RETRY_ENTRIES - 1);
  localparam logic [RETRY_ADDR_W-1:0] LLR_LAST = RETRY_ADDR_W'(LLR_ENTRIES - 1);
  localparam soft_cfg_t SOFT_CFG_RESET = '{pairs: SOFT_PAIRS_W'(1), step: '0};

  typedef logic [LLR_HALVES-1:0][LLR_HALF_W-1:0] llr_halves_t;

  // post-reset walk
  logic                                              walk_q;
  logic        [RETRY_ADDR_W-1:0]                    walk_index_q;
  logic                                              walk_llr;
  logic                                              walk_en;

  // copy engine
  logic                                              copy_q;
  logic        [RETRY_ADDR_W-1:0]                    copy_index_q;
  slot_t                                             copy_slot_q;
  logic                                              copy_en;
  logic                                              copy_llr;
  logic                                              copy_wr_s1;
  logic                                              copy_llr_s1;
  logic        [RETRY_ADDR_W-1:0]                    copy_index_s1;
  logic                                              copy_s1_en;

  // shadow rams
  logic                                              retry_en;
  logic                                              retry_we;
  logic        [RETRY_ADDR_W-1:0]                    retry_addr;
  logic        [RETRY_WORD_W-1:0]                    retry_wdata;
  logic        [RETRY_WORD_W-1:0]                    retry_rdata;
  logic        [  LLR_HALVES-1:0]                    llr_en;
  logic        [  LLR_HALVES-1:0]                    llr_we;
  logic        [  LLR_ADDR_W-1:0]                    llr_addr;
  logic        [  LLR_HALF_W-1:0]                    llr_wdata;
  llr_halves_t                                       llr_rdata;
  logic        [RETRY_ADDR_W-1:0]                    apb_retry_addr;
  logic        [  LLR_ADDR_W-1:0]                    apb_llr_addr;
  logic                                              apb_retry_grant;
  logic                                              apb_llr_grant;
  logic                                              apb_llr_s1;
  logic                                              apb_half_s1;
  logic                                              apb_rd_s1_en;
  logic        [  LLR_HALF_W-1:0]                    apb_llr_half_data;

  // shadow settings
  logic        [  NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] shadow_rows_q;
  est_cfg_t    [  NUM_PTYPES-1:0]                    shadow_est_q;
  soft_cfg_t   [  NUM_PTYPES-1:0]                    shadow_soft_q;

  // slot reads
  logic        [   NUM_SLOTS-1:0]                    retry_slot_rd;
  logic        [   NUM_SLOTS-1:0]                    llr_slot_rd;
  logic        [   NUM_SLOTS-1:0][ RETRY_WORD_W-1:0] retry_slot_rdata;
  logic        [   NUM_SLOTS-1:0][    LLR_ROW_W-1:0] llr_slot_rdata;
  logic                                              retry_rd_s1;
  slot_t                                             retry_slot_s1;
  logic                                              llr_rd_s1;
  slot_t                                             llr_slot_s1;
  logic                                              rd_s1_en;

  // post-reset walk clears every shadow and slot entry
  assign walk_llr = walk_q && (walk_index_q <= LLR_LAST);
  assign walk_en  = walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_en) begin
      walk_q       <= walk_index_q != RETRY_LAST;
      walk_index_q <= walk_index_q + RETRY_ADDR_W'(1);
    end
  end

  assign tables_init_done = !walk_q;

  // copy engine: one shadow entry per cycle, written to the slot a cycle later
  assign copy_en = epoch_tables_copy_start || copy_q;
  assign copy_llr = copy_q && (copy_index_q <= LLR_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q       <= 1'b0;
      copy_index_q <= '0;
      copy_slot_q  <= '0;
    end else if (copy_en) begin
      copy_q       <= epoch_tables_copy_start || (copy_index_q != RETRY_LAST);
      copy_index_q <= epoch_tables_copy_start ? '0 : copy_index_q + RETRY_ADDR_W'(1);
      if (epoch_tables_copy_start) begin
        copy_slot_q <= epoch_tables_copy_slot;
      end
    end
  end

  assign copy_s1_en = copy_q || copy_wr_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr_s1    <= 1'b0;
      copy_llr_s1   <= 1'b0;
      copy_index_s1 <= '0;
    end else if (copy_s1_en) begin
      copy_wr_s1    <= copy_q;
      copy_llr_s1   <= copy_llr;
      copy_index_s1 <= copy_index_q;
    end
  end

  assign tables_epoch_copy_done = copy_wr_s1 && (copy_index_s1 == RETRY_LAST);
  assign tables_copy_active = copy_q || copy_wr_s1;

  // shadow ports: walk, then copy, then apb; apb writes never meet the copy
  assign apb_retry_addr = {apb_tables_ptype, apb_tables_row};
  assign apb_llr_addr = {apb_tables_ptype, apb_tables_bucket};
  assign apb_retry_grant = apb_tables_retry_read && !walk_q && !copy_q;
  assign apb_llr_grant = apb_tables_llr_read && !walk_q && !copy_llr;
  assign tables_apb_read_grant = apb_retry_grant || apb_llr_grant;

  always_comb begin
    retry_en    = 1'b0;
    retry_we    = 1'b0;
    retry_addr  = apb_retry_addr;
    retry_wdata = apb_tables_wdata;
    if (walk_q) begin
      retry_en    = 1'b1;
      retry_we    = 1'b1;
      retry_addr  = walk_index_q;
      retry_wdata = '0;
    end else if (copy_q) begin
      retry_en   = 1'b1;
      retry_addr = copy_index_q;
    end else begin
      retry_en = apb_tables_retry_write || apb_retry_grant;
      retry_we = apb_tables_retry_write;
    end
  end

  for (genvar byte_index = 0; byte_index < LLR_HALF_REGIONS; byte_index++) begin : g_llr_wdata
    assign llr_wdata[byte_index*LLR_W+:LLR_W] = apb_tables_wdata[byte_index*BYTE_W+:LLR_W];
  end

  always_comb begin
    llr_en   = '0;
    llr_we   = '0;
    llr_addr = apb_llr_addr;
    if (walk_q) begin
      llr_en   = {LLR_HALVES{walk_llr}};
      llr_we   = {LLR_HALVES{walk_llr}};
      llr_addr = walk_index_q[LLR_ADDR_W-1:0];
    end else if (copy_llr) begin
      llr_en   = '1;
      llr_addr = copy_index_q[LLR_ADDR_W-1:0];
    end else begin
      llr_en[apb_tables_half] = apb_tables_llr_write || apb_llr_grant;
      llr_we[apb_tables_half] = apb_tables_llr_write;
    end
  end

  ugr_ram_sp #(
      .WIDTH(RETRY_WORD_W),
      .DEPTH(RETRY_ENTRIES)
  ) u_retry_shadow (
      .clk  (clk),
      .en   (retry_en),
      .we   (retry_we),
      .addr (retry_addr),
      .wdata(retry_wdata),
      .rdata(retry_rdata)
  );

  for (genvar half = 0; half < LLR_HALVES; half++) begin : g_llr_shadow
    ugr_ram_sp #(
        .WIDTH(LLR_HALF_W),
        .DEPTH(LLR_ENTRIES)
    ) u_llr_shadow (
        .clk  (clk),
        .en   (llr_en[half]),
        .we   (llr_we[half]),
        .addr (llr_addr),
        .wdata(walk_q ? '0 : llr_wdata),
        .rdata(llr_rdata[half])
    );
  end

  // apb read data, the cycle after the grant
  assign apb_rd_s1_en = tables_apb_read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_llr_s1  <= 1'b0;
      apb_half_s1 <= 1'b0;
    end else if (apb_rd_s1_en) begin
      apb_llr_s1  <= apb_llr_grant;
      apb_half_s1 <= apb_tables_half;
    end
  end

  assign apb_llr_half_data = llr_rdata[apb_half_s1];

  always_comb begin
    tables_apb_rdata = retry_rdata;
    if (apb_llr_s1) begin
      tables_apb_rdata = '0;
      for (int region = 0; region < LLR_HALF_REGIONS; region++) begin
        tables_apb_rdata[region*BYTE_W+:LLR_W] = apb_llr_half_data[region*LLR_W+:LLR_W];
      end
    end
  end

  // shadow settings
  for (genvar ptype = 0; ptype < NUM_PTYPES; ptype++) begin : g_shadow_cfg
    logic retry_cfg_en;
    logic llr_cfg_en;

    assign retry_cfg_en = apb_tables_retry_cfg_write && (apb_tables_ptype == PTYPE_W'(ptype));
    assign llr_cfg_en   = apb_tables_llr_cfg_write && (apb_tables_ptype == PTYPE_W'(ptype));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_rows_q[ptype] <= '0;
        shadow_est_q[ptype]  <= '0;
      end else if (retry_cfg_en) begin
        shadow_rows_q[ptype] <= apb_tables_wdata[UGR_RETRY_CFG_ROWS_LSB+:RETRY_COUNT_W];
        shadow_est_q[ptype] <= '{
            gain_ones: apb_tables_wdata[UGR_RETRY_CFG_GAIN_ONES_LSB+:EST_GAIN_W],
            gain_syn: apb_tables_wdata[UGR_RETRY_CFG_GAIN_SYN_LSB+:EST_GAIN_W],
            limit: apb_tables_wdata[UGR_RETRY_CFG_LIMIT_LSB+:OFFSET_W]
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_soft_q[ptype] <= SOFT_CFG_RESET;
      end else if (llr_cfg_en) begin
        shadow_soft_q[ptype] <= '{
            pairs: apb_tables_wdata[UGR_LLR_CFG_PAIRS_LSB+:SOFT_PAIRS_W],
            step: apb_tables_wdata[UGR_LLR_CFG_STEP_LSB+:STROBE_STEP_W]
        };
      end
    end
  end

  assign tables_apb_retry_rows = shadow_rows_q;
  assign tables_apb_est_cfg = shadow_est_q;
  assign tables_apb_soft_cfg = shadow_soft_q;

  // slots: settings in flops, tables in rams
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic                    cfg_en;
    logic                    retry_wr;
    logic                    llr_wr;
    logic [RETRY_ADDR_W-1:0] retry_wr_addr;
    logic [RETRY_WORD_W-1:0] retry_wr_data;
    logic [  LLR_ADDR_W-1:0] llr_wr_addr;
    logic [   LLR_ROW_W-1:0] llr_wr_data;
    logic                    copy_here;

    assign cfg_en = epoch_tables_copy_start && (epoch_tables_copy_slot == slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seq_retry_rows[slot] <= '0;
        regs_track_est_cfg[slot]  <= '0;
        regs_seq_soft_cfg[slot]   <= {NUM_PTYPES{SOFT_CFG_RESET}};
      end else if (cfg_en) begin
        regs_seq_retry_rows[slot] <= shadow_rows_q;
        regs_track_est_cfg[slot]  <= shadow_est_q;
        regs_seq_soft_cfg[slot]   <= shadow_soft_q;
      end
    end

    assign copy_here = copy_wr_s1 && (copy_slot_q == slot_t'(slot));
    assign retry_wr = walk_q || copy_here;
    assign retry_wr_addr = walk_q ? walk_index_q : copy_index_s1;
    assign retry_wr_data = walk_q ? '0 : retry_rdata;
    assign llr_wr = walk_llr || (copy_here && copy_llr_s1);
    assign llr_wr_addr = walk_q ? walk_index_q[LLR_ADDR_W-1:0] : copy_index_s1[LLR_ADDR_W-1:0];
    assign llr_wr_data = walk_q ? '0 : llr_rdata;

    assign retry_slot_rd[slot] = seq_regs_retry_valid && (seq_regs_retry_req.slot == slot_t'(slot));
    assign llr_slot_rd[slot] = llr_regs_table_valid && (llr_regs_table_req.slot == slot_t'(slot));

    ugr_ram_1r1w #(
        .WIDTH(RETRY_WORD_W),
        .DEPTH(RETRY_ENTRIES)
    ) u_retry_slot (
        .clk    (clk),
        .rd_en  (retry_slot_rd[slot]),
        .rd_addr({seq_regs_retry_req.ptype, seq_regs_retry_req.row}),
        .rd_data(retry_slot_rdata[slot]),
        .wr_en  (retry_wr),
        .wr_addr(retry_wr_addr),
        .wr_data(retry_wr_data)
    );

    ugr_ram_1r1w #(
        .WIDTH(LLR_ROW_W),
        .DEPTH(LLR_ENTRIES)
    ) u_llr_slot (
        .clk    (clk),
        .rd_en  (llr_slot_rd[slot]),
        .rd_addr({llr_regs_table_req.ptype, llr_regs_table_req.bucket}),
        .rd_data(llr_slot_rdata[slot]),
        .wr_en  (llr_wr),
        .wr_addr(llr_wr_addr),
        .wr_data(llr_wr_data)
    );
  end

  // slot read data is registered once more after the ram
  assign rd_s1_en = seq_regs_retry_valid || llr_regs_table_valid || retry_rd_s1 || llr_rd_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_rd_s1   <= 1'b0;
      retry_slot_s1 <= '0;
      llr_rd_s1     <= 1'b0;
      llr_slot_s1   <= '0;
    end else if (rd_s1_en) begin
      retry_rd_s1   <= seq_regs_retry_valid;
      retry_slot_s1 <= seq_regs_retry_req.slot;
      llr_rd_s1     <= llr_regs_table_valid;
      llr_slot_s1   <= llr_regs_table_req.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_seq_retry_offsets <= '0;
    end else if (retry_rd_s1) begin
      regs_seq_retry_offsets <= retry_slot_rdata[retry_slot_s1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_llr_table_row <= '0;
    end else if (llr_rd_s1) begin
      regs_llr_table_row <= llr_slot_rdata[llr_slot_s1];
    end
  end

endmodule
