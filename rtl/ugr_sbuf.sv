module ugr_sbuf
  import ugr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic top_init_done,
    output logic sbuf_init_done,

    // sense ports
    input  logic        [NUM_CHANS-1:0]                   sense_tvalid,
    output logic        [NUM_CHANS-1:0]                   sense_tready,
    input  logic        [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata,
    input  read_id_t    [NUM_CHANS-1:0]                   sense_tid,
    input  sense_user_t [NUM_CHANS-1:0]                   sense_tuser,
    input  logic        [NUM_CHANS-1:0]                   sense_tlast,

    // reservation
    output logic          [SEG_COUNT_W-1:0] sbuf_intake_free_segs,
    input  logic                            intake_sbuf_reserve_valid,
    input  sbuf_reserve_t                   intake_sbuf_reserve,
    input  tag_vec_t                        intake_abort_vec,

    // reads issued, read ends, flush and release
    input  logic                       seq_sbuf_read_valid,
    input  sbuf_read_t                 seq_sbuf_read,
    input  logic       [NUM_CHANS-1:0] seq_sbuf_flush,
    output logic       [NUM_CHANS-1:0] sbuf_seq_read_end_valid,
    output read_end_t  [NUM_CHANS-1:0] sbuf_seq_read_end,
    output logic       [NUM_CHANS-1:0] sbuf_seq_flush_done,
    input  logic                       seq_sbuf_release_valid,
    input  tag_t                       seq_sbuf_release_tag,
    output tag_vec_t                   sbuf_seq_plane_ready,

    // hard plane reads for the ugr_bf load engine, returned through ugr_llr
    input  logic         bf_sbuf_rd_valid,
    input  sbuf_rd_req_t bf_sbuf_rd_req,
    output logic         sbuf_bf_rd_ready,
    output logic         sbuf_llr_rd_valid,
    output sbuf_rd_rsp_t sbuf_llr_rd_rsp,

    // soft slots
    output logic        [ SOFT_SLOTS-1:0] sbuf_seq_slot_free,
    input  logic                          seq_sbuf_slot_claim_valid,
    input  soft_claim_t                   seq_sbuf_slot_claim,
    input  logic                          ms_sbuf_slot_release_valid,
    input  logic        [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot,

    // soft column reads for the ugr_ms load, returned through ugr_llr
    input  logic         ms_sbuf_soft_rd_valid,
    output logic         sbuf_ms_soft_rd_ready,
    input  soft_rd_req_t ms_sbuf_soft_rd_req,
    output logic         sbuf_llr_soft_rsp_valid,
    output soft_rd_rsp_t sbuf_llr_soft_rsp,

    // error events
    output logic [NUM_CHANS-1:0] sbuf_regs_stale,
    output logic [NUM_CHANS-1:0] sbuf_regs_malformed
);

  localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W;
  localparam int unsigned BANK_W = $clog2(GEN_BANKS + SOFT_BANKS);
  localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH);

  // segments
  logic                                     segs_init_done;
  tag_t                                     drain_tag;
  logic                                     drain_busy;
  logic  [  NUM_CHANS-1:0]                  row_req;
  tag_t  [  NUM_CHANS-1:0]                  row_tag;
  logic  [  NUM_CHANS-1:0]                  row_gnt;
  logic  [      MAP_W-1:0]                  row_data;
  logic                                     map_rd_en;
  tag_t                                     map_rd_tag;
  logic  [      MAP_W-1:0]                  map_rd_data;
  logic                                     soft_map_rd_en;
  tag_t                                     soft_map_rd_tag;
  logic  [      MAP_W-1:0]                  soft_map_rd_data;
  logic                                     walk_start_valid;
  tag_t                                     walk_start_tag;

  // sense ports
  logic  [  NUM_CHANS-1:0]                  port_read_valid;
  logic  [  NUM_CHANS-1:0]                  line_req;
  logic  [  NUM_CHANS-1:0][     BANK_W-1:0] line_bank;
  logic  [  NUM_CHANS-1:0][ ROW_ADDR_W-1:0] line_row;
  tag_t  [  NUM_CHANS-1:0]                  line_tag;
  line_t [  NUM_CHANS-1:0]                  line_data;
  logic  [  NUM_CHANS-1:0]                  line_merge;
  logic  [  NUM_CHANS-1:0]                  line_first_strobe;
  logic  [  NUM_CHANS-1:0][SOFT_SLOT_W-1:0] line_soft_slot;
  logic  [  NUM_CHANS-1:0][      COL_W-1:0] line_col;
  logic  [  NUM_CHANS-1:0]                  lane_req;
  logic  [  NUM_CHANS-1:0]                  lane_gnt;
  logic  [  NUM_CHANS-1:0]                  port_drain_busy;

  // write lane
  logic  [     CHAN_W-1:0]                  lane_priority;
  logic                                     write_valid;
  chan_t                                    write_port;
  logic  [     BANK_W-1:0]                  write_bank;
  logic  [ ROW_ADDR_W-1:0]                  write_row;
  tag_t                                     write_tag;
  line_t                                    write_data;
  logic                                     write_merge;
  logic                                     write_first_strobe;
  logic  [SOFT_SLOT_W-1:0]                  write_soft_slot;
  logic  [      COL_W-1:0]                  write_col;

  // strobe merge
  logic                                     merge_valid;
  tag_t                                     merge_tag;
  logic  [SOFT_SLOT_W-1:0]                  merge_slot;
  logic  [      COL_W-1:0]                  merge_col;
  logic                                     merge_first_strobe;
  logic  [  GEN_BANKS-1:0]                  merge_bank_select;
  line_t                                    merge_line;
  line_t                                    merge_hard;
  logic  [   2*LINE_W-1:0]                  merge_old;
  logic  [   2*LINE_W-1:0]                  merge_diff;
  logic  [ SOFT_SLOTS-1:0]                  merge_rd_en;
  logic  [ SOFT_SLOTS-1:0]                  merge_wr_en;

  // general banks
  logic  [  GEN_BANKS-1:0]                  lane_bank_en;
  logic  [  GEN_BANKS-1:0]                  bank_write_en;
  logic  [  GEN_BANKS-1:0]                  rd_bank_en;
  logic  [ ROW_ADDR_W-1:0]                  rd_bank_row;
  line_t [  GEN_BANKS-1:0]                  bank_rdata;

  // soft banks
  line_t [ SOFT_BANKS-1:0]                  soft_rdata;

  // hard and soft reads sharing the general banks
  logic                                     hard_bank_want;
  logic  [     BANK_W-2:0]                  hard_bank_pair;
  logic                                     hard_bank_ready;
  logic                                     hard_bank_hold;
  logic                                     soft_bank_valid;
  logic  [     BANK_W-1:0]                  soft_bank_index;
  logic  [SOFT_SLOT_W-1:0]                  soft_bank_slot;
  logic                                     soft_bank_ready;
  logic                                     soft_bank_block;
  logic                                     bank_clash;
  logic                                     soft_first;
  logic  [  GEN_BANKS-1:0]                  soft_gen_rd_en;
  logic  [ ROW_ADDR_W-1:0]                  soft_gen_rd_row;
  logic  [ SOFT_SLOTS-1:0]                  soft_rd_en;
  logic  [      COL_W-1:0]                  soft_rd_col;

  // soft slot owners
  logic  [ SOFT_SLOTS-1:0]                  slot_free;
  tag_t  [ SOFT_SLOTS-1:0]                  slot_owner;

  assign sbuf_init_done = segs_init_done;

  ugr_sbuf_segs u_segs (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (segs_init_done),
      .free_segs       (sbuf_intake_free_segs),
      .reserve_valid   (intake_sbuf_reserve_valid),
      .reserve         (intake_sbuf_reserve),
      .release_valid   (seq_sbuf_release_valid),
      .release_tag     (seq_sbuf_release_tag),
      .drain_tag       (drain_tag),
      .drain_busy      (drain_busy),
      .row_req         (row_req),
      .row_tag         (row_tag),
      .row_gnt         (row_gnt),
      .row_data        (row_data),
      .map_rd_en       (map_rd_en),
      .map_rd_tag      (map_rd_tag),
      .map_rd_data     (map_rd_data),
      .soft_map_rd_en  (soft_map_rd_en),
      .soft_map_rd_tag (soft_map_rd_tag),
      .soft_map_rd_data(soft_map_rd_data),
      .walk_start_valid(walk_start_valid),
      .walk_start_tag  (walk_start_tag),
      .plane_ready     (sbuf_seq_plane_ready)
  );

  // sense ports
  for (genvar port = 0; port < NUM_CHANS; port++) begin : g_port
    assign port_read_valid[port] = seq_sbuf_read_valid && seq_sbuf_read.chan == CHAN_W'(port);

    ugr_sbuf_port u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .top_init_done    (top_init_done),
        .sense_tvalid     (sense_tvalid[port]),
        .sense_tready     (sense_tready[port]),
        .sense_tdata      (sense_tdata[port]),
        .sense_tid        (sense_tid[port]),
        .sense_tuser      (sense_tuser[port]),
        .sense_tlast      (sense_tlast[port]),
        .read_valid       (port_read_valid[port]),
        .read_id          (seq_sbuf_read.id),
        .read_strobes     (seq_sbuf_read.strobes),
        .read_cols        (seq_sbuf_read.cols),
        .read_to_soft     (seq_sbuf_read.to_soft),
        .read_soft_slot   (seq_sbuf_read.soft_slot),
        .flush            (seq_sbuf_flush[port]),
        .abort_vec        (intake_abort_vec),
        .row_req          (row_req[port]),
        .row_tag          (row_tag[port]),
        .row_gnt          (row_gnt[port]),
        .row_data         (row_data),
        .line_req         (line_req[port]),
        .line_bank        (line_bank[port]),
        .line_row         (line_row[port]),
        .line_tag         (line_tag[port]),
        .line_merge       (line_merge[port]),
        .line_first_strobe(line_first_strobe[port]),
        .line_soft_slot   (line_soft_slot[port]),
        .line_col         (line_col[port]),
        .lane_gnt         (lane_gnt[port]),
        .line_data        (line_data[port]),
        .drain_tag        (drain_tag),
        .drain_busy       (port_drain_busy[port]),
        .read_end_valid   (sbuf_seq_read_end_valid[port]),
        .read_end         (sbuf_seq_read_end[port]),
        .flush_done       (sbuf_seq_flush_done[port]),
        .stale            (sbuf_regs_stale[port]),
        .malformed        (sbuf_regs_malformed[port])
    );
  end

  assign drain_busy = port_drain_busy != '0 || (write_valid && write_tag == drain_tag) ||
      (merge_valid && merge_tag == drain_tag);

  // A merge reads its d word in the cycle after the grant and writes it back one cycle later,
  // so a slot that was granted a merge in the last cycle waits one cycle before the next.
  always_comb begin
    for (int port = 0; port < NUM_CHANS; port++) begin
      lane_req[port] = line_req[port] && !(line_merge[port] && write_valid && write_merge &&
          write_soft_slot == line_soft_slot[port]);
    end
  end

  // Sense input peaks at one line per cycle over the four ports, so a single write lane,
  // shared round-robin, keeps up and every bank takes its write data from the same bus.
  always_comb begin
    lane_gnt = '0;
    for (int step = NUM_CHANS - 1; step >= 0; step--) begin
      chan_t port;
      port = lane_priority + CHAN_W'(step);
      if (lane_req[port]) begin
        lane_gnt = '0;
        lane_gnt[port] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_priority <= '0;
    end else if (lane_gnt != '0) begin
      for (int port = 0; port < NUM_CHANS; port++) begin
        if (lane_gnt[port]) begin
          lane_priority <= CHAN_W'(port + 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid        <= 1'b0;
      write_port         <= '0;
      write_bank         <= '0;
      write_row          <= '0;
      write_tag          <= '0;
      write_merge        <= 1'b0;
      write_first_strobe <= 1'b0;
      write_soft_slot    <= '0;
      write_col          <= '0;
    end else if (lane_gnt != '0 || write_valid) begin
      write_valid <= lane_gnt != '0;
      for (int port = 0; port < NUM_CHANS; port++) begin
        if (lane_gnt[port]) begin
          write_port         <= CHAN_W'(port);
          write_bank         <= line_bank[port];
          write_row          <= line_row[port];
          write_tag          <= line_tag[port];
          write_merge        <= line_merge[port];
          write_first_strobe <= line_first_strobe[port];
          write_soft_slot    <= line_soft_slot[port];
          write_col          <= line_col[port];
        end
      end
    end
  end

  assign write_data = line_data[write_port];

  // strobe merge: the lane stage reads the h line and the d word, the merge stage writes d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid        <= 1'b0;
      merge_tag          <= '0;
      merge_slot         <= '0;
      merge_col          <= '0;
      merge_first_strobe <= 1'b0;
      merge_bank_select  <= '0;
    end else if ((write_valid && write_merge) || merge_valid) begin
      merge_valid        <= write_valid && write_merge;
      merge_tag          <= write_tag;
      merge_slot         <= write_soft_slot;
      merge_col          <= write_col;
      merge_first_strobe <= write_first_strobe;
      merge_bank_select  <= lane_bank_en;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && write_merge) begin
      merge_line <= write_data;
    end
  end

  always_comb begin
    merge_hard = '0;
    for (int bank = 0; bank < GEN_BANKS; bank++) begin
      merge_hard |= bank_rdata[bank] & {LINE_W{merge_bank_select[bank]}};
    end
    merge_old = {soft_rdata[2*merge_slot+1], soft_rdata[2*merge_slot]};
    for (int lane = 0; lane < LIFT; lane++) begin
      logic [1:0] old_diff;
      old_diff = merge_first_strobe ? 2'd0 : merge_old[2*lane+:2];
      merge_diff[2*lane+:2] = (old_diff == 2'd3) ? 2'd3 :
          old_diff + 2'(merge_line[lane] ^ merge_hard[lane]);
    end
  end

  // general banks: the lane first, then a hard or a soft read
  for (genvar bank = 0; bank < GEN_BANKS; bank++) begin : g_bank
    assign lane_bank_en[bank]  = write_valid && write_bank == BANK_W'(bank);
    assign bank_write_en[bank] = lane_bank_en[bank] && !write_merge;

    ugr_ram_sp #(
        .WIDTH(LINE_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (lane_bank_en[bank] || rd_bank_en[bank] || soft_gen_rd_en[bank]),
        .we   (bank_write_en[bank]),
        .addr (lane_bank_en[bank] ? write_row : (rd_bank_en[bank] ? rd_bank_row : soft_gen_rd_row)),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  // soft banks: slot s is the bank pair 2s (lanes 0 to 127) and 2s + 1, addressed by column
  for (genvar slot = 0; slot < SOFT_SLOTS; slot++) begin : g_slot
    assign merge_rd_en[slot] = write_valid && write_merge && write_soft_slot == SOFT_SLOT_W'(slot);
    assign merge_wr_en[slot] = merge_valid && merge_slot == SOFT_SLOT_W'(slot);

    for (genvar half = 0; half < 2; half++) begin : g_half
      ugr_ram_sp #(
          .WIDTH(LINE_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (merge_rd_en[slot] || merge_wr_en[slot] || soft_rd_en[slot]),
          .we   (merge_wr_en[slot]),
          .addr (merge_wr_en[slot] ? merge_col : (merge_rd_en[slot] ? write_col : soft_rd_col)),
          .wdata(merge_diff[half*LINE_W+:LINE_W]),
          .rdata(soft_rdata[2*slot+half])
      );
    end
  end

  // soft slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free  <= '1;
      slot_owner <= '0;
    end else if (seq_sbuf_slot_claim_valid || ms_sbuf_slot_release_valid || walk_start_valid) begin
      for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
        if (seq_sbuf_slot_claim_valid && seq_sbuf_slot_claim.soft_slot == SOFT_SLOT_W'(slot)) begin
          slot_free[slot]  <= 1'b0;
          slot_owner[slot] <= seq_sbuf_slot_claim.tag;
        end else if ((ms_sbuf_slot_release_valid &&
                      ms_sbuf_slot_release_slot == SOFT_SLOT_W'(slot)) ||
                     (walk_start_valid && slot_owner[slot] == walk_start_tag)) begin
          slot_free[slot] <= 1'b1;
        end
      end
    end
  end

  assign sbuf_seq_slot_free = slot_free;

  // hard plane reads
  ugr_sbuf_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .bf_sbuf_rd_valid (bf_sbuf_rd_valid),
      .bf_sbuf_rd_req   (bf_sbuf_rd_req),
      .sbuf_bf_rd_ready (sbuf_bf_rd_ready),
      .map_rd_en        (map_rd_en),
      .map_rd_tag       (map_rd_tag),
      .map_rd_data      (map_rd_data),
      .write_valid      (write_valid),
      .write_bank_pair  (write_bank[BANK_W-1:1]),
      .bank_hold        (hard_bank_hold),
      .bank_want        (hard_bank_want),
      .bank_want_pair   (hard_bank_pair),
      .bank_rd_en       (rd_bank_en),
      .bank_rd_row      (rd_bank_row),
      .bank_rd_data     (bank_rdata),
      .sbuf_llr_rd_valid(sbuf_llr_rd_valid),
      .sbuf_llr_rd_rsp  (sbuf_llr_rd_rsp)
  );

  // soft column reads
  ugr_sbuf_soft_rd u_soft_rd (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ms_sbuf_soft_rd_valid  (ms_sbuf_soft_rd_valid),
      .ms_sbuf_soft_rd_req    (ms_sbuf_soft_rd_req),
      .sbuf_ms_soft_rd_ready  (sbuf_ms_soft_rd_ready),
      .map_rd_en              (soft_map_rd_en),
      .map_rd_tag             (soft_map_rd_tag),
      .map_rd_data            (soft_map_rd_data),
      .bank_valid             (soft_bank_valid),
      .bank_index             (soft_bank_index),
      .bank_slot              (soft_bank_slot),
      .bank_block             (soft_bank_block),
      .gen_rd_en              (soft_gen_rd_en),
      .gen_rd_row             (soft_gen_rd_row),
      .soft_rd_en             (soft_rd_en),
      .soft_rd_col            (soft_rd_col),
      .gen_rd_data            (bank_rdata),
      .soft_rd_data           (soft_rdata),
      .sbuf_llr_soft_rsp_valid(sbuf_llr_soft_rsp_valid),
      .sbuf_llr_soft_rsp      (sbuf_llr_soft_rsp)
  );

  // The lane and the merges always win. When a hard pair and a soft column want the same bank
  // pair, the two take turns.
  assign hard_bank_ready = hard_bank_want && !(write_valid && write_bank[BANK_W-1:1] == hard_bank_pair);
  assign soft_bank_ready = soft_bank_valid &&
      !(write_valid && write_bank == soft_bank_index) &&
      !(merge_rd_en[soft_bank_slot] || merge_wr_en[soft_bank_slot]);
  assign bank_clash = hard_bank_ready && soft_bank_ready &&
      hard_bank_pair == soft_bank_index[BANK_W-1:1];
  assign hard_bank_hold = bank_clash && soft_first;
  assign soft_bank_block = !soft_bank_ready || (bank_clash && !soft_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_first <= 1'b0;
    end else if (bank_clash) begin
      soft_first <= !soft_first;
    end
  end

endmodule
