module ugr_sbuf_port
  import ugr_pkg::*;
#(
    localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W,
    localparam int unsigned BANK_W = $clog2(GEN_BANKS + SOFT_BANKS),
    localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    // sense port
    input  logic                           sense_tvalid,
    output logic                           sense_tready,
    input  logic        [SENSE_DATA_W-1:0] sense_tdata,
    input  read_id_t                       sense_tid,
    input  sense_user_t                    sense_tuser,
    input  logic                           sense_tlast,

    // reads issued on this channel, flush, aborted tags
    input logic                       read_valid,
    input read_id_t                   read_id,
    input logic     [   STROBE_W-1:0] read_strobes,
    input logic     [      COL_W-1:0] read_cols,
    input logic                       read_to_soft,
    input logic     [SOFT_SLOT_W-1:0] read_soft_slot,
    input logic                       flush,
    input tag_vec_t                   abort_vec,

    // map row of the page being landed
    output logic             row_req,
    output tag_t             row_tag,
    input  logic             row_gnt,
    input  logic [MAP_W-1:0] row_data,

    // head line for the write lane; line_data follows a grant by one cycle
    output logic                    line_req,
    output logic  [     BANK_W-1:0] line_bank,
    output logic  [ ROW_ADDR_W-1:0] line_row,
    output tag_t                    line_tag,
    output logic                    line_merge,
    output logic                    line_first_strobe,
    output logic  [SOFT_SLOT_W-1:0] line_soft_slot,
    output logic  [      COL_W-1:0] line_col,
    input  logic                    lane_gnt,
    output line_t                   line_data,

    // queued lines of a tag
    input  tag_t drain_tag,
    output logic drain_busy,

    // events
    output logic      read_end_valid,
    output read_end_t read_end,
    output logic      flush_done,
    output logic      stale,
    output logic      malformed
);

  localparam int unsigned LINE_SLOTS = 4;
  localparam int unsigned LINE_SLOT_W = $clog2(LINE_SLOTS);
  localparam int unsigned SLOT_COUNT_W = LINE_SLOT_W + 1;
  localparam int unsigned BEAT_W = 10;
  localparam int unsigned BEAT_IN_LINE_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned SEG_OFFSET_W = $clog2(SEG_LINES);
  localparam int unsigned GROUP_W = SEG_W - ROW_ADDR_W;

  typedef enum logic [1:0] {
    PKT_SKIP  = 2'd0,
    PKT_WRITE = 2'd1,
    PKT_BAD   = 2'd2
  } pkt_mode_e;

  typedef enum logic [1:0] {
    ROW_IDLE  = 2'd0,
    ROW_WANT  = 2'd1,
    ROW_LOAD  = 2'd2,
    ROW_VALID = 2'd3
  } row_state_e;

  typedef struct packed {
    logic [COL_W-1:0]       cols;
    logic                   to_soft;
    logic [SOFT_SLOT_W-1:0] soft_slot;
  } read_fields_t;

  typedef struct packed {
    logic                   line;
    logic                   pending;
    logic                   merge;
    logic                   first_strobe;
    logic [SOFT_SLOT_W-1:0] soft_slot;
    logic [COL_W-1:0]       col;
    logic [BANK_W-1:0]      bank;
    logic [ROW_ADDR_W-1:0]  row;
    tag_t                   tag;
    logic                   event_valid;
    read_end_e              result;
    logic                   aborted;
  } slot_ctl_t;

  typedef logic [SEG_W-1:0] seg_id_t;
  typedef seg_id_t [PLANE_SEGS_MAX-1:0] seg_map_t;

  // segment of a line, with the segment number held to the map
  function automatic seg_id_t map_entry(seg_map_t map, logic [COL_W-SEG_OFFSET_W-1:0] index);
    return (32'(index) < PLANE_SEGS_MAX) ? map[index] : '0;
  endfunction

  // read table
  logic         [      NUM_TAGS-1:0]                   outstanding_q;
  logic         [         GEN_W-1:0]                   tag_gen_q          [  NUM_TAGS];
  logic         [      STROBE_W-1:0]                   next_strobe_q      [  NUM_TAGS];
  logic         [      STROBE_W-1:0]                   last_strobe_q      [  NUM_TAGS];
  logic         [      NUM_TAGS-1:0]                   failed_q;
  read_fields_t                                        read_fields_wr;
  read_fields_t                                        read_fields_rd;

  // packet state
  logic                                                in_packet_q;
  pkt_mode_e                                           pkt_mode_q;
  tag_t                                                pkt_tag_q;
  logic         [      STROBE_W-1:0]                   pkt_strobe_q;
  logic                                                pkt_end_read_q;
  logic                                                pkt_bad_q;
  logic         [        BEAT_W-1:0]                   pkt_beat_q;
  logic                                                fields_load_q;
  logic                                                fields_valid_q;
  logic         [        BEAT_W-1:0]                   fields_last_beat_q;
  logic                                                fields_to_soft_q;
  logic         [   SOFT_SLOT_W-1:0]                   fields_soft_slot_q;
  logic                                                flushing_q;

  // beat decode
  logic                                                accept;
  logic                                                first;
  tag_t                                                in_tag;
  logic                                                is_cancel;
  logic                                                is_flush_marker;
  logic                                                id_match;
  logic                                                flush_now;
  pkt_mode_e                                           new_mode;
  logic                                                new_stale;
  logic                                                new_cancel;
  pkt_mode_e                                           cur_mode;
  tag_t                                                cur_tag;
  logic         [      STROBE_W-1:0]                   cur_strobe;
  logic                                                cur_end_read;
  logic                                                cur_bad;
  logic         [        BEAT_W-1:0]                   beat;
  logic                                                page_beat;
  logic                                                cur_fields_valid;
  logic         [        BEAT_W-1:0]                   cur_last_beat;
  logic                                                cur_to_soft;
  logic         [   SOFT_SLOT_W-1:0]                   cur_soft_slot;
  logic                                                cur_aborted;
  logic                                                at_last_beat;
  logic                                                overrun;
  logic                                                page_bad;
  logic                                                page_end;
  logic         [         COL_W-1:0]                   col;
  logic                                                write_line;
  logic                                                end_event;
  read_end_e                                           end_result;
  logic                                                push;
  slot_ctl_t                                           push_ctl;
  seg_id_t                                             line_seg;

  // map row
  row_state_e                                          row_state_q;
  seg_map_t                                            row_map_q;
  seg_map_t                                            push_map;
  logic                                                row_in;
  logic                                                pending_any;
  seg_id_t                                             slot_seg           [LINE_SLOTS];

  // line slots
  slot_ctl_t                                           slot_ctl_q         [LINE_SLOTS];
  logic         [    LINE_SLOTS-1:0]                   slot_valid_q;
  logic         [   LINE_SLOT_W-1:0]                   wr_ptr_q;
  logic         [   LINE_SLOT_W-1:0]                   rd_ptr_q;
  logic         [  SLOT_COUNT_W-1:0]                   slot_count_q;
  logic                                                pop;
  logic         [BEATS_PER_LINE-1:0][SENSE_DATA_W-1:0] beat_rd_data;

  // event stages
  logic                                                event_s1_valid_q;
  read_end_t                                           event_s1_q;
  logic                                                event_s2_valid_q;
  read_end_t                                           event_s2_q;

  assign accept = sense_tvalid && sense_tready;
  assign first = !in_packet_q;
  assign in_tag = sense_tid.tag;
  assign is_cancel = sense_tuser.kind == SENSE_CANCEL;
  assign is_flush_marker = sense_tuser.kind == SENSE_FLUSH;
  assign id_match = outstanding_q[in_tag] && tag_gen_q[in_tag] == sense_tid.gen;
  assign flush_now = flushing_q || flush;

  // first beat of a packet
  always_comb begin
    new_mode   = PKT_SKIP;
    new_stale  = 1'b0;
    new_cancel = 1'b0;
    if (!flush_now && !is_flush_marker) begin
      if (!id_match) begin
        new_stale = 1'b1;
      end else if (is_cancel) begin
        new_cancel = 1'b1;
      end else if (sense_tuser.strobe == next_strobe_q[in_tag]) begin
        new_mode = PKT_WRITE;
      end else begin
        new_mode = PKT_BAD;
      end
    end
  end

  // context of the beat being accepted
  assign cur_mode = first ? new_mode : (flush ? PKT_SKIP : pkt_mode_q);
  assign cur_tag = first ? in_tag : pkt_tag_q;
  assign cur_strobe = first ? sense_tuser.strobe : pkt_strobe_q;
  assign cur_end_read = first ? sense_tuser.strobe == last_strobe_q[in_tag] : pkt_end_read_q;
  assign cur_bad = first ? new_mode == PKT_BAD : pkt_bad_q;
  assign beat = first ? '0 : pkt_beat_q;
  assign page_beat = cur_mode != PKT_SKIP;

  // A read end keeps the abort bit of its end beat. An abort that acts while the end waits for
  // the lane or in the event stages came after the end, so the bit is not sampled again.
  assign cur_aborted = abort_vec[cur_tag];

  // page fields arrive from the table RAM one cycle after the first beat
  assign cur_fields_valid = !first && (fields_load_q || fields_valid_q);
  assign cur_last_beat = fields_load_q ?
      {read_fields_rd.cols, BEAT_IN_LINE_W'(0)} - 1'b1 : fields_last_beat_q;
  assign cur_to_soft = fields_load_q ? read_fields_rd.to_soft : fields_to_soft_q;
  assign cur_soft_slot = fields_load_q ? read_fields_rd.soft_slot : fields_soft_slot_q;

  // length checks, valid because a plane has more than one line
  assign at_last_beat = cur_fields_valid && beat == cur_last_beat;
  assign overrun = accept && page_beat && at_last_beat && !sense_tlast;
  assign page_bad = cur_bad || !at_last_beat;
  assign page_end = accept && page_beat && sense_tlast;

  // line write
  assign col = COL_W'(beat >> BEAT_IN_LINE_W);
  assign row_in = row_state_q == ROW_LOAD || row_state_q == ROW_VALID;
  assign push_map = (row_state_q == ROW_LOAD) ? row_data : row_map_q;
  assign line_seg = map_entry(push_map, col[COL_W-1:SEG_OFFSET_W]);
  assign write_line = accept && cur_mode == PKT_WRITE && !cur_bad &&
      beat[BEAT_IN_LINE_W-1:0] == '1 && !cur_aborted;

  // read end
  assign end_event = (page_end && cur_end_read) || (accept && first && new_cancel);
  always_comb begin
    if (first && new_cancel) begin
      end_result = READ_CANCELLED;
    end else if (failed_q[cur_tag] || page_bad) begin
      end_result = READ_MALFORMED;
    end else begin
      end_result = READ_OK;
    end
  end

  assign push = write_line || end_event;
  assign push_ctl = '{
          line: write_line,
          pending: write_line && !row_in,
          merge: cur_to_soft,
          first_strobe: cur_strobe == '0,
          soft_slot: cur_soft_slot,
          col: col,
          bank: {line_seg[GROUP_W-1:0], col[SEG_OFFSET_W-1:0]},
          row: line_seg[SEG_W-1:GROUP_W],
          tag: cur_tag,
          event_valid: end_event,
          result: end_result,
          aborted: cur_aborted
      };

  // read table
  assign read_fields_wr = '{cols: read_cols, to_soft: read_to_soft, soft_slot: read_soft_slot};

  ugr_ram_1r1w #(
      .WIDTH($bits(read_fields_t)),
      .DEPTH(NUM_TAGS)
  ) u_read_fields (
      .clk    (clk),
      .rd_en  (accept && first),
      .rd_addr(in_tag),
      .rd_data(read_fields_rd),
      .wr_en  (read_valid),
      .wr_addr(read_id.tag),
      .wr_data(read_fields_wr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      failed_q <= '0;
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        tag_gen_q[tag] <= '0;
        next_strobe_q[tag] <= '0;
        last_strobe_q[tag] <= '0;
      end
    end else if (read_valid || flush || page_end || end_event) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (read_valid && read_id.tag == TAG_W'(tag)) begin
          outstanding_q[tag] <= 1'b1;
          failed_q[tag] <= 1'b0;
          tag_gen_q[tag] <= read_id.gen;
          next_strobe_q[tag] <= '0;
          last_strobe_q[tag] <= read_strobes - 1'b1;
        end else if (flush) begin
          outstanding_q[tag] <= 1'b0;
        end else if ((page_end || end_event) && cur_tag == TAG_W'(tag)) begin
          if (page_end) begin
            next_strobe_q[tag] <= cur_strobe + 1'b1;
            failed_q[tag] <= !cur_end_read && (failed_q[tag] || page_bad);
          end
          if (end_event) begin
            outstanding_q[tag] <= 1'b0;
          end
        end
      end
    end
  end

  // packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (accept) begin
      in_packet_q <= !sense_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_mode_q <= PKT_SKIP;
    end else if (accept || flush) begin
      pkt_mode_q <= cur_mode;
      if (flush) begin
        pkt_mode_q <= PKT_SKIP;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_tag_q <= '0;
      pkt_strobe_q <= '0;
      pkt_end_read_q <= 1'b0;
      pkt_bad_q <= 1'b0;
      pkt_beat_q <= '0;
    end else if (accept) begin
      pkt_tag_q <= cur_tag;
      pkt_strobe_q <= cur_strobe;
      pkt_end_read_q <= cur_end_read;
      pkt_bad_q <= cur_bad || overrun;
      pkt_beat_q <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_load_q <= 1'b0;
    end else if (accept || fields_load_q) begin
      fields_load_q <= accept && first && !sense_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_valid_q <= 1'b0;
      fields_last_beat_q <= '0;
      fields_to_soft_q <= 1'b0;
      fields_soft_slot_q <= '0;
    end else if ((accept && first) || fields_load_q) begin
      fields_valid_q <= fields_load_q;
      fields_last_beat_q <= cur_last_beat;
      fields_to_soft_q <= cur_to_soft;
      fields_soft_slot_q <= cur_soft_slot;
    end
  end

  // flush: discard everything up to and including the flush marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing_q <= 1'b0;
    end else if (flush || (accept && first && is_flush_marker)) begin
      flushing_q <= flush;
    end
  end

  // map row of the page
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_state_q <= ROW_IDLE;
      row_tag <= '0;
    end else if ((accept && first && new_mode == PKT_WRITE) || row_state_q == ROW_LOAD ||
                 (row_state_q == ROW_WANT && row_gnt)) begin
      if (accept && first && new_mode == PKT_WRITE) begin
        row_state_q <= ROW_WANT;
        row_tag <= in_tag;
      end else if (row_state_q == ROW_LOAD) begin
        row_state_q <= ROW_VALID;
      end else begin
        row_state_q <= ROW_LOAD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_state_q == ROW_LOAD) begin
      row_map_q <= row_data;
    end
  end

  assign row_req = row_state_q == ROW_WANT;

  // A line that completes before the map row of its page is in waits in its slot. A new packet
  // waits until those lines have their banks, so they always take the row of their own page.
  assign sense_tready = top_init_done && slot_count_q != SLOT_COUNT_W'(LINE_SLOTS) &&
      !(first && pending_any);

  // line slots: beat k of a line goes to its own RAM so that a line reads out whole
  for (genvar part = 0; part < BEATS_PER_LINE; part++) begin : g_beat
    ugr_ram_1r1w #(
        .WIDTH(SENSE_DATA_W),
        .DEPTH(LINE_SLOTS)
    ) u_line_part (
        .clk    (clk),
        .rd_en  (pop && slot_ctl_q[rd_ptr_q].line),
        .rd_addr(rd_ptr_q),
        .rd_data(beat_rd_data[part]),
        .wr_en  (accept && cur_mode == PKT_WRITE && beat[BEAT_IN_LINE_W-1:0] == part),
        .wr_addr(wr_ptr_q),
        .wr_data(sense_tdata)
    );
  end

  assign line_data = beat_rd_data;

  assign line_req = slot_count_q != 0 && slot_ctl_q[rd_ptr_q].line && !slot_ctl_q[rd_ptr_q].pending;
  assign line_bank = slot_ctl_q[rd_ptr_q].bank;
  assign line_row = slot_ctl_q[rd_ptr_q].row;
  assign line_tag = slot_ctl_q[rd_ptr_q].tag;
  assign line_merge = slot_ctl_q[rd_ptr_q].merge;
  assign line_first_strobe = slot_ctl_q[rd_ptr_q].first_strobe;
  assign line_soft_slot = slot_ctl_q[rd_ptr_q].soft_slot;
  assign line_col = slot_ctl_q[rd_ptr_q].col;
  assign pop = slot_count_q != 0 && (!slot_ctl_q[rd_ptr_q].line || lane_gnt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else if (push != pop) begin
      slot_count_q <= push ? slot_count_q + 1'b1 : slot_count_q - 1'b1;
    end
  end

  // a flush drops the read ends still queued, because those reads are forgotten
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        slot_ctl_q[slot] <= '0;
      end
    end else if (push || pop || flush || (pending_any && row_state_q == ROW_LOAD)) begin
      for (int slot = 0; slot < LINE_SLOTS; slot++) begin
        if (push && wr_ptr_q == LINE_SLOT_W'(slot)) begin
          slot_valid_q[slot] <= 1'b1;
          slot_ctl_q[slot]   <= push_ctl;
        end else begin
          if (pop && rd_ptr_q == LINE_SLOT_W'(slot)) begin
            slot_valid_q[slot] <= 1'b0;
          end
          if (flush) begin
            slot_ctl_q[slot].event_valid <= 1'b0;
          end
          if (slot_ctl_q[slot].pending) begin
            if (flush) begin
              slot_ctl_q[slot].line <= 1'b0;
              slot_ctl_q[slot].pending <= 1'b0;
            end else if (row_state_q == ROW_LOAD) begin
              slot_ctl_q[slot].pending <= 1'b0;
              slot_ctl_q[slot].bank <= {
                slot_seg[slot][GROUP_W-1:0], slot_ctl_q[slot].col[SEG_OFFSET_W-1:0]
              };
              slot_ctl_q[slot].row <= slot_seg[slot][SEG_W-1:GROUP_W];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LINE_SLOTS; slot++) begin
      slot_seg[slot] = map_entry(row_data, slot_ctl_q[slot].col[COL_W-1:SEG_OFFSET_W]);
    end
  end

  always_comb begin
    pending_any = 1'b0;
    for (int slot = 0; slot < LINE_SLOTS; slot++) begin
      pending_any |= slot_valid_q[slot] && slot_ctl_q[slot].pending;
    end
  end

  // A line still waiting for its map row belongs to a job whose map is not ready, never to the
  // job being released, so it must not hold the release.
  always_comb begin
    drain_busy = 1'b0;
    for (int slot = 0; slot < LINE_SLOTS; slot++) begin
      if (slot_valid_q[slot] && slot_ctl_q[slot].line && !slot_ctl_q[slot].pending &&
          slot_ctl_q[slot].tag == drain_tag) begin
        drain_busy = 1'b1;
      end
    end
  end

  // A read end leaves three cycles after its slot, once the lane has written the line or the
  // merge has written its d word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s1_valid_q <= 1'b0;
      event_s1_q <= '0;
    end else if (pop || event_s1_valid_q) begin
      event_s1_valid_q <= pop && slot_ctl_q[rd_ptr_q].event_valid && !flush;
      event_s1_q <= '{
          tag: slot_ctl_q[rd_ptr_q].tag,
          result: slot_ctl_q[rd_ptr_q].result,
          aborted: slot_ctl_q[rd_ptr_q].aborted
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s2_valid_q <= 1'b0;
      event_s2_q <= '0;
    end else if (event_s1_valid_q || event_s2_valid_q) begin
      event_s2_valid_q <= event_s1_valid_q && !flush;
      event_s2_q <= event_s1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_end_valid <= 1'b0;
      read_end <= '0;
    end else if (event_s2_valid_q || read_end_valid) begin
      read_end_valid <= event_s2_valid_q && !flush;
      read_end <= event_s2_q;
    end
  end

  // error and flush pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= 1'b0;
      malformed <= 1'b0;
      flush_done <= 1'b0;
    end else if (accept || stale || malformed || flush_done) begin
      stale <= accept && first && new_stale;
      malformed <= page_end && page_bad;
      flush_done <= accept && first && flushing_q && is_flush_marker;
    end
  end

endmodule
