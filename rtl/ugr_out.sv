module ugr_out
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // output slots
    output logic      [OUT_SLOTS-1:0] out_verify_slot_free,
    input  logic                      verify_out_alloc_valid,
    input  out_slot_t                 verify_out_alloc_slot,
    input  logic                      verify_out_wr_valid,
    input  out_wr_t                   verify_out_wr,

    // completion commands
    input  logic                      seq_out_cmd_valid,
    input  out_cmd_t                  seq_out_cmd,
    output logic                      out_seq_cmd_ready,
    input  logic     [AXI_ADDR_W-1:0] regs_out_data_base,
    input  logic     [AXI_ADDR_W-1:0] regs_out_meta_base,

    // axi4 write manager
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [ AXI_LEN_W-1:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic [           3:0] axi_awqos,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,

    // completion ports
    output logic [NUM_CHANS-1:0] cpl_valid,
    input  logic [NUM_CHANS-1:0] cpl_ready,
    output cpl_t [NUM_CHANS-1:0] cpl_data,

    // live count, tag release and errors
    output logic     out_regs_live_dec_valid,
    output slot_t    out_regs_live_dec_slot,
    output logic     out_regs_xfer_error,
    output tag_vec_t out_intake_tag_free
);

  localparam int unsigned SLOT_PAIRS = (INFO_COLS + 1) / 2;
  localparam int unsigned SLOT_DEPTH = OUT_SLOTS * SLOT_PAIRS;
  localparam int unsigned SLOT_ADDR_W = $clog2(SLOT_DEPTH);
  localparam int unsigned JOBS = 8;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned DATA_BYTES = USER_COLS * AXI_STRB_W;
  localparam int unsigned BURST_BYTES = AXI_BURST_BEATS * AXI_STRB_W;
  localparam int unsigned DATA_BURSTS = DATA_BYTES / BURST_BYTES;
  localparam int unsigned BURSTS = DATA_BURSTS + 1;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned BEAT_W = $clog2(AXI_BURST_BEATS);
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned W_FIFO_DEPTH = 4;
  localparam int unsigned W_FIFO_COUNT_W = $clog2(W_FIFO_DEPTH + 1);
  localparam int unsigned CPL_FIFO_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam logic [2:0] AXI_SIZE_LINE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam int unsigned META_BURST = BURSTS - 1;
  localparam int unsigned META_COL = INFO_COLS - 1;
  localparam int unsigned META_ALIGN_W = $clog2(META_STRIDE);
  localparam int unsigned DATA_ALIGN_W = $clog2(DATA_STRIDE);

  // A data column is {burst, beat} and a job address is its tag shifted by the stride, so the
  // burst counts and the strides must be powers of two.
  if (DATA_BURSTS != 2 ** (BURST_W - 1) || AXI_BURST_BEATS != 2 ** BEAT_W) begin : g_bad_bursts
    $error(
        "ugr_out takes %0d bursts of %0d beats, both must be powers of two",
        DATA_BURSTS,
        AXI_BURST_BEATS
    );
  end

  if (DATA_BYTES != DATA_BURSTS * BURST_BYTES || DATA_BYTES > DATA_STRIDE) begin : g_bad_payload
    $error(
        "ugr_out cannot write a %0d-byte payload in whole bursts within a %0d-byte stride",
        DATA_BYTES,
        DATA_STRIDE
    );
  end

  if (DATA_STRIDE != 2 ** DATA_ALIGN_W || META_STRIDE != 2 ** META_ALIGN_W) begin : g_bad_stride
    $error("ugr_out needs power-of-two strides, got %0d and %0d", DATA_STRIDE, META_STRIDE);
  end

  typedef struct packed {
    tag_t      tag;
    chan_t     chan;
    slot_t     epoch_slot;
    logic      admitted;
    out_slot_t out_slot;
  } job_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } w_beat_t;

  // command acceptance
  logic           cmd_with_data;
  logic           cmd_no_data_take;
  logic           cmd_data_take;
  logic [JOB_W:0] job_count_q;
  logic           job_full;

  assign cmd_with_data     = seq_out_cmd.write_data;
  assign job_full          = job_count_q == (JOB_W + 1)'(JOBS);
  assign out_seq_cmd_ready = top_init_done & (cmd_with_data ? !job_full : 1'b1);
  assign cmd_no_data_take  = seq_out_cmd_valid & out_seq_cmd_ready & !cmd_with_data;
  assign cmd_data_take     = seq_out_cmd_valid & out_seq_cmd_ready & cmd_with_data;

  // write job queue
  job_entry_t [ JOBS-1:0] job_q;
  logic       [JOB_W-1:0] job_tail_q;
  logic       [JOB_W-1:0] aw_ptr_q;
  logic       [JOB_W-1:0] w_ptr_q;
  logic       [JOB_W-1:0] b_ptr_q;
  logic       [  JOB_W:0] aw_jobs_q;

  logic                   job_tail_en;
  assign job_tail_en = cmd_data_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_tail_q <= '0;
    else if (job_tail_en) job_tail_q <= job_tail_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (job_tail_en) begin
      job_q[job_tail_q] <= '{
          tag: seq_out_cmd.cpl.tag,
          chan: seq_out_cmd.chan,
          epoch_slot: seq_out_cmd.epoch_slot,
          admitted: seq_out_cmd.admitted,
          out_slot: seq_out_cmd.out_slot
      };
    end
  end

  // address channel
  logic [      BURST_W-1:0] aw_burst_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic                     aw_pending;
  logic                     aw_load;
  logic                     aw_fire;
  logic                     aw_job_last;
  logic [   AXI_ADDR_W-1:0] aw_next_addr;
  logic                     aw_next_meta;
  tag_t                     aw_tag;

  assign aw_tag       = job_q[aw_ptr_q].tag;
  assign aw_pending   = aw_jobs_q != '0;
  assign aw_fire      = axi_awvalid & axi_awready;
  assign aw_next_meta = aw_burst_q == BURST_W'(META_BURST);
  assign aw_job_last  = aw_next_meta;

  always_comb begin
    if (aw_next_meta) begin
      aw_next_addr = {regs_out_meta_base[AXI_ADDR_W-1:META_ALIGN_W], META_ALIGN_W'(0)} +
          (AXI_ADDR_W'(aw_tag) << META_ALIGN_W);
    end else begin
      aw_next_addr = {regs_out_data_base[AXI_ADDR_W-1:DATA_ALIGN_W], DATA_ALIGN_W'(0)} +
          (AXI_ADDR_W'(aw_tag) << DATA_ALIGN_W) +
          (AXI_ADDR_W'(aw_burst_q) << $clog2(AXI_BURST_BEATS * AXI_STRB_W));
    end
  end

  // An address is counted as outstanding when it is loaded into the AW register, not at its
  // handshake, so the limit also covers the one waiting for awready.
  assign aw_load = aw_pending & (!axi_awvalid | axi_awready)
      & (outstanding_q < OUTSTANDING_W'(AXI_OUTSTANDING));

  logic axi_awvalid_en;
  assign axi_awvalid_en = aw_load | aw_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid <= 1'b0;
      axi_awaddr  <= '0;
      axi_awlen   <= '0;
    end else if (axi_awvalid_en) begin
      axi_awvalid <= aw_load;
      axi_awaddr  <= aw_next_addr;
      axi_awlen   <= aw_next_meta ? '0 : AXI_LEN_W'(AXI_BURST_BEATS - 1);
    end
  end

  logic aw_burst_en;
  assign aw_burst_en = aw_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_burst_q <= '0;
      aw_ptr_q   <= '0;
    end else if (aw_burst_en) begin
      aw_burst_q <= aw_job_last ? '0 : aw_burst_q + 1'b1;
      aw_ptr_q   <= aw_job_last ? aw_ptr_q + 1'b1 : aw_ptr_q;
    end
  end

  assign axi_awid    = '0;
  assign axi_awsize  = AXI_SIZE_LINE;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_awlock  = 1'b0;
  assign axi_awcache = AXI_CACHE_NORMAL;
  assign axi_awprot  = '0;
  assign axi_awqos   = '0;

  // jobs until their metadata address, bursts until read
  logic                   b_fire;
  logic                   b_expected;
  logic                   b_job_done;
  logic [    BURST_W-1:0] b_burst_q;
  logic [OUTSTANDING_W:0] w_bursts_q;
  logic                   w_burst_start;
  logic                   w_read;
  logic                   w_read_last_beat;
  logic                   w_read_job_last;

  logic                   aw_jobs_en;
  assign aw_jobs_en = job_tail_en | (aw_burst_en & aw_job_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_jobs_q <= '0;
    else if (aw_jobs_en)
      aw_jobs_q <= aw_jobs_q + (JOB_W + 1)'(job_tail_en) - (JOB_W + 1)'(aw_burst_en & aw_job_last);
  end

  logic outstanding_en;
  assign outstanding_en = aw_load | (b_fire & b_expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else if (outstanding_en)
      outstanding_q <= outstanding_q + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(b_fire & b_expected);
  end

  logic w_bursts_en;
  assign w_bursts_en = aw_fire | (w_read & w_read_last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_bursts_q <= '0;
    else if (w_bursts_en)
      w_bursts_q <= w_bursts_q + (OUTSTANDING_W + 1)'(aw_fire)
          - (OUTSTANDING_W + 1)'(w_read & w_read_last_beat);
  end

  // slot reads for the w channel
  logic      [       BURST_W-1:0] w_burst_q;
  logic      [        BEAT_W-1:0] w_beat_q;
  logic      [         COL_W-1:0] w_col;
  out_slot_t                      w_slot;
  logic                           w_read_q;
  logic                           w_read_last_q;
  logic                           w_read_bank_q;
  logic                           w_fire;
  logic                           w_fifo_push;
  w_beat_t                        w_fifo_push_beat;
  logic                           w_fifo_head_valid;
  w_beat_t                        w_fifo_head;
  logic      [W_FIFO_COUNT_W-1:0] w_fifo_count;
  logic      [W_FIFO_COUNT_W-1:0] w_fifo_used;

  assign w_slot = job_q[w_ptr_q].out_slot;
  assign w_read_job_last = w_burst_q == BURST_W'(META_BURST);
  assign w_read_last_beat = w_read_job_last | (w_beat_q == BEAT_W'(AXI_BURST_BEATS - 1));
  assign w_col = w_read_job_last ? COL_W'(META_COL) : COL_W'({w_burst_q[BURST_W-2:0], w_beat_q});
  assign w_burst_start = w_bursts_q != '0;

  // A read lands in the fifo one cycle later, so the read in flight counts as used.
  assign w_fifo_used = w_fifo_count + W_FIFO_COUNT_W'(w_read_q);
  assign w_read = w_burst_start & (w_fifo_used < W_FIFO_COUNT_W'(W_FIFO_DEPTH - 1));
  assign w_fire = axi_wvalid & axi_wready;
  assign w_fifo_push = w_read_q;

  logic w_pos_en;
  assign w_pos_en = w_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_burst_q <= '0;
      w_beat_q  <= '0;
      w_ptr_q   <= '0;
    end else if (w_pos_en) begin
      w_beat_q  <= w_read_last_beat ? '0 : w_beat_q + 1'b1;
      w_burst_q <= !w_read_last_beat ? w_burst_q : (w_read_job_last ? '0 : w_burst_q + 1'b1);
      w_ptr_q   <= (w_read_last_beat & w_read_job_last) ? w_ptr_q + 1'b1 : w_ptr_q;
    end
  end

  logic w_read_pipe_en;
  assign w_read_pipe_en = w_read | w_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_read_q      <= 1'b0;
      w_read_last_q <= 1'b0;
      w_read_bank_q <= 1'b0;
    end else if (w_read_pipe_en) begin
      w_read_q      <= w_read;
      w_read_last_q <= w_read_last_beat;
      w_read_bank_q <= w_col[0];
    end
  end

  // Even and odd columns sit in separate rams so that ugr_verify writes a pair in one cycle.
  logic  [SLOT_ADDR_W-1:0] slot_wr_addr;
  logic  [SLOT_ADDR_W-1:0] slot_rd_addr;
  line_t                   slot_rd_even;
  line_t                   slot_rd_odd;

  function automatic logic [SLOT_ADDR_W-1:0] slot_addr(out_slot_t slot, pair_t pair);
    return SLOT_ADDR_W'(slot) * SLOT_ADDR_W'(SLOT_PAIRS) + SLOT_ADDR_W'(pair);
  endfunction

  assign slot_wr_addr = slot_addr(verify_out_wr.slot, verify_out_wr.pair);
  assign slot_rd_addr = slot_addr(w_slot, pair_t'(w_col >> 1));

  ugr_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(SLOT_DEPTH)
  ) u_slot_even (
      .clk    (clk),
      .rd_en  (w_read & !w_col[0]),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_even),
      .wr_en  (verify_out_wr_valid & verify_out_wr.cols_valid[0]),
      .wr_addr(slot_wr_addr),
      .wr_data(verify_out_wr.data[0])
  );

  ugr_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(SLOT_DEPTH)
  ) u_slot_odd (
      .clk    (clk),
      .rd_en  (w_read & w_col[0]),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_odd),
      .wr_en  (verify_out_wr_valid & verify_out_wr.cols_valid[1]),
      .wr_addr(slot_wr_addr),
      .wr_data(verify_out_wr.data[1])
  );

  // w fifo
  assign w_fifo_push_beat = '{
          data: w_read_bank_q ? slot_rd_odd : slot_rd_even,
          last: w_read_last_q
      };

  ugr_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (w_fifo_push),
      .push_data (w_fifo_push_beat),
      .head_valid(w_fifo_head_valid),
      .head_data (w_fifo_head),
      .pop       (w_fire),
      .count     (w_fifo_count)
  );

  assign axi_wvalid = w_fifo_head_valid;
  assign axi_wdata  = w_fifo_head.data;
  assign axi_wlast  = w_fifo_head.last;
  assign axi_wstrb  = '1;

  // slot claim and release
  logic [OUT_SLOTS-1:0] slot_free_q;
  logic [OUT_SLOTS-1:0] slot_claim;
  logic [OUT_SLOTS-1:0] slot_release;

  always_comb begin
    slot_claim   = '0;
    slot_release = '0;
    if (verify_out_alloc_valid) slot_claim[verify_out_alloc_slot] = 1'b1;
    if (w_read & w_read_job_last) slot_release[w_slot] = 1'b1;
    if (cmd_no_data_take & seq_out_cmd.slot_valid) slot_release[seq_out_cmd.out_slot] = 1'b1;
  end

  logic slot_free_en;
  assign slot_free_en = |{slot_claim, slot_release};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_free_q <= '1;
    else if (slot_free_en) slot_free_q <= (slot_free_q & ~slot_claim) | slot_release;
  end

  assign out_verify_slot_free = slot_free_q;

  // write responses, in address order on the one id
  tag_t  b_tag;
  chan_t b_chan;
  logic  b_admitted;
  slot_t b_epoch_slot;
  logic  b_error;

  assign b_tag        = job_q[b_ptr_q].tag;
  assign b_chan       = job_q[b_ptr_q].chan;
  assign b_admitted   = job_q[b_ptr_q].admitted;
  assign b_epoch_slot = job_q[b_ptr_q].epoch_slot;
  assign b_expected   = outstanding_q != '0;
  // The response channel waits in the cycle of a command without data, so that at most one
  // completion is queued per cycle.
  assign axi_bready   = top_init_done & !(seq_out_cmd_valid & !cmd_with_data);
  assign b_fire       = axi_bvalid & axi_bready;
  assign b_error      = axi_bresp != AXI_RESP_OKAY;
  assign b_job_done   = b_fire & b_expected & (b_burst_q == BURST_W'(META_BURST));

  // A response with nothing outstanding is taken and dropped.
  logic b_burst_en;
  assign b_burst_en = b_fire & b_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_burst_q <= '0;
      b_ptr_q   <= '0;
    end else if (b_burst_en) begin
      b_burst_q <= b_job_done ? '0 : b_burst_q + 1'b1;
      b_ptr_q   <= b_job_done ? b_ptr_q + 1'b1 : b_ptr_q;
    end
  end

  logic job_count_en;
  assign job_count_en = job_tail_en | b_job_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_count_q <= '0;
    else if (job_count_en)
      job_count_q <= job_count_q + (JOB_W + 1)'(job_tail_en) - (JOB_W + 1)'(b_job_done);
  end

  assign out_regs_xfer_error = b_burst_en & b_error;

  // transfer errors per tag
  tag_vec_t xfer_error_q;
  tag_vec_t xfer_error_set;
  tag_vec_t xfer_error_clear;

  always_comb begin
    xfer_error_set   = '0;
    xfer_error_clear = '0;
    if (b_burst_en & b_error) xfer_error_set[b_tag] = 1'b1;
    if (seq_out_cmd_valid & out_seq_cmd_ready) xfer_error_clear[seq_out_cmd.cpl.tag] = 1'b1;
  end

  logic xfer_error_en;
  assign xfer_error_en = |{xfer_error_set, xfer_error_clear};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xfer_error_q <= '0;
    else if (xfer_error_en) xfer_error_q <= (xfer_error_q & ~xfer_error_clear) | xfer_error_set;
  end

  // completion queueing, never a job and a command in one cycle
  logic  queue_valid;
  tag_t  queue_tag;
  chan_t queue_chan;
  logic  queue_admitted;
  slot_t queue_slot;

  always_comb begin
    queue_valid    = b_job_done | cmd_no_data_take;
    queue_tag      = b_tag;
    queue_chan     = b_chan;
    queue_admitted = b_admitted;
    queue_slot     = b_epoch_slot;
    if (cmd_no_data_take) begin
      queue_tag      = seq_out_cmd.cpl.tag;
      queue_chan     = seq_out_cmd.chan;
      queue_admitted = seq_out_cmd.admitted;
      queue_slot     = seq_out_cmd.epoch_slot;
    end
  end

  assign out_regs_live_dec_valid = queue_valid & queue_admitted;
  assign out_regs_live_dec_slot  = queue_slot;

  // completion records by tag
  tag_t record_rd_tag;
  logic record_rd_en;
  cpl_t record_rd_data;
  tag_t record_rd_tag_q;

  ugr_ram_1r1w #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(NUM_TAGS)
  ) u_records (
      .clk    (clk),
      .rd_en  (record_rd_en),
      .rd_addr(record_rd_tag),
      .rd_data(record_rd_data),
      .wr_en  (seq_out_cmd_valid & out_seq_cmd_ready),
      .wr_addr(seq_out_cmd.cpl.tag),
      .wr_data(seq_out_cmd.cpl)
  );

  logic [NUM_CHANS-1:0]                       cpl_fifo_push;
  logic [NUM_CHANS-1:0]                       cpl_fifo_pop;
  logic [NUM_CHANS-1:0]                       cpl_fifo_head_valid;
  tag_t [NUM_CHANS-1:0]                       cpl_fifo_head;
  logic [NUM_CHANS-1:0][CPL_FIFO_COUNT_W-1:0] cpl_fifo_count;
  logic [NUM_CHANS-1:0]                       cpl_load_q;
  logic [NUM_CHANS-1:0]                       cpl_want;
  logic [NUM_CHANS-1:0]                       cpl_grant;
  logic [   CHAN_W-1:0]                       cpl_rr_q;
  logic [NUM_CHANS-1:0]                       cpl_fire;
  cpl_t                                       cpl_next;

  assign cpl_fire = cpl_valid & cpl_ready;

  always_comb begin
    cpl_fifo_push = '0;
    if (queue_valid) cpl_fifo_push[queue_chan] = 1'b1;
  end

  always_comb begin
    cpl_next = record_rd_data;
    cpl_next.flags.xfer_error = record_rd_data.flags.xfer_error | xfer_error_q[record_rd_tag_q];
  end

  // Every tag can wait in one channel's queue, so each queue holds all of them.
  for (genvar ch = 0; ch < NUM_CHANS; ch++) begin : g_chan
    logic cpl_out_en;

    ugr_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(NUM_TAGS)
    ) u_cpl_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push      (cpl_fifo_push[ch]),
        .push_data (queue_tag),
        .head_valid(cpl_fifo_head_valid[ch]),
        .head_data (cpl_fifo_head[ch]),
        .pop       (cpl_fifo_pop[ch]),
        .count     (cpl_fifo_count[ch])
    );

    // next record once the output register frees
    assign cpl_want[ch] = cpl_fifo_head_valid[ch] & !cpl_load_q[ch] & (!cpl_valid[ch] | cpl_ready[ch]);

    assign cpl_out_en = cpl_load_q[ch] | cpl_fire[ch];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpl_valid[ch] <= 1'b0;
        cpl_data[ch]  <= '0;
      end else if (cpl_out_en) begin
        cpl_valid[ch] <= cpl_load_q[ch];
        cpl_data[ch]  <= cpl_load_q[ch] ? cpl_next : cpl_data[ch];
      end
    end
  end

  // the queues are read by their head flag alone
  logic unused_cpl_fifo_count;
  assign unused_cpl_fifo_count = ^cpl_fifo_count;

  // record read, round-robin over the channels
  always_comb begin
    cpl_grant = '0;
    for (int unsigned step = 0; step < NUM_CHANS; step++) begin
      chan_t ch;
      ch = cpl_rr_q + CHAN_W'(step);
      if (cpl_grant == '0 && cpl_want[ch]) cpl_grant[ch] = 1'b1;
    end
  end

  assign cpl_fifo_pop = cpl_grant;
  assign record_rd_en = |cpl_grant;

  always_comb begin
    record_rd_tag = '0;
    for (int unsigned ch = 0; ch < NUM_CHANS; ch++) begin
      if (cpl_grant[ch]) record_rd_tag = cpl_fifo_head[ch];
    end
  end

  logic cpl_rr_en;
  assign cpl_rr_en = record_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_rr_q        <= '0;
      cpl_load_q      <= '0;
      record_rd_tag_q <= '0;
    end else if (cpl_rr_en | (cpl_load_q != '0)) begin
      cpl_rr_q        <= cpl_rr_en ? cpl_rr_q + 1'b1 : cpl_rr_q;
      cpl_load_q      <= cpl_grant;
      record_rd_tag_q <= record_rd_tag;
    end
  end

  // tag release at the handshake
  always_comb begin
    out_intake_tag_free = '0;
    for (int unsigned ch = 0; ch < NUM_CHANS; ch++) begin
      if (cpl_fire[ch]) out_intake_tag_free[cpl_data[ch].tag] = 1'b1;
    end
  end

endmodule
