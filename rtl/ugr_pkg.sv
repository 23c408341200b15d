package ugr_pkg;

  // code geometry
  localparam int unsigned LIFT = 256;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned ROWS_MIN = 16;
  localparam int unsigned ROWS_MAX = 20;
  localparam int unsigned ROWS_DEFAULT = 16;
  localparam int unsigned INFO_COLS = 129;
  localparam int unsigned USER_COLS = 128;
  localparam int unsigned COLS_MAX = ROWS_MAX + INFO_COLS;
  localparam int unsigned ROW_W = 5;
  localparam int unsigned COL_W = 8;
  localparam int unsigned PAIRS_MAX = (COLS_MAX + 1) / 2;
  localparam int unsigned PAIR_W = 7;
  localparam int unsigned COL_WEIGHT_MAX = 5;
  localparam int unsigned LAYER_WEIGHT_MAX = 48;
  localparam int unsigned CIRCS_MAX = 768;
  localparam int unsigned CIRC_W = 10;
  localparam int unsigned BIT_COUNT_W = 16;
  localparam int unsigned SYN_WEIGHT_W = 13;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CODE_COMPILE_CYCLES_MAX = 8000;

  // jobs and requests
  localparam int unsigned NUM_CHANS = 4;
  localparam int unsigned CHAN_W = 2;
  localparam int unsigned NUM_TAGS = 64;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned NUM_DIES = 8;
  localparam int unsigned DIE_W = 3;
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned BLOCK_W = 12;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned NUM_PTYPES = 4;
  localparam int unsigned PTYPE_W = 2;
  localparam int unsigned NUM_BUCKETS = 8;
  localparam int unsigned BUCKET_W = 3;
  localparam int unsigned NUM_LEVELS = 4;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned STROBE_W = 3;
  localparam int unsigned STROBE_STEP_W = 8;
  localparam int unsigned STEPS_W = 6;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned LIVE_W = 7;
  localparam int unsigned RETRY_ROWS_MAX = 32;
  localparam int unsigned RETRY_ROW_W = 5;
  localparam int unsigned RETRY_COUNT_W = 6;
  localparam int unsigned T_READ_TRIES = 2;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TIMEOUT_UNIT_CYCLES = 1024;

  // stripes
  localparam int unsigned STRIPES = 4;
  localparam int unsigned STRIPE_W = 2;
  localparam int unsigned STRIPE_GEN_W = 4;
  localparam int unsigned STRIPE_COUNT_W = 5;
  localparam int unsigned STRIPE_MEMBERS_MAX = 31;
  localparam int unsigned STRIPE_DIES = NUM_CHANS * NUM_DIES;
  localparam int unsigned STRIPE_DIE_W = CHAN_W + DIE_W;
  localparam int unsigned STRIPE_LIVE_W = 7;
  localparam int unsigned XOR_RD_LATENCY = 2;
  localparam int unsigned PRIORS = 4;
  localparam int unsigned PRIOR_W = 4;
  localparam int unsigned PRIOR_SEL_W = 2;
  localparam int unsigned REBUILD_WAIT_MAX = 256;
  localparam logic [CRC_W-1:0] CRC_ZERO_PAGE = 32'hC382_593F;

  // sense buffer
  localparam int unsigned SENSE_DATA_W = 64;
  localparam int unsigned BEATS_PER_LINE = 4;
  localparam int unsigned LINE_W = 256;
  localparam int unsigned GEN_BANKS = 24;
  localparam int unsigned SOFT_BANKS = 8;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned GEN_LINES = GEN_BANKS * BANK_DEPTH;
  localparam int unsigned SEG_LINES = 8;
  localparam int unsigned NUM_SEGS = GEN_LINES / SEG_LINES;
  localparam int unsigned SEG_W = 10;
  localparam int unsigned SEG_COUNT_W = 10;
  localparam int unsigned PLANE_SEGS_MAX = (COLS_MAX + SEG_LINES - 1) / SEG_LINES;
  localparam int unsigned PLANE_SEGS_W = 5;
  localparam int unsigned SOFT_SLOTS = 4;
  localparam int unsigned SOFT_SLOT_W = 2;

  // bit-flipping decoder
  localparam int unsigned BF_ENGINES = 2;
  localparam int unsigned BF_FLIP_DELAY = 4;
  localparam int unsigned BF_THRESHOLDS = 8;
  localparam int unsigned BF_THRESH_W = 3;
  localparam int unsigned BF_WEIGHT_W = 2;
  localparam int unsigned BF_ITER_W = 6;
  localparam int unsigned BF_ITER_LIMIT_DEFAULT = 10;
  localparam int unsigned BF_WEIGHT_DEFAULT = 1;
  localparam logic [BF_THRESHOLDS*BF_THRESH_W-1:0] BF_THRESH_DEFAULT = {
    3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd3, 3'd4, 3'd5
  };

  // min-sum decoder and llr
  localparam int unsigned LLR_W = 5;
  localparam int unsigned NUM_REGIONS = 8;
  localparam int unsigned MS_POST_W = 6;
  localparam int unsigned MS_MAG_W = 3;
  localparam int unsigned MS_OFFSET_W = 3;
  localparam int unsigned MS_ITER_W = 6;
  localparam int unsigned MS_ITER_LIMIT_DEFAULT = 10;
  localparam int unsigned MS_OFFSET_DEFAULT = 1;
  localparam int unsigned SOFT_PAIRS_W = 2;

  // online llr calibration
  localparam int unsigned CAL_ROWS = NUM_PTYPES * NUM_BUCKETS;
  localparam int unsigned CAL_ROW_W = PTYPE_W + BUCKET_W;
  localparam int unsigned CAL_BINS = 2 * NUM_REGIONS;
  localparam int unsigned CAL_BIN_INDEX_W = 4;
  localparam int unsigned CAL_BIN_W = 32;
  localparam int unsigned CAL_COUNT_W = 16;
  localparam int unsigned CAL_K_W = 8;
  localparam int unsigned CAL_AGE_W = 5;
  localparam int unsigned CAL_AGE_MIN = 16;
  localparam int unsigned CAL_AGE_DEFAULT = 24;
  localparam int unsigned CAL_SCALE_W = 8;
  localparam int unsigned CAL_SCALE_DEFAULT = 55;
  localparam int unsigned CAL_MIN_W = 24;
  localparam int unsigned CAL_ROW_COUNT_W = 6;
  localparam int unsigned CAL_LOG_FRAC = 8;
  localparam int unsigned CAL_LOG_W = 13;
  localparam int unsigned CAL_LOG_INDEX_W = 6;
  localparam int unsigned CAL_REGION_W = 3;
  localparam int unsigned CAL_REGION_WORDS_EVEN = (COLS_MAX + 1) / 2;
  localparam int unsigned CAL_REGION_WORDS_ODD = COLS_MAX / 2;
  localparam int unsigned CAL_LLR_MAX = 15;

  // read-level history
  localparam int unsigned HIST_SETS = 1024;
  localparam int unsigned HIST_WAYS = 4;
  localparam int unsigned HIST_SET_W = 10;
  localparam int unsigned HIST_GROUP_SHIFT_W = 4;
  localparam int unsigned EST_GAIN_W = 4;

  // output
  localparam int unsigned OUT_SLOTS = 4;
  localparam int unsigned OUT_SLOT_W = 2;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BURST_BEATS = 16;
  localparam int unsigned AXI_OUTSTANDING = 16;
  localparam int unsigned DATA_STRIDE = 4096;
  localparam int unsigned META_STRIDE = 32;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // fixed latencies between units
  localparam int unsigned CODE_LIST_LATENCY = 2;
  localparam int unsigned RETRY_RD_LATENCY = 2;
  localparam int unsigned LLR_RD_LATENCY = 2;

  // register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_COMMIT = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_COMMIT_STATUS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_EPOCH = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_DRAIN = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_RETIRED = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CHAN_ENABLE = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CHAN_QUIESCE = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CHAN_ABORT = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CHAN_FLUSH = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CHAN_STATUS = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_IRQ_STATUS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_IRQ_ENABLE = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_DATA_BASE_LO = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_DATA_BASE_HI = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_META_BASE_LO = 16'h0068;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_META_BASE_HI = 16'h006C;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_SENSE_TIMEOUT = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CANCEL_TIMEOUT = 16'h0074;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERASED_THRESH = 16'h0078;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_HIST_CFG = 16'h007C;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_DUP_TAG = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_STALE = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_MALFORMED = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_SENSE_TIMEOUT = 16'h008C;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_CANCEL_TIMEOUT = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_XFER = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_ERR_STRIPE = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_STRIPE_OPEN = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_STRIPE_STATUS = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_STRIPE_CLOSE = 16'h00C0;
  localparam int unsigned UGR_REG_STRIPE_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_CTRL = 16'h00D0;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_SCALE = 16'h00D4;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_MIN = 16'h00D8;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_APPLY = 16'h00DC;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_CLEAR = 16'h00E0;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_STATUS = 16'h00E4;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_SAMPLES = 16'h00E8;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CAL_RECORD = 16'h00F0;
  localparam int unsigned UGR_REG_CAL_RECORD_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CODE_DIM = 16'h1600;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CODE_BF = 16'h1604;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CODE_BF_THRESH = 16'h1608;
  localparam logic [APB_ADDR_W-1:0] UGR_REG_CODE_MS = 16'h160C;

  // table windows: base, stride of the outer index, stride of the inner index
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_RETRY = 16'h1000;
  localparam int unsigned UGR_WIN_RETRY_PTYPE_STRIDE = 'h80;
  localparam int unsigned UGR_WIN_RETRY_ROW_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_RETRY_CFG = 16'h1200;
  localparam int unsigned UGR_WIN_RETRY_CFG_PTYPE_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_LLR = 16'h1400;
  localparam int unsigned UGR_WIN_LLR_PTYPE_STRIDE = 'h40;
  localparam int unsigned UGR_WIN_LLR_BUCKET_STRIDE = 'h8;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_LLR_CFG = 16'h1500;
  localparam int unsigned UGR_WIN_LLR_CFG_PTYPE_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_LLR_PRIOR = 16'h1510;
  localparam int unsigned UGR_WIN_LLR_PRIOR_PTYPE_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_STATS = 16'h2000;
  localparam int unsigned UGR_WIN_STATS_DIE_STRIDE = 'h40;
  localparam int unsigned UGR_WIN_STATS_COUNTER_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_STATS_PARITY = 16'h2200;
  localparam int unsigned UGR_WIN_STATS_PARITY_DIE_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_CAL_BIN = 16'h3000;
  localparam int unsigned UGR_WIN_CAL_BIN_ROW_STRIDE = 'h40;
  localparam int unsigned UGR_WIN_CAL_BIN_BIN_STRIDE = 'h4;
  localparam logic [APB_ADDR_W-1:0] UGR_WIN_CODE = 16'h8000;
  localparam int unsigned UGR_WIN_CODE_ROW_STRIDE = 'h400;
  localparam int unsigned UGR_WIN_CODE_COL_STRIDE = 'h4;

  // register fields: least significant bit and width
  localparam int unsigned UGR_ID_VALUE = 32'h5547_5231;
  localparam int unsigned UGR_STATUS_INIT_DONE_LSB = 0;
  localparam int unsigned UGR_STATUS_EPOCH_VALID_LSB = 1;
  localparam int unsigned UGR_COMMIT_REQUEST_LSB = 0;
  localparam int unsigned UGR_COMMIT_STATUS_BUSY_LSB = 0;
  localparam int unsigned UGR_COMMIT_STATUS_COPYING_LSB = 1;
  localparam int unsigned UGR_COMMIT_STATUS_WAITING_LSB = 2;
  localparam int unsigned UGR_COMMIT_STATUS_ERROR_LSB = 3;
  localparam int unsigned UGR_COMMIT_STATUS_CAUSE_LSB = 4;
  localparam int unsigned UGR_COMMIT_STATUS_CAUSE_W = 3;
  localparam int unsigned UGR_EPOCH_NUMBER_LSB = 0;
  localparam int unsigned UGR_EPOCH_NUMBER_W = 16;
  localparam int unsigned UGR_EPOCH_SLOT_LSB = 16;
  localparam int unsigned UGR_EPOCH_SLOT_W = 2;
  localparam int unsigned UGR_EPOCH_VALID_LSB = 18;
  localparam int unsigned UGR_DRAIN_NUMBER_LSB = 0;
  localparam int unsigned UGR_DRAIN_NUMBER_W = 16;
  localparam int unsigned UGR_DRAIN_VALID_LSB = 16;
  localparam int unsigned UGR_DRAIN_LIVE_LSB = 24;
  localparam int unsigned UGR_DRAIN_LIVE_W = 7;
  localparam int unsigned UGR_RETIRED_NUMBER_LSB = 0;
  localparam int unsigned UGR_RETIRED_NUMBER_W = 16;
  localparam int unsigned UGR_RETIRED_FLAG_LSB = 16;
  localparam int unsigned UGR_CHAN_STATUS_STRIDE = 8;
  localparam int unsigned UGR_CHAN_STATUS_ENABLED_LSB = 0;
  localparam int unsigned UGR_CHAN_STATUS_QUIESCING_LSB = 1;
  localparam int unsigned UGR_CHAN_STATUS_ABORTING_LSB = 2;
  localparam int unsigned UGR_CHAN_STATUS_IDLE_LSB = 3;
  localparam int unsigned UGR_CHAN_STATUS_SYNCED_LSB = 4;
  localparam int unsigned UGR_CHAN_STATUS_CANCEL_ERROR_LSB = 5;
  localparam int unsigned UGR_IRQ_COMMIT_DONE_LSB = 0;
  localparam int unsigned UGR_IRQ_COMMIT_ERROR_LSB = 1;
  localparam int unsigned UGR_IRQ_DUP_TAG_LSB = 2;
  localparam int unsigned UGR_IRQ_SENSE_ERROR_LSB = 3;
  localparam int unsigned UGR_IRQ_CANCEL_TIMEOUT_LSB = 4;
  localparam int unsigned UGR_IRQ_XFER_ERROR_LSB = 5;
  localparam int unsigned UGR_IRQ_CHAN_IDLE_LSB = 6;
  localparam int unsigned UGR_IRQ_FLUSH_DONE_LSB = 7;
  localparam int unsigned UGR_IRQ_STALE_PAGE_LSB = 8;
  localparam int unsigned UGR_IRQ_STRIPE_ERROR_LSB = 9;
  localparam int unsigned UGR_IRQ_W = 10;
  localparam int unsigned UGR_ERR_COUNT_W = 16;
  localparam int unsigned UGR_RETRY_CFG_ROWS_LSB = 0;
  localparam int unsigned UGR_RETRY_CFG_ROWS_W = 6;
  localparam int unsigned UGR_RETRY_CFG_GAIN_ONES_LSB = 8;
  localparam int unsigned UGR_RETRY_CFG_GAIN_ONES_W = 4;
  localparam int unsigned UGR_RETRY_CFG_GAIN_SYN_LSB = 12;
  localparam int unsigned UGR_RETRY_CFG_GAIN_SYN_W = 4;
  localparam int unsigned UGR_RETRY_CFG_LIMIT_LSB = 16;
  localparam int unsigned UGR_RETRY_CFG_LIMIT_W = 8;
  localparam int unsigned UGR_LLR_CFG_PAIRS_LSB = 0;
  localparam int unsigned UGR_LLR_CFG_PAIRS_W = 2;
  localparam int unsigned UGR_LLR_CFG_STEP_LSB = 8;
  localparam int unsigned UGR_LLR_CFG_STEP_W = 8;
  localparam int unsigned UGR_HIST_CFG_GROUP_SHIFT_LSB = 0;
  localparam int unsigned UGR_HIST_CFG_GROUP_SHIFT_W = 4;
  localparam int unsigned UGR_HIST_CFG_CLEAR_LSB = 8;
  localparam int unsigned UGR_HIST_CFG_CLEAR_BUSY_LSB = 9;
  localparam int unsigned UGR_CODE_DIM_ROWS_LSB = 0;
  localparam int unsigned UGR_CODE_DIM_ROWS_W = 5;
  localparam int unsigned UGR_CODE_BF_ITER_LSB = 0;
  localparam int unsigned UGR_CODE_BF_ITER_W = 6;
  localparam int unsigned UGR_CODE_BF_WEIGHT_LSB = 8;
  localparam int unsigned UGR_CODE_BF_WEIGHT_W = 2;
  localparam int unsigned UGR_CODE_MS_ITER_LSB = 0;
  localparam int unsigned UGR_CODE_MS_ITER_W = 6;
  localparam int unsigned UGR_CODE_MS_OFFSET_LSB = 8;
  localparam int unsigned UGR_CODE_MS_OFFSET_W = 3;
  localparam int unsigned UGR_CODE_MS_FIXED_LSB = 16;
  localparam int unsigned UGR_CODE_ENTRY_SHIFT_LSB = 0;
  localparam int unsigned UGR_CODE_ENTRY_SHIFT_W = 8;
  localparam int unsigned UGR_CODE_ENTRY_VALID_LSB = 8;
  localparam int unsigned UGR_CHAN_ENABLE_CHANS_LSB = 0;
  localparam int unsigned UGR_CHAN_ENABLE_CHANS_W = 4;
  localparam int unsigned UGR_CHAN_QUIESCE_CHANS_LSB = 0;
  localparam int unsigned UGR_CHAN_QUIESCE_CHANS_W = 4;
  localparam int unsigned UGR_CHAN_ABORT_CHANS_LSB = 0;
  localparam int unsigned UGR_CHAN_ABORT_CHANS_W = 4;
  localparam int unsigned UGR_CHAN_FLUSH_CHANS_LSB = 0;
  localparam int unsigned UGR_CHAN_FLUSH_CHANS_W = 4;
  localparam int unsigned UGR_DATA_BASE_HI_ADDR_LSB = 0;
  localparam int unsigned UGR_DATA_BASE_HI_ADDR_W = 8;
  localparam int unsigned UGR_META_BASE_HI_ADDR_LSB = 0;
  localparam int unsigned UGR_META_BASE_HI_ADDR_W = 8;
  localparam int unsigned UGR_SENSE_TIMEOUT_UNITS_LSB = 0;
  localparam int unsigned UGR_SENSE_TIMEOUT_UNITS_W = 16;
  localparam int unsigned UGR_CANCEL_TIMEOUT_UNITS_LSB = 0;
  localparam int unsigned UGR_CANCEL_TIMEOUT_UNITS_W = 16;
  localparam int unsigned UGR_ERASED_THRESH_COUNT_LSB = 0;
  localparam int unsigned UGR_ERASED_THRESH_COUNT_W = 16;
  localparam int unsigned UGR_CODE_BF_THRESH_T_LSB = 0;
  localparam int unsigned UGR_CODE_BF_THRESH_T_W = 3;
  localparam int unsigned UGR_CODE_BF_THRESH_STRIDE = 3;
  localparam int unsigned UGR_CODE_BF_THRESH_COUNT = 8;
  localparam int unsigned UGR_RETRY_CFG_ROWS_MAX = 32;
  localparam int unsigned UGR_RETRY_OFFSET_LSB = 0;
  localparam int unsigned UGR_RETRY_OFFSET_W = 8;
  localparam int unsigned UGR_RETRY_OFFSET_STRIDE = 8;
  localparam int unsigned UGR_LLR_ENTRY_LSB = 0;
  localparam int unsigned UGR_LLR_ENTRY_W = 5;
  localparam int unsigned UGR_LLR_ENTRY_STRIDE = 8;
  localparam int unsigned UGR_LLR_PRIOR_A_LSB = 0;
  localparam int unsigned UGR_LLR_PRIOR_A_W = 4;
  localparam int unsigned UGR_LLR_PRIOR_A_STRIDE = 4;
  localparam int unsigned UGR_STRIPE_OPEN_COUNT_LSB = 0;
  localparam int unsigned UGR_STRIPE_OPEN_COUNT_W = 5;
  localparam int unsigned UGR_STRIPE_OPEN_GENERATION_LSB = 0;
  localparam int unsigned UGR_STRIPE_OPEN_GENERATION_W = 4;
  localparam int unsigned UGR_STRIPE_CLOSE_SLOTS_LSB = 0;
  localparam int unsigned UGR_STRIPE_CLOSE_SLOTS_W = 4;
  localparam int unsigned UGR_STRIPE_STATUS_STATE_LSB = 0;
  localparam int unsigned UGR_STRIPE_STATUS_STATE_W = 2;
  localparam int unsigned UGR_STRIPE_STATUS_TARGET_LSB = 2;
  localparam int unsigned UGR_STRIPE_STATUS_GENERATION_LSB = 4;
  localparam int unsigned UGR_STRIPE_STATUS_GENERATION_W = 4;
  localparam int unsigned UGR_STRIPE_STATUS_EXPECTED_LSB = 8;
  localparam int unsigned UGR_STRIPE_STATUS_EXPECTED_W = 5;
  localparam int unsigned UGR_STRIPE_STATUS_ACCUMULATED_LSB = 13;
  localparam int unsigned UGR_STRIPE_STATUS_ACCUMULATED_W = 5;
  localparam int unsigned UGR_STRIPE_STATUS_FAILED_LSB = 18;
  localparam int unsigned UGR_STRIPE_STATUS_FAILED_W = 5;
  localparam int unsigned UGR_STRIPE_STATUS_LIVE_LSB = 23;
  localparam int unsigned UGR_STRIPE_STATUS_LIVE_W = 7;
  localparam int unsigned UGR_CAL_CTRL_ENABLE_LSB = 0;
  localparam int unsigned UGR_CAL_CTRL_K_LSB = 8;
  localparam int unsigned UGR_CAL_CTRL_K_W = 8;
  localparam int unsigned UGR_CAL_CTRL_AGE_LSB = 16;
  localparam int unsigned UGR_CAL_CTRL_AGE_W = 5;
  localparam int unsigned UGR_CAL_CTRL_RESET = 32'h0018_0000;
  localparam int unsigned UGR_CAL_SCALE_S_LSB = 0;
  localparam int unsigned UGR_CAL_SCALE_S_W = 8;
  localparam int unsigned UGR_CAL_MIN_COUNT_LSB = 0;
  localparam int unsigned UGR_CAL_MIN_COUNT_W = 24;
  localparam int unsigned UGR_CAL_APPLY_PTYPES_LSB = 0;
  localparam int unsigned UGR_CAL_APPLY_PTYPES_W = 4;
  localparam int unsigned UGR_CAL_CLEAR_PTYPES_LSB = 0;
  localparam int unsigned UGR_CAL_CLEAR_PTYPES_W = 4;
  localparam int unsigned UGR_CAL_STATUS_BUSY_LSB = 0;
  localparam int unsigned UGR_CAL_STATUS_CLEAR_BUSY_LSB = 1;
  localparam int unsigned UGR_CAL_STATUS_WRITTEN_LSB = 8;
  localparam int unsigned UGR_CAL_STATUS_WRITTEN_W = 6;
  localparam int unsigned UGR_CAL_STATUS_SKIPPED_LSB = 16;
  localparam int unsigned UGR_CAL_STATUS_SKIPPED_W = 6;
  localparam int unsigned UGR_CAL_STATUS_PTYPES_SKIPPED_LSB = 24;
  localparam int unsigned UGR_CAL_STATUS_PTYPES_SKIPPED_W = 4;
  localparam int unsigned UGR_CAL_SAMPLES_ADDED_LSB = 0;
  localparam int unsigned UGR_CAL_SAMPLES_ADDED_W = 16;
  localparam int unsigned UGR_CAL_SAMPLES_DROPPED_LSB = 16;
  localparam int unsigned UGR_CAL_SAMPLES_DROPPED_W = 16;
  localparam int unsigned UGR_CAL_RECORD_PAIRS_LSB = 0;
  localparam int unsigned UGR_CAL_RECORD_PAIRS_W = 2;
  localparam int unsigned UGR_CAL_RECORD_STEP_LSB = 8;
  localparam int unsigned UGR_CAL_RECORD_STEP_W = 8;
  localparam int unsigned UGR_CAL_RECORD_VALID_LSB = 16;

  // statistics counters of a die, in window order, PARITY in its own window
  localparam int unsigned UGR_STAT_COUNTERS = 17;
  localparam int unsigned UGR_STAT_WINDOW_COUNTERS = 16;
  localparam int unsigned UGR_STAT_COUNT_W = 32;
  localparam int unsigned UGR_STAT_CODEWORDS = 0;
  localparam int unsigned UGR_STAT_CORR_SUM = 1;
  localparam int unsigned UGR_STAT_CORR_MAX = 2;
  localparam int unsigned UGR_STAT_ITER_SUM = 3;
  localparam int unsigned UGR_STAT_ITER_HIST0 = 4;
  localparam int unsigned UGR_STAT_ITER_HIST1 = 5;
  localparam int unsigned UGR_STAT_ITER_HIST2 = 6;
  localparam int unsigned UGR_STAT_ITER_HIST3 = 7;
  localparam int unsigned UGR_STAT_ITER_HIST4 = 8;
  localparam int unsigned UGR_STAT_CLEAN = 9;
  localparam int unsigned UGR_STAT_HARD = 10;
  localparam int unsigned UGR_STAT_RETRY = 11;
  localparam int unsigned UGR_STAT_SOFT = 12;
  localparam int unsigned UGR_STAT_UNCORRECTABLE = 13;
  localparam int unsigned UGR_STAT_ERASED = 14;
  localparam int unsigned UGR_STAT_ABORTED = 15;
  localparam int unsigned UGR_STAT_PARITY = 16;

  // reset value of ERASED_THRESH
  localparam int unsigned ERASED_THRESH_DEFAULT = 256;

  // error counters in the order of their registers
  typedef enum int unsigned {
    ERR_DUP_TAG,
    ERR_STALE,
    ERR_MALFORMED,
    ERR_SENSE_TIMEOUT,
    ERR_CANCEL_TIMEOUT,
    ERR_XFER,
    ERR_STRIPE
  } err_counter_e;

  localparam int unsigned NUM_ERR_COUNTERS = 7;

  // basic types
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [NUM_TAGS-1:0] tag_vec_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef offset_t [NUM_LEVELS-1:0] offsets_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef line_t [1:0] pair_data_t;
  typedef logic [1:0] pair_valid_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [OUT_SLOT_W-1:0] out_slot_t;
  typedef logic [TIMEOUT_W-1:0] timeout_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [EPOCH_W-1:0] number;
  } epoch_t;

  // request and completion ports
  typedef enum logic [1:0] {
    ROLE_NONE   = 2'd0,
    ROLE_MEMBER = 2'd1,
    ROLE_PARITY = 2'd2,
    ROLE_TARGET = 2'd3
  } stripe_role_e;

  typedef logic [STRIPE_W-1:0] stripe_slot_t;

  typedef struct packed {
    stripe_role_e            role;
    stripe_slot_t            slot;
    logic [STRIPE_GEN_W-1:0] generation;
  } stripe_t;

  typedef struct packed {
    tag_t                tag;
    logic [DIE_W-1:0]    die;
    logic [PLANE_W-1:0]  plane;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [PTYPE_W-1:0]  ptype;
    logic [BUCKET_W-1:0] bucket;
    stripe_t             stripe;
  } req_t;

  typedef enum logic [2:0] {
    CPL_CLEAN         = 3'd0,
    CPL_HARD          = 3'd1,
    CPL_RETRY         = 3'd2,
    CPL_SOFT          = 3'd3,
    CPL_UNCORRECTABLE = 3'd4,
    CPL_ERASED        = 3'd5,
    CPL_ABORTED       = 3'd6,
    CPL_PARITY        = 3'd7
  } cpl_status_e;

  typedef struct packed {
    logic calibrated;
    logic parity_assist;
    logic stripe_error;
    logic xfer_error;
    logic sense_error;
  } cpl_flags_t;

  typedef struct packed {
    tag_t                   tag;
    cpl_status_e            status;
    logic [BIT_COUNT_W-1:0] corrected_bits;
    logic [ITER_W-1:0]      iterations;
    logic [STEPS_W-1:0]     steps;
    offsets_t               final_offsets;
    logic [EPOCH_W-1:0]     epoch;
    cpl_flags_t             flags;
  } cpl_t;

  // read and sense ports
  typedef enum logic {
    RD_READ  = 1'b0,
    RD_FLUSH = 1'b1
  } rd_cmd_e;

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    tag_t             tag;
  } read_id_t;

  typedef struct packed {
    rd_cmd_e                  cmd;
    read_id_t                 id;
    logic [DIE_W-1:0]         die;
    logic [PLANE_W-1:0]       plane;
    logic [BLOCK_W-1:0]       block;
    logic [PAGE_W-1:0]        page;
    logic [PTYPE_W-1:0]       ptype;
    logic [COL_W-1:0]         cols;
    offsets_t                 offsets;
    logic [STROBE_W-1:0]      strobes;
    logic [STROBE_STEP_W-1:0] step;
  } rd_req_t;

  typedef enum logic [1:0] {
    SENSE_PAGE   = 2'd0,
    SENSE_CANCEL = 2'd1,
    SENSE_FLUSH  = 2'd2
  } sense_kind_e;

  typedef struct packed {
    sense_kind_e         kind;
    logic [STROBE_W-1:0] strobe;
  } sense_user_t;

  // intake to seq: one admitted job
  typedef struct packed {
    req_t   req;
    chan_t  chan;
    epoch_t epoch;
    age_t   age;
    logic   aborted;
    logic   stripe_refused;
    logic   rebuild;
  } job_t;

  // intake to sbuf: plane reservation at admission
  typedef struct packed {
    tag_t                    tag;
    logic [PLANE_SEGS_W-1:0] segs;
  } sbuf_reserve_t;

  // seq to sbuf: a read was issued and where its pages land
  typedef struct packed {
    read_id_t               id;
    chan_t                  chan;
    logic [STROBE_W-1:0]    strobes;
    logic [COL_W-1:0]       cols;
    logic                   to_soft;
    logic [SOFT_SLOT_W-1:0] soft_slot;
  } sbuf_read_t;

  typedef enum logic [1:0] {
    READ_OK        = 2'd0,
    READ_MALFORMED = 2'd1,
    READ_CANCELLED = 2'd2
  } read_end_e;

  // read end from sbuf to seq, with the abort bit of its tag at the end beat
  typedef struct packed {
    tag_t      tag;
    read_end_e result;
    logic      aborted;
  } read_end_t;

  // decoder plane reads through sbuf and llr
  typedef struct packed {
    tag_t        tag;
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        first;
    logic        last;
  } sbuf_rd_req_t;

  typedef struct packed {
    tag_t        tag;
    pair_t       pair;
    pair_valid_t cols_valid;
    logic        first;
    logic        last;
    pair_data_t  data;
  } sbuf_rd_rsp_t;

  typedef sbuf_rd_rsp_t hard_pair_t;

  typedef struct packed {
    tag_t                   tag;
    logic [BIT_COUNT_W-1:0] ones;
    logic                   erased;
  } hard_count_t;

  // seq to decoders and back
  typedef struct packed {
    logic member;
    logic crc_zero_page;
  } pair_stripe_t;

  typedef struct packed {
    tag_t         tag;
    chan_t        chan;
    slot_t        slot;
    age_t         age;
    logic         erase_check;
    pair_stripe_t stripe;
  } bf_req_t;

  typedef struct packed {
    tag_t                    tag;
    logic                    converged;
    logic                    clean;
    logic                    erased;
    logic                    aborted;
    logic [ITER_W-1:0]       iterations;
    logic [BIT_COUNT_W-1:0]  corrected_bits;
    logic [SYN_WEIGHT_W-1:0] syndrome_weight;
    logic [BIT_COUNT_W-1:0]  ones;
  } dec_result_t;

  // decoder drain to verify
  typedef struct packed {
    tag_t         tag;
    slot_t        slot;
    age_t         age;
    pair_stripe_t stripe;
    logic         converged;
    pair_t        pair;
    pair_valid_t  cols_valid;
    logic         last;
    pair_data_t   data;
  } dec_pair_t;

  typedef struct packed {
    tag_t      tag;
    logic      syndrome_ok;
    logic      crc_ok;
    logic      success;
    out_slot_t out_slot;
  } verdict_t;

  typedef struct packed {
    out_slot_t   slot;
    pair_t       pair;
    pair_valid_t cols_valid;
    pair_data_t  data;
  } out_wr_t;

  // seq to out: one completion, with or without data
  typedef struct packed {
    cpl_t      cpl;
    chan_t     chan;
    slot_t     epoch_slot;
    logic      admitted;
    logic      slot_valid;
    logic      write_data;
    out_slot_t out_slot;
  } out_cmd_t;

  // code tables
  typedef struct packed {
    logic               valid;
    logic [SHIFT_W-1:0] shift;
  } circ_entry_t;

  typedef struct packed {
    logic               valid;
    logic [ROW_W-1:0]   row;
    logic [SHIFT_W-1:0] shift;
  } col_circ_t;

  typedef col_circ_t [COL_WEIGHT_MAX-1:0] col_list_t;
  typedef col_list_t [1:0] pair_list_t;

  typedef struct packed {
    slot_t slot;
    pair_t pair;
  } code_col_req_t;

  typedef struct packed {
    logic [ROW_W-1:0]                          rows;
    logic [COL_W-1:0]                          cols;
    logic [CIRC_W-1:0]                         circs;
    logic [BF_THRESHOLDS-1:0][BF_THRESH_W-1:0] bf_thresh;
    logic [BF_WEIGHT_W-1:0]                    bf_weight;
    logic [BF_ITER_W-1:0]                      bf_iter_limit;
    logic [MS_OFFSET_W-1:0]                    ms_offset;
    logic [MS_ITER_W-1:0]                      ms_iter_limit;
    logic                                      ms_fixed;
    logic [CIRC_W-1:0]                         ms_slots;
  } code_cfg_t;

  typedef code_cfg_t [NUM_SLOTS-1:0] code_cfg_vec_t;

  typedef enum logic [2:0] {
    CODE_ERR_NONE         = 3'd0,
    CODE_ERR_ROWS         = 3'd1,
    CODE_ERR_COL_WEIGHT   = 3'd2,
    CODE_ERR_LAYER_WEIGHT = 3'd3,
    CODE_ERR_CIRCS        = 3'd4,
    CODE_ERR_THRESH       = 3'd5,
    CODE_ERR_MS_LIMIT     = 3'd6
  } code_err_e;

  typedef enum logic [1:0] {
    CODE_SHADOW_MATRIX = 2'd0,
    CODE_SHADOW_DIM    = 2'd1,
    CODE_SHADOW_BF     = 2'd2,
    CODE_SHADOW_MS     = 2'd3
  } code_shadow_sel_e;

  typedef struct packed {
    logic                  write;
    code_shadow_sel_e      sel;
    logic                  bf_thresh;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [APB_DATA_W-1:0] wdata;
  } code_shadow_req_t;

  // layer list for the min-sum decoder: two circulants per cycle slot
  typedef struct packed {
    logic               valid;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } layer_circ_t;

  typedef struct packed {
    layer_circ_t [1:0] circ;
    logic [ROW_W-1:0]  layer;
    logic              layer_first;
    logic              layer_last;
  } layer_slot_t;

  typedef struct packed {
    slot_t             slot;
    logic [CIRC_W-1:0] index;
  } code_layer_req_t;

  // tables in ugr_regs
  typedef struct packed {
    slot_t                  slot;
    logic [PTYPE_W-1:0]     ptype;
    logic [RETRY_ROW_W-1:0] row;
  } retry_rd_req_t;

  typedef logic [NUM_SLOTS-1:0][NUM_PTYPES-1:0][RETRY_COUNT_W-1:0] retry_rows_t;

  typedef struct packed {
    logic [SOFT_PAIRS_W-1:0]  pairs;
    logic [STROBE_STEP_W-1:0] step;
  } soft_cfg_t;

  typedef soft_cfg_t [NUM_SLOTS-1:0][NUM_PTYPES-1:0] soft_cfg_vec_t;

  typedef struct packed {
    logic [EST_GAIN_W-1:0] gain_ones;
    logic [EST_GAIN_W-1:0] gain_syn;
    logic [OFFSET_W-1:0]   limit;
  } est_cfg_t;

  typedef est_cfg_t [NUM_SLOTS-1:0][NUM_PTYPES-1:0] est_cfg_vec_t;

  typedef struct packed {
    logic                   valid;
    stripe_slot_t           slot;
    logic [PRIOR_SEL_W-1:0] prior;
  } assist_t;

  typedef struct packed {
    slot_t               slot;
    logic [PTYPE_W-1:0]  ptype;
    logic [BUCKET_W-1:0] bucket;
    assist_t             assist;
  } llr_rd_req_t;

  typedef logic [PRIORS-1:0][PRIOR_W-1:0] prior_row_t;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [NUM_REGIONS-1:0] llr_row_t;

  // channel control from ugr_regs, one bit per channel
  typedef struct packed {
    logic [NUM_CHANS-1:0] enable;
    logic [NUM_CHANS-1:0] quiesce;
    logic [NUM_CHANS-1:0] abort_jobs;
    logic [NUM_CHANS-1:0] flush;
  } chan_cmd_t;

  typedef struct packed {
    logic enabled;
    logic quiescing;
    logic aborting;
    logic idle;
  } chan_state_t;

  typedef chan_state_t [NUM_CHANS-1:0] chan_state_vec_t;

  // read-level history and estimator (ugr_track)
  typedef struct packed {
    tag_t               tag;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [PTYPE_W-1:0] ptype;
  } hist_lookup_t;

  typedef struct packed {
    tag_t     tag;
    logic     hit;
    offsets_t offsets;
  } hist_rsp_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [PTYPE_W-1:0] ptype;
    offsets_t           offsets;
  } hist_update_t;

  typedef struct packed {
    tag_t                    tag;
    logic                    first;
    offsets_t                offsets;
    logic [BIT_COUNT_W-1:0]  ones;
    logic [SYN_WEIGHT_W-1:0] syndrome_weight;
  } est_observe_t;

  typedef struct packed {
    tag_t               tag;
    slot_t              slot;
    logic [PTYPE_W-1:0] ptype;
  } est_req_t;

  typedef struct packed {
    tag_t     tag;
    offsets_t offsets;
  } est_rsp_t;

  // soft path (ugr_ms, soft slots)
  typedef struct packed {
    tag_t                   tag;
    chan_t                  chan;
    slot_t                  slot;
    age_t                   age;
    logic [SOFT_SLOT_W-1:0] soft_slot;
    logic [PTYPE_W-1:0]     ptype;
    logic [BUCKET_W-1:0]    bucket;
    logic                   drain_always;
    pair_stripe_t           stripe;
    assist_t                assist;
  } ms_req_t;

  typedef struct packed {
    tag_t                   tag;
    logic [SOFT_SLOT_W-1:0] soft_slot;
    logic [COL_W-1:0]       col;
    logic                   last;
  } soft_rd_req_t;

  typedef struct packed {
    tag_t                tag;
    logic [COL_W-1:0]    col;
    logic                last;
    line_t               hard;
    logic [2*LINE_W-1:0] diff;
  } soft_rd_rsp_t;

  typedef struct packed {
    tag_t                   tag;
    logic [SOFT_SLOT_W-1:0] soft_slot;
  } soft_claim_t;

  typedef llr_t [LIFT-1:0] llr_col_t;

  typedef struct packed {
    tag_t             tag;
    logic [COL_W-1:0] col;
    logic             last;
    llr_col_t         llr;
    line_t            hard;
  } soft_col_t;


  // stripe slots (ugr_xor)
  typedef enum logic [1:0] {
    STRIPE_FREE   = 2'd0,
    STRIPE_OPEN   = 2'd1,
    STRIPE_READY  = 2'd2,
    STRIPE_BROKEN = 2'd3
  } stripe_state_e;

  typedef struct packed {
    stripe_state_e             state;
    logic                      target;
    logic                      binding;
    logic [STRIPE_GEN_W-1:0]   generation;
    logic [STRIPE_COUNT_W-1:0] expected;
    logic [STRIPE_COUNT_W-1:0] accumulated;
    logic [STRIPE_COUNT_W-1:0] failed;
    logic [COL_W-1:0]          cols;
    logic [STRIPE_LIVE_W-1:0]  live;
  } stripe_status_t;

  typedef stripe_status_t [STRIPES-1:0] stripe_status_vec_t;

  typedef struct packed {
    tag_t                    tag;
    stripe_role_e            role;
    stripe_slot_t            slot;
    logic [STRIPE_DIE_W-1:0] die;
  } stripe_bind_t;

  typedef struct packed {
    stripe_slot_t              slot;
    logic [STRIPE_COUNT_W-1:0] expected;
  } stripe_open_t;

  typedef struct packed {
    tag_t tag;
    logic stripe_error;
  } stripe_check_t;

  typedef struct packed {
    tag_t tag;
    logic break_slot;
  } stripe_end_t;

  typedef struct packed {
    tag_t         tag;
    stripe_slot_t stripe;
    slot_t        slot;
    age_t         age;
  } rebuild_req_t;

  typedef struct packed {
    stripe_slot_t     slot;
    logic [COL_W-1:0] col;
  } xor_rd_req_t;

  // per-die statistics
  localparam int unsigned STAT_COUNTERS = UGR_STAT_COUNTERS;
  localparam int unsigned STAT_COUNTER_W = 5;
  localparam int unsigned STAT_W = UGR_STAT_COUNT_W;
  localparam int unsigned STAT_RD_LATENCY = 2;

  typedef struct packed {
    logic [DIE_W-1:0]       die;
    cpl_status_e            status;
    logic [BIT_COUNT_W-1:0] corrected_bits;
    logic [ITER_W-1:0]      iterations;
  } stat_event_t;

  typedef struct packed {
    logic                      clear;
    logic [DIE_W-1:0]          die;
    logic [STAT_COUNTER_W-1:0] counter;
  } stat_req_t;

  // online llr calibration (ugr_cal)
  typedef struct packed {
    logic                   enable;
    logic [CAL_K_W-1:0]     k;
    logic [CAL_AGE_W-1:0]   age;
    logic [CAL_SCALE_W-1:0] scale;
    logic [CAL_MIN_W-1:0]   min;
  } cal_cfg_t;

  typedef struct packed {
    logic                     valid;
    logic [SOFT_PAIRS_W-1:0]  pairs;
    logic [STROBE_STEP_W-1:0] step;
  } cal_record_t;

  typedef cal_record_t [NUM_PTYPES-1:0] cal_record_vec_t;

  typedef struct packed {
    logic                       busy;
    logic                       clear_busy;
    logic [CAL_ROW_COUNT_W-1:0] rows_written;
    logic [CAL_ROW_COUNT_W-1:0] rows_skipped;
    logic [NUM_PTYPES-1:0]      ptypes_skipped;
    logic [CAL_COUNT_W-1:0]     added;
    logic [CAL_COUNT_W-1:0]     dropped;
  } cal_status_t;

  typedef struct packed {
    logic [PTYPE_W-1:0]  ptype;
    logic [BUCKET_W-1:0] bucket;
    llr_row_t            row;
  } cal_llr_wr_t;

  typedef struct packed {
    logic [PTYPE_W-1:0]         ptype;
    logic [BUCKET_W-1:0]        bucket;
    logic [CAL_BIN_INDEX_W-1:0] bin;
  } cal_bin_rd_t;

  // the soft column as ugr_llr received it, passed on beside the llr column
  typedef soft_rd_rsp_t cal_col_t;

endpackage
