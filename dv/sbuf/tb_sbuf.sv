`timescale 1ns / 1ps

module tb_sbuf;
  import ugr_pkg::*;

  localparam int COLS = 149;
  localparam int SEGS = (COLS + SEG_LINES - 1) / SEG_LINES;
  localparam int BEATS = COLS * BEATS_PER_LINE;
  localparam int PAIRS = (COLS + 1) / 2;
  localparam int RATED_PCT = 67;
  localparam int ERASED_THRESH = 256;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int READ_TIME = 600;

  typedef enum int {
    DATA_RANDOM,
    DATA_ONES
  } data_kind_e;

  typedef struct {
    read_id_t    id;
    sense_kind_e kind;
    int          strobe;
    int          beats;
    int          serial;
    data_kind_e  data;
    int          abort_at;
    int          flush_at;
    bit          release_at_flush;
  } packet_t;

  typedef struct {
    int         tag;
    int         pair;
    logic [1:0] cols_valid;
  } rd_expect_t;

  typedef struct {
    int          tag;
    int          slot;
    int          col;
    llr_rd_req_t table_req;
  } soft_expect_t;

  typedef struct {
    read_end_t read_end;
    longint    cycle;
  } end_seen_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic top_init_done;

  // sense ports
  logic [NUM_CHANS-1:0] sense_tvalid = '0;
  logic [NUM_CHANS-1:0] sense_tready;
  logic [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata = '0;
  read_id_t [NUM_CHANS-1:0] sense_tid = '0;
  sense_user_t [NUM_CHANS-1:0] sense_tuser = '0;
  logic [NUM_CHANS-1:0] sense_tlast = '0;

  // control
  logic [SEG_COUNT_W-1:0] free_segs;
  logic reserve_valid = 1'b0;
  sbuf_reserve_t reserve = '0;
  tag_vec_t abort_vec = '0;
  logic read_valid = 1'b0;
  sbuf_read_t read = '0;
  logic [NUM_CHANS-1:0] flush = '0;
  logic [NUM_CHANS-1:0] read_end_valid;
  read_end_t [NUM_CHANS-1:0] read_end;
  logic [NUM_CHANS-1:0] flush_done;
  logic release_valid = 1'b0;
  tag_t release_tag = '0;
  logic rd_valid = 1'b0;
  sbuf_rd_req_t rd_req = '0;
  logic rd_ready;
  logic rsp_valid;
  sbuf_rd_rsp_t rsp;
  logic [NUM_CHANS-1:0] stale;
  logic [NUM_CHANS-1:0] malformed;
  tag_vec_t plane_ready;
  logic sbuf_init_done;
  logic pair_valid;
  hard_pair_t pair;
  logic count_valid;
  hard_count_t count;

  // soft slots, soft reads and the llr table
  logic [SOFT_SLOTS-1:0] slot_free;
  logic claim_valid = 1'b0;
  soft_claim_t claim = '0;
  logic slot_release_valid = 1'b0;
  logic [SOFT_SLOT_W-1:0] slot_release_slot = '0;
  logic soft_rd_valid = 1'b0;
  soft_rd_req_t soft_rd_req = '0;
  logic soft_rd_ready;
  logic soft_rsp_valid;
  soft_rd_rsp_t soft_rsp;
  logic table_valid = 1'b0;
  llr_rd_req_t table_req = '0;
  logic regs_table_valid;
  llr_rd_req_t regs_table_req;
  llr_row_t regs_table_row = '0;
  logic [PRIOR_W-1:0] regs_prior = '0;
  logic col_valid;
  soft_col_t col_out;
  logic cal_col_valid;
  cal_col_t cal_col_out;
  logic xor_rd_valid;
  xor_rd_req_t xor_rd;
  line_t xor_rd_data = '0;

  // testbench state
  logic rd_accepted;
  bit in_reset_seen = 1'b0;
  bit landing = 1'b0;
  packet_t port_queue[NUM_CHANS][$];
  int port_rate[NUM_CHANS];
  logic [NUM_CHANS-1:0] taken;
  logic [LINE_W-1:0] model_plane[NUM_TAGS][COLS];
  bit model_known[NUM_TAGS];
  int model_ones[NUM_TAGS];
  int tag_gen[NUM_TAGS];
  int serial = 1;
  end_seen_t end_queue[NUM_CHANS][$];
  int stale_count[NUM_CHANS];
  int malformed_count[NUM_CHANS];
  int flush_done_count[NUM_CHANS];
  longint stall_cycles[NUM_CHANS];
  longint valid_cycles[NUM_CHANS];
  rd_expect_t rd_expect[$];
  int count_expect[$];
  int errors = 0;
  int checks = 0;
  int expected_free;
  bit rsv_live[NUM_TAGS];
  bit ready_seen[NUM_TAGS];
  longint reserved_at[NUM_TAGS];
  longint ready_delay_min = 0;
  longint ready_delay_max = 0;
  longint cycle = 0;

  // soft path state
  logic soft_rd_accepted;
  logic [2*LINE_W-1:0] model_diff[SOFT_SLOTS][COLS];
  llr_row_t llr_table[NUM_SLOTS][NUM_PTYPES][NUM_BUCKETS];
  logic table_rd_valid_d1 = 1'b0;
  llr_rd_req_t table_rd_req_d1 = '0;
  logic [PRIOR_W-1:0] prior_table[NUM_SLOTS][NUM_PTYPES][PRIORS];
  line_t accumulator[STRIPES][COLS];
  line_t xor_due_data[$];
  longint xor_due_cycle[$];
  int xor_reads = 0;
  int assisted_cols = 0;
  int cal_cols = 0;
  int saturated_lanes = 0;
  soft_expect_t soft_expect[$];
  soft_expect_t col_expect[$];
  longint last_col_cycle = 0;
  bit walked[NUM_TAGS];
  bit read_ended[NUM_TAGS];
  int late_writes = 0;

  // end beats and abort edges
  longint end_beat_cycle[NUM_CHANS];
  logic [NUM_CHANS-1:0] end_beat_abort;
  longint abort_rise_cycle[NUM_TAGS];
  tag_vec_t abort_seen = '0;

  always #1 clk = ~clk;

  assign top_init_done = sbuf_init_done;

  ugr_sbuf u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .top_init_done             (top_init_done),
      .sbuf_init_done            (sbuf_init_done),
      .sense_tvalid              (sense_tvalid),
      .sense_tready              (sense_tready),
      .sense_tdata               (sense_tdata),
      .sense_tid                 (sense_tid),
      .sense_tuser               (sense_tuser),
      .sense_tlast               (sense_tlast),
      .sbuf_intake_free_segs     (free_segs),
      .intake_sbuf_reserve_valid (reserve_valid),
      .intake_sbuf_reserve       (reserve),
      .intake_abort_vec          (abort_vec),
      .seq_sbuf_read_valid       (read_valid),
      .seq_sbuf_read             (read),
      .seq_sbuf_flush            (flush),
      .sbuf_seq_read_end_valid   (read_end_valid),
      .sbuf_seq_read_end         (read_end),
      .sbuf_seq_flush_done       (flush_done),
      .seq_sbuf_release_valid    (release_valid),
      .seq_sbuf_release_tag      (release_tag),
      .sbuf_seq_plane_ready      (plane_ready),
      .bf_sbuf_rd_valid          (rd_valid),
      .bf_sbuf_rd_req            (rd_req),
      .sbuf_bf_rd_ready          (rd_ready),
      .sbuf_llr_rd_valid         (rsp_valid),
      .sbuf_llr_rd_rsp           (rsp),
      .sbuf_seq_slot_free        (slot_free),
      .seq_sbuf_slot_claim_valid (claim_valid),
      .seq_sbuf_slot_claim       (claim),
      .ms_sbuf_slot_release_valid(slot_release_valid),
      .ms_sbuf_slot_release_slot (slot_release_slot),
      .ms_sbuf_soft_rd_valid     (soft_rd_valid),
      .sbuf_ms_soft_rd_ready     (soft_rd_ready),
      .ms_sbuf_soft_rd_req       (soft_rd_req),
      .sbuf_llr_soft_rsp_valid   (soft_rsp_valid),
      .sbuf_llr_soft_rsp         (soft_rsp),
      .sbuf_regs_stale           (stale),
      .sbuf_regs_malformed       (malformed)
  );

  ugr_llr u_llr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sbuf_llr_rd_valid      (rsp_valid),
      .sbuf_llr_rd_rsp        (rsp),
      .regs_llr_erased_thresh (BIT_COUNT_W'(ERASED_THRESH)),
      .llr_bf_pair_valid      (pair_valid),
      .llr_bf_pair            (pair),
      .llr_bf_count_valid     (count_valid),
      .llr_bf_count           (count),
      .ms_llr_table_valid     (table_valid),
      .ms_llr_table_req       (table_req),
      .llr_regs_table_valid   (regs_table_valid),
      .llr_regs_table_req     (regs_table_req),
      .regs_llr_table_row     (regs_table_row),
      .regs_llr_prior         (regs_prior),
      .sbuf_llr_soft_rsp_valid(soft_rsp_valid),
      .sbuf_llr_soft_rsp      (soft_rsp),
      .llr_ms_col_valid       (col_valid),
      .llr_ms_col             (col_out),
      .llr_cal_col_valid      (cal_col_valid),
      .llr_cal_col            (cal_col_out),
      .llr_xor_rd_valid       (xor_rd_valid),
      .llr_xor_rd             (xor_rd),
      .xor_llr_rd_data        (xor_rd_data)
  );

  // llr table of ugr_regs: the row follows the request by LLR_RD_LATENCY cycles and is held
  always @(posedge clk) begin
    table_rd_valid_d1 <= regs_table_valid;
    table_rd_req_d1   <= regs_table_req;
    if (table_rd_valid_d1) begin
      regs_table_row <= llr_table[table_rd_req_d1.slot][table_rd_req_d1.ptype][table_rd_req_d1.bucket];
      regs_prior <= prior_table[table_rd_req_d1.slot][table_rd_req_d1.ptype][table_rd_req_d1.assist.prior];
    end
  end

  // Stripe accumulator of ugr_xor: a column read returns exactly XOR_RD_LATENCY cycles later, and
  // every other cycle carries random data.
  always @(posedge clk) begin
    if (xor_rd_valid && rst_n && in_reset_seen) begin
      xor_due_data.push_back(accumulator[xor_rd.slot][xor_rd.col]);
      xor_due_cycle.push_back(cycle + longint'(XOR_RD_LATENCY));
      xor_reads++;
    end
  end

  always @(negedge clk) begin
    if (xor_due_cycle.size() != 0 && xor_due_cycle[0] == cycle) begin
      xor_rd_data = xor_due_data.pop_front();
      void'(xor_due_cycle.pop_front());
    end else begin
      xor_rd_data = {8{$urandom()}};
    end
  end

  // llr of a parity-assisted lane: +A for an accumulator 0, -A for a 1, within -16 to 15
  function automatic llr_t assisted_llr(llr_t llr, logic parity_bit, logic [PRIOR_W-1:0] prior);
    int sum = int'(llr) + (parity_bit ? -int'(prior) : int'(prior));
    if (sum > 15) return llr_t'(15);
    if (sum < -16) return llr_t'(-16);
    return llr_t'(sum);
  endfunction

  // sense data, independent of the design
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [63:0] beat_word(packet_t packet, int beat);
    if (packet.data == DATA_ONES) begin
      return '1;
    end
    return mix64({packet.serial[31:0], beat[31:0]});
  endfunction

  function automatic logic [LINE_W-1:0] line_word(packet_t packet, int col);
    logic [LINE_W-1:0] line;
    for (int part = 0; part < BEATS_PER_LINE; part++) begin
      line[part*SENSE_DATA_W+:SENSE_DATA_W] = beat_word(packet, col * BEATS_PER_LINE + part);
    end
    return line;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if ($test$plusargs("stop_on_error")) begin
      $display("FAIL stopped at the first error");
      $finish;
    end
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // monitors
  always @(posedge clk) begin
    rd_accepted <= rd_valid && rd_ready;
    cycle <= cycle + 1;
    taken <= sense_tvalid & sense_tready;
    for (int port = 0; port < NUM_CHANS && in_reset_seen; port++) begin
      if (read_end_valid[port]) begin
        end_queue[port].push_back('{read_end: read_end[port], cycle: cycle});
      end
      if (sense_tvalid[port] && sense_tready[port] && sense_tlast[port]) begin
        end_beat_cycle[port] = cycle;
        end_beat_abort[port] = abort_vec[sense_tid[port].tag];
      end
      if (stale[port]) begin
        stale_count[port]++;
      end
      if (malformed[port]) begin
        malformed_count[port]++;
      end
      if (flush_done[port]) begin
        flush_done_count[port]++;
      end
      if (sense_tvalid[port]) begin
        valid_cycles[port]++;
        if (!sense_tready[port]) begin
          stall_cycles[port]++;
        end
      end
      if (!rst_n || !top_init_done) begin
        if (sense_tready[port]) begin
          fail($sformatf("port %0d ready before initialization", port));
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (abort_vec[tag] && !abort_seen[tag]) begin
        abort_rise_cycle[tag] = cycle;
      end
    end
    abort_seen = abort_vec;
  end

  // plane ready against the reservations: low at a reservation and after a release, and
  // never falling before the release
  always @(posedge clk) begin
    if (rst_n && in_reset_seen) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (plane_ready[tag] && !rsv_live[tag]) begin
          fail($sformatf("plane of tag %0d ready without a reservation", tag));
        end
        if (!plane_ready[tag] && ready_seen[tag]) begin
          fail($sformatf("plane of tag %0d no longer ready before its release", tag));
        end
        if (plane_ready[tag] && rsv_live[tag] && !ready_seen[tag]) begin
          automatic longint delay = cycle - reserved_at[tag];
          if (ready_delay_min == 0 || delay < ready_delay_min) ready_delay_min = delay;
          if (delay > ready_delay_max) ready_delay_max = delay;
        end
        ready_seen[tag] <= plane_ready[tag] && rsv_live[tag];
      end
      if (reserve_valid) begin
        rsv_live[reserve.tag]    <= 1'b1;
        ready_seen[reserve.tag]  <= 1'b0;
        reserved_at[reserve.tag] <= cycle;
        if (plane_ready[reserve.tag]) begin
          fail($sformatf("plane of tag %0d ready at its reservation", reserve.tag));
        end
      end
      if (release_valid) begin
        rsv_live[release_tag]   <= 1'b0;
        ready_seen[release_tag] <= 1'b0;
      end
    end
  end

  // plane read responses against the model
  always @(posedge clk) begin
    if (rsp_valid && in_reset_seen) begin
      if (rd_expect.size() == 0) begin
        fail("plane read response without a request");
      end else begin
        automatic rd_expect_t expect_entry = rd_expect.pop_front();
        checks++;
        if (rsp.tag != TAG_W'(expect_entry.tag) || rsp.pair != PAIR_W'(expect_entry.pair) ||
            rsp.cols_valid != expect_entry.cols_valid) begin
          fail($sformatf(
               "response tag %0d pair %0d, expected tag %0d pair %0d",
               rsp.tag,
               rsp.pair,
               expect_entry.tag,
               expect_entry.pair
               ));
        end
        for (int line = 0; line < 2; line++) begin
          automatic int col = 2 * expect_entry.pair + line;
          if (expect_entry.cols_valid[line] &&
              rsp.data[line] != model_plane[expect_entry.tag][col]) begin
            fail($sformatf("tag %0d column %0d differs from what was written", expect_entry.tag, col
                 ));
          end
        end
      end
    end
    if (count_valid && in_reset_seen) begin
      if (count_expect.size() == 0) begin
        fail("ones count without a plane read");
      end else begin
        automatic int tag = count_expect.pop_front();
        automatic int zeros = COLS * LINE_W - model_ones[tag];
        checks++;
        if (count.tag != TAG_W'(tag) || count.ones != BIT_COUNT_W'(model_ones[tag]) ||
            count.erased != (zeros <= ERASED_THRESH)) begin
          fail($sformatf(
               "count of tag %0d: %0d ones erased %0d, expected %0d ones",
               tag,
               count.ones,
               count.erased,
               model_ones[tag]
               ));
        end
      end
    end
  end

  // soft columns against the regions the testbench merged, and llr columns against its own
  // lookup of the table
  always @(posedge clk) begin
    soft_rd_accepted <= soft_rd_valid && soft_rd_ready;
    if (soft_rsp_valid && in_reset_seen) begin
      if (soft_expect.size() == 0) begin
        fail("soft read response without a request");
      end else begin
        automatic soft_expect_t expect_entry = soft_expect.pop_front();
        checks++;
        if (soft_rsp.tag != TAG_W'(expect_entry.tag) || soft_rsp.col != COL_W'(expect_entry.col) ||
            soft_rsp.last != (expect_entry.col == COLS - 1)) begin
          fail($sformatf(
               "soft response tag %0d column %0d, expected tag %0d column %0d",
               soft_rsp.tag,
               soft_rsp.col,
               expect_entry.tag,
               expect_entry.col
               ));
        end else if (soft_rsp.hard != model_plane[expect_entry.tag][expect_entry.col]) begin
          fail($sformatf(
               "soft response h line of tag %0d column %0d", expect_entry.tag, expect_entry.col));
        end else if (soft_rsp.diff != model_diff[expect_entry.slot][expect_entry.col]) begin
          fail($sformatf(
               "soft response d word of slot %0d column %0d", expect_entry.slot, expect_entry.col));
        end
        if (xor_rd_valid != expect_entry.table_req.assist.valid || (xor_rd_valid &&
            (xor_rd.slot != expect_entry.table_req.assist.slot || xor_rd.col != soft_rsp.col))) begin
          fail($sformatf(
               "accumulator read valid %0d slot %0d column %0d for column %0d of an assist %p",
               xor_rd_valid,
               xor_rd.slot,
               xor_rd.col,
               soft_rsp.col,
               expect_entry.table_req.assist
               ));
        end
      end
    end
    if (col_valid && in_reset_seen) begin
      if (col_expect.size() == 0) begin
        fail("llr column without a soft read");
      end else begin
        automatic soft_expect_t expect_entry = col_expect.pop_front();
        automatic llr_rd_req_t table_entry = expect_entry.table_req;
        automatic int wrong_lanes = 0;
        checks++;
        for (int lane = 0; lane < LIFT; lane++) begin
          automatic int h = int'(model_plane[expect_entry.tag][expect_entry.col][lane]);
          automatic int d = int'(model_diff[expect_entry.slot][expect_entry.col][2*lane+:2]);
          automatic
          llr_t
          llr_expected = llr_table[table_entry.slot][table_entry.ptype][table_entry.bucket][4*h+d];
          if (table_entry.assist.valid) begin
            automatic
            logic [PRIOR_W-1:0]
            prior = prior_table[table_entry.slot][table_entry.ptype][table_entry.assist.prior];
            automatic llr_t plain = llr_expected;
            llr_expected = assisted_llr(
                plain, accumulator[table_entry.assist.slot][expect_entry.col][lane], prior);
            if (int'(plain) + int'(prior) > 15 || int'(plain) - int'(prior) < -16) begin
              saturated_lanes++;
            end
          end
          if (col_out.llr[lane] != llr_expected) wrong_lanes++;
        end
        if (table_entry.assist.valid) assisted_cols++;
        if (col_out.tag != TAG_W'(expect_entry.tag) || col_out.col != COL_W'(expect_entry.col) ||
            col_out.last != (expect_entry.col == COLS - 1) ||
            col_out.hard != model_plane[expect_entry.tag][expect_entry.col] || wrong_lanes != 0) begin
          fail($sformatf(
               "llr column %0d of tag %0d: %0d lanes differ from the table",
               expect_entry.col,
               expect_entry.tag,
               wrong_lanes
               ));
        end
        if (cal_col_out.tag != TAG_W'(expect_entry.tag) ||
            cal_col_out.col != COL_W'(expect_entry.col) ||
            cal_col_out.last != (expect_entry.col == COLS - 1) ||
            cal_col_out.hard != model_plane[expect_entry.tag][expect_entry.col] ||
            cal_col_out.diff != model_diff[expect_entry.slot][expect_entry.col]) begin
          fail($sformatf(
               "calibration column %0d of tag %0d differs from the h line and d word merged",
               expect_entry.col,
               expect_entry.tag
               ));
        end
        cal_cols++;
        if (col_out.last) begin
          last_col_cycle = cycle;
        end
      end
    end
    if (in_reset_seen && cal_col_valid != col_valid) begin
      fail("calibration column valid differs from the llr column valid");
    end
    if (regs_table_valid != table_valid || (table_valid && regs_table_req != table_req)) begin
      fail("llr table request not passed to ugr_regs");
    end
  end

  // No line of a tag may reach the banks once the release walk of the tag has started, until the
  // plane of its next reservation is ready. The write stage is watched from inside the design.
  always @(posedge clk) begin
    if (rst_n && in_reset_seen) begin
      if (u_dut.write_valid && walked[u_dut.write_tag]) begin
        late_writes++;
        fail($sformatf("line of tag %0d written after its segments were returned", u_dut.write_tag
             ));
      end
      if (u_dut.merge_valid && walked[u_dut.merge_tag]) begin
        late_writes++;
        fail($sformatf("merge of tag %0d written after its slot was returned", u_dut.merge_tag));
      end
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (plane_ready[tag]) walked[tag] = 1'b0;
      end

      // a read end comes after the last line write or merge of its read
      for (int port = 0; port < NUM_CHANS; port++) begin
        if (read_end_valid[port]) read_ended[read_end[port].tag] = 1'b1;
      end
      if (u_dut.write_valid && !u_dut.write_merge && read_ended[u_dut.write_tag]) begin
        fail($sformatf("line of tag %0d written after its read ended", u_dut.write_tag));
      end
      if (u_dut.merge_valid && read_ended[u_dut.merge_tag]) begin
        fail($sformatf("merge of tag %0d written after its read ended", u_dut.merge_tag));
      end
      if (read_valid) read_ended[read.id.tag] = 1'b0;
      if (u_dut.walk_start_valid) begin
        walked[u_dut.walk_start_tag] = 1'b1;
      end
    end
  end

  // sense port driver
  task automatic drive_port(int port);
    forever begin
      packet_t packet;
      while (port_queue[port].size() == 0) begin
        @(negedge clk);
      end
      packet = port_queue[port].pop_front();
      for (int beat = 0; beat < packet.beats; beat++) begin
        while ($urandom_range(
            99
        ) >= port_rate[port]) begin
          sense_tvalid[port] = 1'b0;
          @(negedge clk);
        end
        if (packet.flush_at == beat) begin
          sense_tvalid[port] = 1'b0;
          flush[port] = 1'b1;
          if (packet.release_at_flush) begin
            release_valid = 1'b1;
            release_tag   = packet.id.tag;
          end
          @(negedge clk);
          flush[port]   = 1'b0;
          release_valid = 1'b0;
        end
        sense_tvalid[port] = 1'b1;
        sense_tdata[port] = beat_word(packet, beat);
        sense_tid[port] = packet.id;
        sense_tuser[port] = '{kind: packet.kind, strobe: STROBE_W'(packet.strobe)};
        sense_tlast[port] = beat == packet.beats - 1;
        do begin
          @(negedge clk);
        end while (!taken[port]);
        if (packet.abort_at == beat) begin
          abort_vec[packet.id.tag] = 1'b1;
        end
      end
      sense_tvalid[port] = 1'b0;
    end
  endtask

  function automatic packet_t make_packet(int tag, int gen, sense_kind_e kind, int strobe,
                                          int beats);
    packet_t packet;
    packet.id = '{gen: GEN_W'(gen), tag: TAG_W'(tag)};
    packet.kind = kind;
    packet.strobe = strobe;
    packet.beats = beats;
    packet.serial = serial++;
    packet.data = DATA_RANDOM;
    packet.abort_at = -1;
    packet.flush_at = -1;
    packet.release_at_flush = 1'b0;
    return packet;
  endfunction

  function automatic int chan_of(int tag);
    return tag % NUM_CHANS;
  endfunction

  // control tasks, driven at the falling edge
  task automatic reserve_tag(int tag, bit settled = 1'b1);
    int free_before;
    int waited = 0;
    @(negedge clk);
    while (int'(free_segs) < SEGS) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("no room to reserve tag %0d, %0d segments free", tag, free_segs));
        return;
      end
    end
    free_before = int'(free_segs);
    reserve_valid = 1'b1;
    reserve = '{tag: TAG_W'(tag), segs: PLANE_SEGS_W'(SEGS)};
    @(negedge clk);
    reserve_valid = 1'b0;
    expected_free -= SEGS;
    if (settled) begin
      check(int'(free_segs) == expected_free, $sformatf(
            "free count %0d after reserving tag %0d, expected %0d", free_segs, tag, expected_free));
    end else begin
      check(int'(free_segs) <= free_before - SEGS + 1, "reservation not taken at once");
    end
  endtask

  task automatic release_tags(int tags[$]);
    foreach (tags[index]) begin
      @(negedge clk);
      release_valid = 1'b1;
      release_tag = TAG_W'(tags[index]);
      abort_vec[tags[index]] = 1'b0;
    end
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  // issue a read once the plane of the tag is ready; returns its generation
  task automatic issue_read(int tag, int strobes, output int gen, input bit to_soft = 1'b0,
                            input int soft_slot = 0);
    int waited = 0;
    @(negedge clk);
    while (!plane_ready[tag]) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("plane of tag %0d never ready", tag));
        break;
      end
    end
    tag_gen[tag] = (tag_gen[tag] + 1) % (1 << GEN_W);
    gen = tag_gen[tag];
    read_valid = 1'b1;
    read = '{
        id: '{gen: GEN_W'(gen), tag: TAG_W'(tag)},
        chan: CHAN_W'(chan_of(tag)),
        strobes: STROBE_W'(strobes),
        cols: COL_W'(COLS),
        to_soft: to_soft,
        soft_slot: SOFT_SLOT_W'(soft_slot)
    };
    @(negedge clk);
    read_valid = 1'b0;
  endtask

  task automatic model_page(int tag, packet_t packet);
    model_known[tag] = 1'b1;
    model_ones[tag]  = 0;
    for (int col = 0; col < COLS; col++) begin
      model_plane[tag][col] = line_word(packet, col);
      model_ones[tag] += $countones(model_plane[tag][col]);
    end
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_ports_idle();
    int waited = 0;
    while (port_queue[0].size() + port_queue[1].size() + port_queue[2].size() +
           port_queue[3].size() != 0 || sense_tvalid != '0) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail("sense ports never drained");
        return;
      end
    end
  endtask

  task automatic check_end(read_end_t seen, int tag, read_end_e result, bit aborted);
    bit match = seen.tag == TAG_W'(tag) && seen.result == result && seen.aborted == aborted;
    check(match, $sformatf(
          "read end tag %0d result %0d aborted %0d, expected tag %0d result %0d aborted %0d",
          seen.tag,
          seen.result,
          seen.aborted,
          tag,
          result,
          aborted
          ));
  endtask

  task automatic wait_end(int tag, output end_seen_t seen);
    int port = chan_of(tag);
    int waited = 0;
    seen = '{read_end: '0, cycle: -1};
    while (end_queue[port].size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("no read end for tag %0d", tag));
        return;
      end
    end
    seen = end_queue[port].pop_front();
  endtask

  task automatic expect_end(int tag, read_end_e result, bit aborted = 1'b0);
    end_seen_t seen;
    wait_end(tag, seen);
    if (seen.cycle < 0) return;
    check_end(seen.read_end, tag, result, aborted);
  endtask

  task automatic expect_no_ends();
    for (int port = 0; port < NUM_CHANS; port++) begin
      check(end_queue[port].size() == 0, $sformatf("unexpected read end on port %0d", port));
      end_queue[port].delete();
    end
  endtask

  task automatic read_plane(int tag, int gap_pct);
    for (int pair_index = 0; pair_index < PAIRS; pair_index++) begin
      rd_expect_t expect_entry;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        rd_valid = 1'b0;
        @(negedge clk);
      end
      expect_entry.tag = tag;
      expect_entry.pair = pair_index;
      expect_entry.cols_valid = {2 * pair_index + 1 < COLS, 1'b1};
      rd_valid = 1'b1;
      rd_req = '{
          tag: TAG_W'(tag),
          pair: PAIR_W'(pair_index),
          cols_valid: expect_entry.cols_valid,
          first: pair_index == 0,
          last: pair_index == PAIRS - 1
      };
      rd_expect.push_back(expect_entry);
      do begin
        @(negedge clk);
      end while (!rd_accepted);
    end
    rd_valid = 1'b0;
    count_expect.push_back(tag);
  endtask

  task automatic wait_reads_done();
    int waited = 0;
    while (rd_expect.size() != 0 || count_expect.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail("plane reads never returned");
        return;
      end
    end
  endtask

  task automatic wait_free(int expected);
    int waited = 0;
    while (int'(free_segs) != expected) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("free count stuck at %0d, expected %0d", free_segs, expected));
        return;
      end
    end
    checks++;
  endtask

  // land one good page per tag and check its read end
  task automatic land_tags(int tags[$], int rate_pct, bit do_reserve, int read_time = READ_TIME);
    int gens[NUM_TAGS];
    packet_t pages[NUM_TAGS];
    for (int port = 0; port < NUM_CHANS; port++) begin
      port_rate[port] = rate_pct;
    end
    if (do_reserve) begin
      foreach (tags[index]) begin
        reserve_tag(tags[index]);
      end
    end
    foreach (tags[index]) begin
      int tag = tags[index];
      issue_read(tag, 1, gens[tag]);
      pages[tag] = make_packet(tag, gens[tag], SENSE_PAGE, 0, BEATS);
    end
    wait_cycles(read_time);
    foreach (tags[index]) begin
      port_queue[chan_of(tags[index])].push_back(pages[tags[index]]);
    end
    foreach (tags[index]) begin
      expect_end(tags[index], READ_OK);
      model_page(tags[index], pages[tags[index]]);
    end
  endtask

  function automatic longint total_stalls();
    longint sum = 0;
    for (int port = 0; port < NUM_CHANS; port++) begin
      sum += stall_cycles[port];
    end
    return sum;
  endfunction

  function automatic longint total_valid();
    longint sum = 0;
    for (int port = 0; port < NUM_CHANS; port++) begin
      sum += valid_cycles[port];
    end
    return sum;
  endfunction

  task automatic clear_counts();
    for (int port = 0; port < NUM_CHANS; port++) begin
      stall_cycles[port] = 0;
      valid_cycles[port] = 0;
    end
  endtask

  // tests
  task automatic test_flush_after_reset();
    packet_t junk;
    @(negedge clk);
    flush = '1;
    @(negedge clk);
    flush = '0;
    junk  = make_packet(1, 0, SENSE_PAGE, 0, 40);
    port_queue[1].push_back(junk);
    for (int port = 0; port < NUM_CHANS; port++) begin
      port_queue[port].push_back(make_packet(0, 0, SENSE_FLUSH, 0, 1));
    end
    wait_ports_idle();
    wait_cycles(8);
    for (int port = 0; port < NUM_CHANS; port++) begin
      check(flush_done_count[port] == 1, $sformatf(
            "port %0d flush done %0d times", port, flush_done_count[port]));
      check(stale_count[port] == 0, "stale pulse during a flush");
    end
    expect_no_ends();
  endtask

  task automatic test_rated_load(output longint stalls, output longint valid);
    int first_half [$];
    int second_half[$];
    for (int tag = 0; tag < 20; tag++) first_half.push_back(tag);
    for (int tag = 20; tag < 40; tag++) second_half.push_back(tag);

    clear_counts();
    land_tags(first_half, RATED_PCT, 1'b1);

    // the second half lands while the first half is read back at full rate, over and over
    landing = 1'b1;
    fork
      begin
        land_tags(second_half, RATED_PCT, 1'b1);
        landing = 1'b0;
      end
      begin
        int rounds = 0;
        while (landing || rounds == 0) begin
          foreach (first_half[index]) begin
            read_plane(first_half[index], 0);
          end
          rounds++;
        end
        check(rounds > 1, "plane reads did not overlap the landing");
      end
    join
    wait_reads_done();
    stalls = total_stalls();
    valid  = total_valid();

    foreach (second_half[index]) begin
      read_plane(second_half[index], 30);
    end
    wait_reads_done();
  endtask

  task automatic test_stale();
    int stale_before = stale_count[chan_of(3)];
    packet_t page;
    page = make_packet(3, (tag_gen[3] + 3) % 4, SENSE_PAGE, 0, BEATS);
    port_queue[chan_of(3)].push_back(page);
    page = make_packet(55, 0, SENSE_PAGE, 0, BEATS);
    port_queue[chan_of(55)].push_back(page);
    page = make_packet(3, tag_gen[3], SENSE_CANCEL, 0, 1);
    port_queue[chan_of(3)].push_back(page);
    wait_ports_idle();
    wait_cycles(10);
    check(stale_count[chan_of(3)] - stale_before == 3, $sformatf(
          "%0d stale pulses, expected 3", stale_count[chan_of(3)] - stale_before));
    expect_no_ends();
    read_plane(3, 0);
    wait_reads_done();
  endtask

  task automatic test_malformed();
    int gen;
    int bad_before[NUM_CHANS];
    packet_t page;
    for (int port = 0; port < NUM_CHANS; port++) begin
      bad_before[port] = malformed_count[port];
      port_rate[port]  = 100;
    end

    // short page
    issue_read(5, 1, gen);
    port_queue[chan_of(5)].push_back(make_packet(5, gen, SENSE_PAGE, 0, 101));
    expect_end(5, READ_MALFORMED);

    // long page
    issue_read(6, 1, gen);
    port_queue[chan_of(6)].push_back(make_packet(6, gen, SENSE_PAGE, 0, BEATS + 9));
    expect_end(6, READ_MALFORMED);

    // last strobe arriving first
    issue_read(7, 2, gen);
    port_queue[chan_of(7)].push_back(make_packet(7, gen, SENSE_PAGE, 1, BEATS));
    expect_end(7, READ_MALFORMED);

    // an unexpected strobe index moves the expected index past it, so strobe 0 is now
    // unexpected as well and nothing of either page lands
    issue_read(8, 1, gen);
    port_queue[chan_of(8)].push_back(make_packet(8, gen, SENSE_PAGE, 3, BEATS));
    port_queue[chan_of(8)].push_back(make_packet(8, gen, SENSE_PAGE, 0, BEATS));
    expect_end(8, READ_MALFORMED);

    // a one-beat page
    issue_read(13, 1, gen);
    port_queue[chan_of(13)].push_back(make_packet(13, gen, SENSE_PAGE, 0, 1));
    expect_end(13, READ_MALFORMED);

    wait_cycles(4);
    check(malformed_count[chan_of(5)] - bad_before[chan_of(5)] == 2, "malformed pulses, port 1");
    check(malformed_count[chan_of(6)] - bad_before[chan_of(6)] == 1, "malformed pulses, port 2");
    check(malformed_count[chan_of(7)] - bad_before[chan_of(7)] == 1, "malformed pulses, port 3");
    check(malformed_count[chan_of(8)] - bad_before[chan_of(8)] == 2, "malformed pulses, port 0");
    expect_no_ends();

    // a good read after a malformed one, and the two-strobe read done right
    land_tags({5}, 100, 1'b0);
    issue_read(7, 2, gen);
    port_queue[chan_of(7)].push_back(make_packet(7, gen, SENSE_PAGE, 0, BEATS));
    page = make_packet(7, gen, SENSE_PAGE, 1, BEATS);
    port_queue[chan_of(7)].push_back(page);
    expect_end(7, READ_OK);
    model_page(7, page);
    read_plane(5, 10);
    read_plane(7, 10);
    read_plane(8, 10);
    wait_reads_done();
  endtask

  task automatic test_cancel_and_abort();
    int gen;
    packet_t page;
    packet_t old_page;
    logic [LINE_W-1:0] old_plane[COLS];

    // cancel marker before any page
    issue_read(9, 1, gen);
    port_queue[chan_of(9)].push_back(make_packet(9, gen, SENSE_CANCEL, 0, 1));
    expect_end(9, READ_CANCELLED);

    // abort half-way: lines completed after the abort keep their old data
    for (int col = 0; col < COLS; col++) old_plane[col] = model_plane[11][col];
    issue_read(11, 1, gen);
    page = make_packet(11, gen, SENSE_PAGE, 0, BEATS);
    page.abort_at = 250;
    port_queue[chan_of(11)].push_back(page);
    expect_end(11, READ_OK, 1'b1);
    for (int col = 0; col < COLS; col++) begin
      model_plane[11][col] = (col * BEATS_PER_LINE + 3 <= page.abort_at) ? line_word(page, col) :
          old_plane[col];
    end
    model_ones[11] = 0;
    for (int col = 0; col < COLS; col++) model_ones[11] += $countones(model_plane[11][col]);
    read_plane(11, 0);
    wait_reads_done();
    abort_vec[11] = 1'b0;

    // an erased page
    issue_read(12, 1, gen);
    page = make_packet(12, gen, SENSE_PAGE, 0, BEATS);
    page.data = DATA_ONES;
    port_queue[chan_of(12)].push_back(page);
    expect_end(12, READ_OK);
    model_page(12, page);
    read_plane(12, 0);
    wait_reads_done();
  endtask

  task automatic test_flush();
    int gen14;
    int gen18;
    int gen15;
    packet_t page;

    // flush before the pages: everything up to the marker is dropped
    issue_read(14, 1, gen14);
    issue_read(18, 1, gen18);
    @(negedge clk);
    flush[2] = 1'b1;
    @(negedge clk);
    flush[2] = 1'b0;
    port_queue[2].push_back(make_packet(14, gen14, SENSE_PAGE, 0, BEATS));
    port_queue[2].push_back(make_packet(18, gen18, SENSE_PAGE, 0, 200));
    port_queue[2].push_back(make_packet(0, 0, SENSE_FLUSH, 0, 1));

    // flush in the middle of a page on another channel
    issue_read(15, 1, gen15);
    page = make_packet(15, gen15, SENSE_PAGE, 0, BEATS);
    page.flush_at = 300;
    port_queue[3].push_back(page);
    port_queue[3].push_back(make_packet(0, 0, SENSE_FLUSH, 0, 1));

    wait_ports_idle();
    wait_cycles(10);
    check(flush_done_count[2] == 2 && flush_done_count[3] == 2, "flush done after a flush");
    expect_no_ends();
    model_known[15] = 1'b0;

    // the channel works again after its flush
    land_tags({14}, 100, 1'b0);
    read_plane(14, 0);
    read_plane(18, 0);
    wait_reads_done();
  endtask

  task automatic test_release_and_reuse();
    int tags[$];
    for (int tag = 1; tag < 40; tag++) tags.push_back(tag);
    tags.push_back(0);
    release_tags(tags);
    expected_free += 40 * SEGS;

    // tag 0 comes back while its release still waits behind the others
    reserve_tag(0, 1'b0);
    land_tags({0}, 100, 1'b0, 0);
    read_plane(0, 0);
    wait_reads_done();
    release_tags({0});
    expected_free += SEGS;
    wait_free(expected_free);
    check(int'(free_segs) == NUM_SEGS, $sformatf(
          "free count %0d after releasing everything", free_segs));
  endtask

  task automatic test_full_rate(output longint stalls, output longint valid);
    int tags[$];
    for (int tag = 20; tag < 60; tag++) tags.push_back(tag);
    clear_counts();
    land_tags(tags, 100, 1'b1);
    stalls = total_stalls();
    valid  = total_valid();
    foreach (tags[index]) begin
      if (index % 8 == 0) begin
        read_plane(tags[index], 0);
      end
    end
    wait_reads_done();
    release_tags(tags);
    expected_free += 40 * SEGS;
    wait_free(expected_free);
  endtask

  // Every read follows its reservation as soon as the plane is ready and its page comes at
  // once, which is the worst case for a short tR.
  task automatic test_read_at_once(output longint stalls, output longint valid);
    int tags[$];
    for (int tag = 0; tag < 40; tag++) tags.push_back(tag);
    for (int port = 0; port < NUM_CHANS; port++) begin
      port_rate[port] = RATED_PCT;
    end
    clear_counts();
    fork
      foreach (tags[index]) begin
        reserve_tag(tags[index]);
      end
      begin
        foreach (tags[index]) begin
          int tag = tags[index];
          int gen;
          packet_t page;
          issue_read(tag, 1, gen);
          page = make_packet(tag, gen, SENSE_PAGE, 0, BEATS);
          port_queue[chan_of(tag)].push_back(page);
          model_page(tag, page);
        end
      end
    join
    foreach (tags[index]) begin
      expect_end(tags[index], READ_OK);
    end
    stalls = total_stalls();
    valid  = total_valid();
    foreach (tags[index]) begin
      if (index % 8 == 3) begin
        read_plane(tags[index], 0);
      end
    end
    wait_reads_done();
    release_tags(tags);
    expected_free += 40 * SEGS;
    wait_free(expected_free);
  endtask

  // soft slots, driven at the falling edge like ugr_seq and ugr_ms would
  task automatic claim_slot(int tag, int slot);
    @(negedge clk);
    check(slot_free[slot], $sformatf("slot %0d not free before its claim", slot));
    claim_valid = 1'b1;
    claim = '{tag: TAG_W'(tag), soft_slot: SOFT_SLOT_W'(slot)};
    @(negedge clk);
    claim_valid = 1'b0;
    check(!slot_free[slot], $sformatf("slot %0d still free after its claim", slot));
  endtask

  task automatic load_release_slot(int slot);
    @(negedge clk);
    check(!slot_free[slot], $sformatf("slot %0d free before the load released it", slot));
    slot_release_valid = 1'b1;
    slot_release_slot  = SOFT_SLOT_W'(slot);
    @(negedge clk);
    slot_release_valid = 1'b0;
    check(slot_free[slot], $sformatf("slot %0d not free after the load released it", slot));
  endtask

  task automatic wait_slots_free(logic [SOFT_SLOTS-1:0] expected);
    int waited = 0;
    while (slot_free != expected) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("free slots %b, expected %b", slot_free, expected));
        return;
      end
    end
    checks++;
  endtask

  // regions of a slot after the strobe pages of a read, computed here from the page data
  task automatic model_strobes(int tag, int slot, packet_t pages[$]);
    foreach (pages[strobe]) begin
      for (int col = 0; col < COLS; col++) begin
        logic [LINE_W-1:0] line = line_word(pages[strobe], col);
        for (int lane = 0; lane < LIFT; lane++) begin
          int diff = (strobe == 0) ? 0 : int'(model_diff[slot][col][2*lane+:2]);
          if (line[lane] != model_plane[tag][col][lane] && diff < 3) diff++;
          model_diff[slot][col][2*lane+:2] = 2'(diff);
        end
      end
    end
  endtask

  // the load of one soft job as ugr_ms makes it: the table row first, then every column
  task automatic soft_load(int tag, int slot, llr_rd_req_t table_entry, int gap_pct,
                           output longint cycles);
    longint start;
    int waited = 0;
    @(negedge clk);
    table_valid = 1'b1;
    table_req   = table_entry;
    @(negedge clk);
    table_valid = 1'b0;
    wait_cycles(LLR_RD_LATENCY);
    start = cycle;
    for (int col = 0; col < COLS; col++) begin
      soft_expect_t expect_entry;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        soft_rd_valid = 1'b0;
        @(negedge clk);
      end
      expect_entry = '{tag: tag, slot: slot, col: col, table_req: table_entry};
      soft_rd_valid = 1'b1;
      soft_rd_req = '{
          tag: TAG_W'(tag),
          soft_slot: SOFT_SLOT_W'(slot),
          col: COL_W'(col),
          last: col == COLS - 1
      };
      soft_expect.push_back(expect_entry);
      col_expect.push_back(expect_entry);
      do begin
        @(negedge clk);
      end while (!soft_rd_accepted);
    end
    soft_rd_valid = 1'b0;
    while (col_expect.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail("soft reads never returned");
        return;
      end
    end
    cycles = last_col_cycle - start + 1;
  endtask

  // half the loads are parity-assisted
  function automatic llr_rd_req_t random_table();
    return
    '{
        slot: slot_t'($urandom_range(NUM_SLOTS - 1)),
        ptype: PTYPE_W'($urandom),
        bucket: BUCKET_W'($urandom),
        assist: '{valid: 1'($urandom), slot: STRIPE_W'($urandom), prior: PRIOR_SEL_W'($urandom)}
    }
    ;
  endfunction

  // Four channels merge the strobes of one read each at the rated rate, then the four slots are
  // loaded, the first alone and the others while the hard planes are read back.
  task automatic test_strobe_merge(int pairs, inout longint stalls, inout longint valid,
                                   inout longint load_alone, inout longint load_shared);
    int tags[$] = '{44, 45, 46, 47};
    int gens[NUM_TAGS];
    int slots[NUM_TAGS];
    packet_t pages[NUM_TAGS][$];
    longint cycles;

    foreach (tags[index]) begin
      reserve_tag(tags[index]);
    end
    land_tags(tags, 100, 1'b0, 0);
    foreach (tags[index]) begin
      int tag = tags[index];
      slots[tag] = (index + pairs) % SOFT_SLOTS;
      claim_slot(tag, slots[tag]);
      issue_read(tag, 2 * pairs, gens[tag], 1'b1, slots[tag]);
      pages[tag].delete();
      for (int strobe = 0; strobe < 2 * pairs; strobe++) begin
        pages[tag].push_back(make_packet(tag, gens[tag], SENSE_PAGE, strobe, BEATS));
      end
    end
    wait_cycles(READ_TIME);

    for (int port = 0; port < NUM_CHANS; port++) begin
      port_rate[port] = RATED_PCT;
    end
    clear_counts();
    foreach (tags[index]) begin
      foreach (pages[tags[index]][strobe]) begin
        port_queue[chan_of(tags[index])].push_back(pages[tags[index]][strobe]);
      end
    end
    foreach (tags[index]) begin
      expect_end(tags[index], READ_OK);
      model_strobes(tags[index], slots[tags[index]], pages[tags[index]]);
    end
    stalls += total_stalls();
    valid += total_valid();

    // the general plane keeps the stage-T page
    foreach (tags[index]) begin
      read_plane(tags[index], 0);
    end
    wait_reads_done();

    soft_load(tags[0], slots[tags[0]], random_table(), 0, cycles);
    if (cycles > load_alone) load_alone = cycles;
    load_release_slot(slots[tags[0]]);
    fork
      for (int index = 1; index < tags.size(); index++) begin
        soft_load(tags[index], slots[tags[index]], random_table(), 0, cycles);
        if (cycles > load_shared) load_shared = cycles;
        load_release_slot(slots[tags[index]]);
      end
      begin
        foreach (tags[index]) begin
          read_plane(tags[index], 0);
        end
      end
    join
    wait_reads_done();
    release_tags(tags);
    expected_free += tags.size() * SEGS;
    wait_free(expected_free);
    wait_slots_free('1);
  endtask

  // claim, release by the load, release at a terminal transition, and a release of a tag whose
  // slot has already gone to another tag
  task automatic test_slot_lifecycle();
    reserve_tag(48);
    reserve_tag(49);
    reserve_tag(50);
    land_tags({48, 49, 50}, 100, 1'b0, 0);

    claim_slot(48, 2);
    load_release_slot(2);

    claim_slot(49, 1);
    release_tags({49});
    expected_free += SEGS;
    wait_free(expected_free);
    wait_slots_free('1);

    claim_slot(50, 3);
    load_release_slot(3);
    claim_slot(48, 3);
    release_tags({50});
    expected_free += SEGS;
    wait_free(expected_free);
    wait_cycles(4);
    check(!slot_free[3], "a release freed the slot of another tag");
    load_release_slot(3);
    release_tags({48});
    expected_free += SEGS;
    wait_free(expected_free);
    wait_slots_free('1);
  endtask

  // Strobe reads that end aborted, malformed or cancelled, and pages flushed half-way with the
  // tag released at the flush, must give back every segment and slot.
  task automatic test_failed_strobe_reads();
    int tags[$] = '{56, 57, 58, 59};
    int gen[NUM_TAGS];
    packet_t page;

    foreach (tags[index]) begin
      reserve_tag(tags[index]);
    end
    land_tags(tags, 100, 1'b0, 0);
    foreach (tags[index]) begin
      claim_slot(tags[index], index);
      issue_read(tags[index], 2, gen[tags[index]], 1'b1, index);
    end
    for (int port = 0; port < NUM_CHANS; port++) begin
      port_rate[port] = 100;
    end

    // aborted in the first strobe
    page = make_packet(56, gen[56], SENSE_PAGE, 0, BEATS);
    page.abort_at = 250;
    port_queue[chan_of(56)].push_back(page);
    port_queue[chan_of(56)].push_back(make_packet(56, gen[56], SENSE_PAGE, 1, BEATS));

    // a short first strobe
    port_queue[chan_of(57)].push_back(make_packet(57, gen[57], SENSE_PAGE, 0, 101));
    port_queue[chan_of(57)].push_back(make_packet(57, gen[57], SENSE_PAGE, 1, BEATS));

    // cancelled after the first strobe, as after a sense timeout
    port_queue[chan_of(58)].push_back(make_packet(58, gen[58], SENSE_PAGE, 0, BEATS));
    port_queue[chan_of(58)].push_back(make_packet(58, gen[58], SENSE_CANCEL, 0, 1));

    // the last strobe alone
    port_queue[chan_of(59)].push_back(make_packet(59, gen[59], SENSE_PAGE, 1, BEATS));

    expect_end(56, READ_OK, 1'b1);
    expect_end(57, READ_MALFORMED);
    expect_end(58, READ_CANCELLED);
    expect_end(59, READ_MALFORMED);
    release_tags(tags);
    expected_free += tags.size() * SEGS;
    wait_free(expected_free);
    wait_slots_free('1);

    // Flushed in mid-page on every channel, with the tag released at the flush. The flushes are
    // spaced so that each release walks at once, the offsets cover every beat of a line, and the
    // last channel goes first so that the flushed line waits behind the lines of the others.
    for (int round = 0; round < 8; round++) begin
      foreach (tags[index]) begin
        reserve_tag(tags[index]);
      end
      land_tags(tags, 100, 1'b0, 0);
      foreach (tags[index]) begin
        claim_slot(tags[index], index);
        issue_read(tags[index], 2, gen[tags[index]], round % 2 == 0, index);
      end
      foreach (tags[index]) begin
        int tag = tags[index];
        page = make_packet(tag, gen[tag], SENSE_PAGE, 0, BEATS);
        page.flush_at = 40 + 32 * (NUM_CHANS - 1 - index) + round;
        page.release_at_flush = 1'b1;
        port_queue[chan_of(tag)].push_back(page);
        port_queue[chan_of(tag)].push_back(make_packet(0, 0, SENSE_FLUSH, 0, 1));
      end
      wait_ports_idle();
      expected_free += tags.size() * SEGS;
      wait_free(expected_free);
      wait_slots_free('1);
      expect_no_ends();
      foreach (tags[index]) begin
        model_known[tags[index]] = 1'b0;
      end
    end
  endtask

  // After the failures the buffer must hold 40 planes again and all four slots must work.
  task automatic test_fill_after_failures(inout longint load_alone);
    int tags[$];
    int gen;
    longint cycles;
    packet_t pages[$];
    for (int tag = 0; tag < 40; tag++) tags.push_back(tag);
    foreach (tags[index]) begin
      reserve_tag(tags[index]);
    end
    check(int'(free_segs) == NUM_SEGS - 40 * SEGS, $sformatf(
          "%0d segments free with 40 planes reserved", free_segs));
    land_tags({0, 1, 2, 3}, 100, 1'b0, 0);
    for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
      claim_slot(slot, slot);
    end
    check(slot_free == '0, "four claims left a slot free");
    issue_read(2, 6, gen, 1'b1, 2);
    pages.delete();
    for (int strobe = 0; strobe < 6; strobe++) begin
      pages.push_back(make_packet(2, gen, SENSE_PAGE, strobe, BEATS));
      port_queue[chan_of(2)].push_back(pages[strobe]);
    end
    expect_end(2, READ_OK);
    model_strobes(2, 2, pages);
    soft_load(2, 2, random_table(), 20, cycles);
    load_release_slot(2);
    release_tags(tags);
    expected_free += 40 * SEGS;
    wait_free(expected_free);
    wait_slots_free('1);
    check(int'(free_segs) == NUM_SEGS, $sformatf("free count %0d at the end", free_segs));
  endtask

  // Drives the packets on their own ports at full rate, each port on its own, and raises the
  // abort of each tag delta cycles after the cycle in which its last beat is taken (before it for
  // a negative delta). The ports must be idle.
  task automatic send_with_abort(packet_t packets[$], int delta);
    int next_beat[$];
    int gap[$];
    int after_end[$];
    int left = packets.size();
    int waited = 0;
    foreach (packets[index]) begin
      int abort_beat = packets[index].beats - 1 + delta;
      next_beat.push_back(0);
      gap.push_back(abort_beat < 0 ? -abort_beat : 0);
      after_end.push_back(-1);
    end
    @(negedge clk);
    while (left > 0 && waited <= TIMEOUT_CYCLES) begin
      foreach (packets[index]) begin
        automatic int port = chan_of(int'(packets[index].id.tag));
        automatic int tag = int'(packets[index].id.tag);
        automatic int last_beat = packets[index].beats - 1;

        // the beat presented in the last cycle
        if (sense_tvalid[port] && taken[port]) begin
          if (next_beat[index] == last_beat) begin
            sense_tvalid[port] = 1'b0;
            after_end[index]   = 0;
            if (delta <= 0) left--;
          end
          next_beat[index]++;
        end

        // abort after the end, a wait before a short packet, or the next beat
        if (after_end[index] >= 0) begin
          if (delta > 0 && after_end[index] < delta) begin
            after_end[index]++;
            if (after_end[index] == delta) begin
              abort_vec[tag] = 1'b1;
              left--;
            end
          end
        end else if (gap[index] > 0) begin
          abort_vec[tag] = 1'b1;
          gap[index]--;
        end else if (next_beat[index] <= last_beat) begin
          if (delta <= 0 && next_beat[index] == last_beat + delta) begin
            abort_vec[tag] = 1'b1;
          end
          sense_tvalid[port] = 1'b1;
          sense_tdata[port] = beat_word(packets[index], next_beat[index]);
          sense_tid[port] = packets[index].id;
          sense_tuser[port] = '{
              kind: packets[index].kind,
              strobe: STROBE_W'(packets[index].strobe)
          };
          sense_tlast[port] = next_beat[index] == last_beat;
        end
      end
      @(negedge clk);
      waited++;
    end
    check(left == 0, $sformatf("%0d packets not sent with their aborts", left));
  endtask

  // The end carries the abort of its tag in the cycle of its end beat. The abort is then
  // cleared, as the release of the job would.
  task automatic check_end_abort(int tag, read_end_e result, int delta, output end_seen_t seen);
    int port = chan_of(tag);
    longint end_cycle = end_beat_cycle[port];
    check(abort_rise_cycle[tag] - end_cycle == longint'(delta), $sformatf(
          "tag %0d abort rose %0d cycles after its end beat, planned %0d",
          tag,
          abort_rise_cycle[tag] - end_cycle,
          delta
          ));
    check(end_beat_abort[port] == (delta <= 0), $sformatf(
          "tag %0d abort %0d at its end beat, planned delta %0d", tag, end_beat_abort[port], delta
          ));
    wait_end(tag, seen);
    check_end(seen.read_end, tag, result, delta <= 0);
    check(seen.cycle - end_cycle >= 4, $sformatf(
          "read end of tag %0d left %0d cycles after its end beat", tag, seen.cycle - end_cycle));
    abort_vec[tag] = 1'b0;
  endtask

  // Ends taken after, in and before the cycle in which the abort of their tag rises, for every
  // kind of end: a short page, the last strobe with an unexpected index, a cancel marker and a
  // good page. Then four good pages end in one cycle, so that three of them wait for the lane,
  // and their aborts rise one and five cycles after the end beats.
  task automatic test_abort_at_end();
    int tags[$] = '{20, 21, 22, 23};
    int deltas[$] = '{-4, -1, 0, 1, 2, 3};
    int gen;
    int lane_delayed = 0;
    packet_t pages[$];
    end_seen_t seen;

    foreach (tags[index]) begin
      reserve_tag(tags[index]);
    end
    wait_ports_idle();
    foreach (deltas[index]) begin
      for (int kind = 0; kind < 4; kind++) begin
        int tag = tags[kind];
        packet_t page;
        read_end_e result;
        case (kind)
          0: begin
            issue_read(tag, 1, gen);
            page   = make_packet(tag, gen, SENSE_PAGE, 0, 101);
            result = READ_MALFORMED;
          end
          1: begin
            issue_read(tag, 2, gen);
            page   = make_packet(tag, gen, SENSE_PAGE, 1, BEATS);
            result = READ_MALFORMED;
          end
          2: begin
            issue_read(tag, 1, gen);
            page   = make_packet(tag, gen, SENSE_CANCEL, 0, 1);
            result = READ_CANCELLED;
          end
          default: begin
            issue_read(tag, 1, gen);
            page   = make_packet(tag, gen, SENSE_PAGE, 0, BEATS);
            result = READ_OK;
          end
        endcase
        send_with_abort('{page}, deltas[index]);
        check_end_abort(tag, result, deltas[index], seen);
        if (deltas[index] > 0) begin
          check(seen.cycle > abort_rise_cycle[tag], $sformatf(
                "read end of tag %0d left before its abort rose", tag));
        end
      end
    end

    // The lane serves one line per cycle, so the four last lines leave one after another. With
    // the aborts five cycles after the end beats, those that waited longest leave after them.
    for (int delta = 1; delta <= 5; delta += 4) begin
      longint end_cycle;
      longint last_cycle = 0;
      pages.delete();
      foreach (tags[index]) begin
        issue_read(tags[index], 1, gen);
        pages.push_back(make_packet(tags[index], gen, SENSE_PAGE, 0, BEATS));
      end
      send_with_abort(pages, delta);
      end_cycle = end_beat_cycle[chan_of(tags[0])];
      foreach (tags[index]) begin
        check(end_beat_cycle[chan_of(tags[index])] == end_cycle, $sformatf(
              "end beat of tag %0d not taken with the others", tags[index]));
        check_end_abort(tags[index], READ_OK, delta, seen);
        if (seen.cycle > last_cycle) last_cycle = seen.cycle;
        if (delta == 5 && seen.cycle > abort_rise_cycle[tags[index]]) lane_delayed++;
      end
      check(last_cycle - end_cycle >= 7, $sformatf(
            "last of four ends left %0d cycles after the end beats", last_cycle - end_cycle));
    end
    check(lane_delayed >= 2, $sformatf(
          "%0d ends held back by the lane past their abort, expected 2 or more", lane_delayed));

    release_tags(tags);
    expected_free += tags.size() * SEGS;
    wait_free(expected_free);
  endtask

  initial begin
    longint rated_stalls;
    longint rated_valid;
    longint full_stalls;
    longint full_valid;
    longint at_once_stalls;
    longint at_once_valid;
    longint merge_stalls;
    longint merge_beats;
    longint load_alone;
    longint load_shared;

    for (int port = 0; port < NUM_CHANS; port++) begin
      port_rate[port] = 100;
      stall_cycles[port] = 0;
      valid_cycles[port] = 0;
      stale_count[port] = 0;
      malformed_count[port] = 0;
      flush_done_count[port] = 0;
    end
    foreach (llr_table[slot, ptype, bucket]) begin
      for (int region = 0; region < NUM_REGIONS; region++) begin
        llr_table[slot][ptype][bucket][region] = llr_t'($urandom);
      end
    end
    foreach (prior_table[slot, ptype, prior]) begin
      prior_table[slot][ptype][prior] = PRIOR_W'($urandom);
    end
    foreach (accumulator[stripe, col]) begin
      accumulator[stripe][col] = {8{$urandom()}};
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      walked[tag] = 1'b0;
      read_ended[tag] = 1'b0;
      tag_gen[tag] = 0;
      model_known[tag] = 1'b0;
      rsv_live[tag] = 1'b0;
      ready_seen[tag] = 1'b0;
    end
    expected_free = NUM_SEGS;
    merge_stalls = 0;
    merge_beats = 0;
    load_alone = 0;
    load_shared = 0;

    repeat (2) @(negedge clk);
    in_reset_seen = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_port(0);
      drive_port(1);
      drive_port(2);
      drive_port(3);
    join_none

    while (!sbuf_init_done) @(negedge clk);
    check(int'(free_segs) == NUM_SEGS, $sformatf("free count %0d after reset", free_segs));

    test_flush_after_reset();
    test_rated_load(rated_stalls, rated_valid);
    test_stale();
    test_malformed();
    test_cancel_and_abort();
    test_flush();
    test_release_and_reuse();
    test_full_rate(full_stalls, full_valid);
    test_read_at_once(at_once_stalls, at_once_valid);
    for (int pairs = 1; pairs <= 3; pairs++) begin
      test_strobe_merge(pairs, merge_stalls, merge_beats, load_alone, load_shared);
    end
    test_slot_lifecycle();
    test_failed_strobe_reads();
    test_fill_after_failures(load_alone);
    test_abort_at_end();

    $display(
        "tready low at rated load (0.67 beat per cycle per port, decoder reading): %0d of %0d valid cycles",
        rated_stalls, rated_valid);
    $display("tready low at full rate (1 beat per cycle per port): %0d of %0d valid cycles",
             full_stalls, full_valid);
    $display("tready low with each page right after its read: %0d of %0d valid cycles",
             at_once_stalls, at_once_valid);
    $display("plane ready after its reservation: %0d to %0d cycles", ready_delay_min,
             ready_delay_max);
    $display(
        "tready low with four channels merging strobes (0.67 beat per cycle per port, P = 1 to 3): %0d of %0d valid cycles",
        merge_stalls, merge_beats);
    $display(
        "soft load of %0d columns, first request to last llr column: %0d cycles alone, %0d cycles at most beside hard plane reads",
        COLS, load_alone, load_shared);
    $display("parity-assisted llr columns: %0d, accumulator reads %0d, lanes at a limit %0d",
             assisted_cols, xor_reads, saturated_lanes);
    check(assisted_cols > 0 && saturated_lanes > 0, "no parity-assisted column was checked");
    check(xor_reads == assisted_cols, "accumulator reads differ from the assisted columns");
    $display("calibration columns compared with their h line and d word: %0d", cal_cols);
    check(cal_cols > 0, "no calibration column was compared");
    check(merge_stalls == 0, "tready went low while four channels merged strobes");
    check(merge_beats > 0, "no strobe beats were counted");
    check(rated_stalls == 0, "tready went low at rated load");
    check(at_once_stalls == 0, "tready went low with pages right after their reads");
    if (errors == 0) begin
      $display("PASS tb_sbuf: %0d checks", checks);
    end else begin
      $display("FAIL tb_sbuf: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(2.0 * TIMEOUT_CYCLES * 4);
    $display("FAIL tb_sbuf: time-out");
    $finish;
  end

endmodule
