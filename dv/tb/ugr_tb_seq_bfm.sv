module ugr_tb_seq_bfm
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
#(
    parameter int unsigned CHAN = 0
) (
    input logic clk,
    input logic block_rst_n,

    input  logic    rd_valid,
    output logic    rd_ready,
    input  rd_req_t rd_data,

    input  logic     rd_cancel_valid,
    output logic     rd_cancel_ready,
    input  read_id_t rd_cancel_id,

    output logic                           sense_tvalid,
    input  logic                           sense_tready,
    output logic        [SENSE_DATA_W-1:0] sense_tdata,
    output read_id_t                       sense_tid,
    output sense_user_t                    sense_tuser,
    output logic                           sense_tlast
);

  // settings
  int                             tr_min = 200;
  int                             tr_max = 400;
  int                             strobe_gap = 0;
  int                             rate_num = 1;
  int                             rate_den = 1;
  int                             gap_pct = 0;
  int                             rd_ready_pct = 100;
  int                             cancel_ready_pct = 100;
  bit                             order_random = 1;
  bit                             hold = 0;
  bit                             hold_soft = 0;
  bit                             pass                       [NUM_TAGS] = '{default: 0};
  bit                             reset_with_block = 1;

  // nand array
  voltage_t                       cells                      [      ];
  int                             wl_base                    [wl_key_t];

  // owed work in acceptance order
  ugr_tb_unit                     owed                       [       $];
  injection_t                     injections                 [       $];

  // the unit on the stream and its remaining beats
  ugr_tb_unit                     current;
  logic        [SENSE_DATA_W-1:0] beat_data                  [       $];
  sense_user_t                    beat_user;
  read_id_t                       beat_id;
  bit                             beat_marker = 0;
  int                             credit = 0;

  // rd port rules since the last block reset
  bit                             need_flush = 0;
  bit                             flush_owed = 0;
  bit                             block_in_reset = 0;
  bit                             read_meets_cancel = 0;
  bit                             read_under_cancel = 0;

  // event trace with +trace_sequencers
  bit                             trace = 0;

  // statistics
  longint                         stall_cycles = 0;
  longint                         beats_sent = 0;
  longint                         idle_empty = 0;
  longint                         idle_waiting = 0;
  longint                         idle_empty_streaming = 0;
  longint                         idle_waiting_streaming = 0;
  longint                         first_beat_cycle = -1;
  longint                         last_beat_cycle = -1;
  int                             pages_sent = 0;
  int                             reads_accepted = 0;
  int                             cancels_accepted = 0;
  int                             markers_sent = 0;
  int                             flushes_done = 0;
  int                             flushes_accepted = 0;

  // page reads at the stated offsets
  task automatic load_array(string dir);
    string        path;
    int           fd;
    int           code;
    int           count;
    int           die;
    int           plane;
    int           block;
    int           wl;
    logic  [15:0] word;
    int           total;

    path = $sformatf("%s/array%0d.idx", dir, CHAN);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("bfm %0d: cannot open %s", CHAN, path));
      return;
    end
    code = $fscanf(fd, "%h\n", count);
    if (code != 1) tb_error($sformatf("bfm %0d: bad header in %s", CHAN, path));
    wl_base.delete();
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%h %h %h %h\n", die, plane, block, wl);
      if (code != 4) begin
        tb_error($sformatf("bfm %0d: bad line %0d in %s", CHAN, i + 2, path));
        break;
      end
      wl_base[{
        die[DIE_W-1:0], plane[PLANE_W-1:0], block[BLOCK_W-1:0], wl[PAGE_W-3:0]
      }] = i * WL_CELLS;
    end
    $fclose(fd);

    path = $sformatf("%s/array%0d.hex", dir, CHAN);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("bfm %0d: cannot open %s", CHAN, path));
      return;
    end
    total = count * WL_CELLS;
    cells = new[total];
    for (int i = 0; i < total; i++) begin
      code = $fscanf(fd, "%h\n", word);
      if (code != 1) begin
        tb_error($sformatf("bfm %0d: %s ends at cell %0d of %0d", CHAN, path, i, total));
        break;
      end
      cells[i] = voltage_t'(word);
    end
    $fclose(fd);
  endtask

  function automatic void sense_page(rd_req_t req, int strobe, int beat_count,
                                     ref logic [SENSE_DATA_W-1:0] beats[$]);
    offsets_t offsets;
    int thresholds[PAGE_LEVELS_MAX];
    int level_total;
    int base;
    wl_key_t key;
    logic [SENSE_DATA_W-1:0] word;

    beats.delete();
    key = wl_key(req.die, req.plane, req.block, req.page);
    if (!wl_base.exists(key)) begin
      tb_error($sformatf(
               "bfm %0d: read of die %0d plane %0d block %0d page %0d is not in the array",
               CHAN,
               req.die,
               req.plane,
               req.block,
               req.page
               ));
      base = -1;
    end else begin
      base = wl_base[key];
    end
    offsets = strobe_offsets(req.offsets, strobe, int'(req.strobes), int'(req.step));
    sense_thresholds(int'(req.ptype), offsets, thresholds, level_total);

    for (int k = 0; k < beat_count; k++) begin
      for (int i = 0; i < SENSE_DATA_W; i++) begin
        int n = k * SENSE_DATA_W + i;
        if (base < 0 || n >= int'(req.cols) * int'(LIFT)) word[i] = 1'b0;
        else word[i] = sense_bit(cells[base+n], thresholds, level_total);
      end
      beats.push_back(word);
    end
  endfunction

  function automatic void configure(int tr_low, int tr_high, int rate_beats, int rate_cycles,
                                    int gap_percent, int rd_percent, int cancel_percent);
    tr_min = tr_low;
    tr_max = tr_high;
    rate_num = rate_beats;
    rate_den = rate_cycles;
    gap_pct = gap_percent;
    rd_ready_pct = rd_percent;
    cancel_ready_pct = cancel_percent;
  endfunction

  function automatic void set_tr(int tr_low, int tr_high);
    tr_min = tr_low;
    tr_max = tr_high;
  endfunction

  function automatic void inject(tag_t tag, inj_kind_e kind, int arg = 0);
    injection_t item;
    item.tag  = tag;
    item.kind = kind;
    item.arg  = arg;
    injections.push_back(item);
  endfunction

  function automatic int outstanding();
    return owed.size();
  endfunction

  function automatic bit has_ready_unit();
    foreach (owed[i]) begin
      if (owed[i].kind != UNIT_READ || owed[i].cancel_seen ||
          (cycle >= owed[i].ready_cycle && owed[i].inj != INJ_HANG &&
           owed[i].inj != INJ_HANG_DEAF && !owed[i].zombie))
        return 1;
    end
    return 0;
  endfunction

  // a page of a read the block never issued
  function automatic void stray_page(tag_t tag);
    ugr_tb_unit stray = new();
    stray.kind = UNIT_STALE;
    stray.req = '0;
    stray.req.strobes = 3'd1;
    stray.req.cols = COL_W'(page_cols);
    stray.id = '{gen: '0, tag: tag};
    stray.era = era;
    stray.ready_cycle = cycle;
    stray.inj = INJ_NONE;
    stray.stray = 1;
    owed.push_back(stray);
  endfunction

  // A sequencer reset drops everything it owes. A beat already presented stays until it is
  // taken, so the stream rules hold, and the block discards it before the flush marker.
  function automatic void sequencer_reset();
    foreach (owed[i]) release_read(owed[i]);
    owed.delete();
    current = null;
    beat_data.delete();
  endfunction

  function automatic void release_read(ugr_tb_unit unit);
    int t;
    if (unit.kind != UNIT_READ || unit.era != era || unit.detached) return;
    t = int'(unit.id.tag);
    if (read_busy[t] && read_busy_id[t] == unit.id && read_busy_chan[t] == CHAN) read_busy[t] = 0;
    unit.detached = 1;
  endfunction

  function automatic void remove_unit(ugr_tb_unit unit);
    foreach (owed[i]) begin
      if (owed[i] == unit) begin
        owed.delete(i);
        return;
      end
    end
  endfunction

  // rd port
  function automatic void accept_read(rd_req_t req);
    ugr_tb_unit unit;
    ugr_tb_unit stale;
    int t;

    unit = new();
    unit.req = req;
    unit.id = req.id;
    unit.era = era;
    unit.accept_cycle = cycle;
    unit.strobe_next = 0;
    unit.inj = INJ_NONE;

    if (req.cmd == RD_FLUSH) begin
      unit.kind = UNIT_FLUSH;
      if (req.id != '0 || req.die != '0 || req.plane != '0 || req.block != '0 ||
          req.page != '0 || req.ptype != '0 || req.offsets != '0 || req.strobes != '0 ||
          req.step != '0)
        tb_error($sformatf("bfm %0d: FLUSH with nonzero fields %p", CHAN, req));
      // reads that would never end are dropped, the rest are delivered before the marker
      foreach (owed[i]) release_read(owed[i]);
      for (int i = owed.size() - 1; i >= 0; i--) begin
        if (owed[i].kind == UNIT_READ && !owed[i].cancel_seen &&
            (owed[i].inj == INJ_HANG || owed[i].zombie))
          owed.delete(i);
      end
      flushes_accepted++;
      need_flush = 0;
      flush_owed = 1;
      owed.push_back(unit);
      return;
    end

    unit.kind = UNIT_READ;
    reads_accepted++;
    if (trace)
      $display(
          "trace %0d bfm %0d accept READ %0d.%0d, owed %0d",
          cycle,
          CHAN,
          req.id.gen,
          req.id.tag,
          owed.size()
      );
    t = int'(req.id.tag);
    if (need_flush) tb_error($sformatf("bfm %0d: READ of tag %0d before the first FLUSH", CHAN, t));
    else if (flush_owed)
      tb_error($sformatf("bfm %0d: READ of tag %0d before the flush marker returned", CHAN, t));
    if (!(req.strobes inside {3'd1, 3'd2, 3'd4, 3'd6}))
      tb_error($sformatf("bfm %0d: READ of tag %0d with strobe count %0d", CHAN, t, req.strobes));
    if (req.ptype != req.page[1:0])
      tb_error($sformatf(
               "bfm %0d: READ of tag %0d with ptype %0d on page %0d", CHAN, t, req.ptype, req.page
               ));
    if (read_busy[t])
      tb_error($sformatf(
               "bfm %0d: READ %0d.%0d while read %0d.%0d of the tag is owed on channel %0d",
               CHAN,
               req.id.gen,
               t,
               read_busy_id[t].gen,
               t,
               read_busy_chan[t]
               ));
    if (gen_seen[t] && req.id.gen != gen_last[t] + 1'b1)
      tb_error(
          $sformatf(
          "bfm %0d: READ of tag %0d with generation %0d after %0d", CHAN, t, req.id.gen, gen_last[t]
          ));
    read_busy[t] = 1;
    read_busy_id[t] = req.id;
    read_busy_chan[t] = CHAN;
    gen_seen[t] = 1;
    gen_last[t] = req.id.gen;
    read_issue_cycle[t] = cycle;
    read_issue_chan[t] = CHAN;
    if (tag_live[t]) begin
      if (job_reads[t].size() == 0) job_first_read[t] = cycle;
      job_reads[t].push_back(req.offsets);
      job_read_cycles[t].push_back(cycle);
    end

    unit.ready_cycle = cycle + random_between(tr_min, tr_max);
    foreach (injections[i]) begin
      if (injections[i].tag == req.id.tag) begin
        unit.inj = injections[i].kind;
        unit.inj_arg = injections[i].arg;
        injections.delete(i);
        break;
      end
    end
    if (unit.inj != INJ_NONE)
      tb_note(
          $sformatf(
          "bfm %0d: read %0d.%0d gets %s %0d", CHAN, req.id.gen, t, unit.inj.name(), unit.inj_arg));
    if (unit.inj == INJ_LATE) unit.ready_cycle += longint'(unit.inj_arg);
    if (unit.inj inside {INJ_SHORT, INJ_LONG, INJ_WRONG_STROBE}) malformed_injected++;

    if (unit.inj == INJ_STALE_BEFORE) begin
      stale = new();
      stale.kind = UNIT_STALE;
      stale.req = req;
      stale.id = '{gen: req.id.gen + 1'b1, tag: req.id.tag};
      stale.era = era;
      stale.ready_cycle = cycle + 1;
      stale.inj = INJ_NONE;
      stale_injected++;
      owed.push_back(stale);
      unit.ready_cycle += longint'(unit.inj_arg);
    end
    owed.push_back(unit);
  endfunction

  function automatic void accept_cancel(read_id_t id);
    cancels_accepted++;
    foreach (owed[i]) begin
      if (owed[i].kind == UNIT_READ && owed[i].id == id &&
          (!owed[i].detached || owed[i].zombie) && !owed[i].cancel_seen &&
          owed[i].inj != INJ_HANG_DEAF) begin
        owed[i].cancel_seen = 1;
        return;
      end
    end
  endfunction

  // stream scheduling
  function automatic bit unit_can_start(ugr_tb_unit unit);
    case (unit.kind)
      UNIT_FLUSH: return 1;
      UNIT_STALE: return cycle >= unit.ready_cycle;
      default: begin
        if (unit.inj == INJ_HANG_DEAF) return 0;
        if (unit.cancel_seen) return 1;
        if (unit.zombie) return 0;
        if (unit.inj == INJ_HANG) return 0;
        return cycle >= unit.ready_cycle + longint'(unit.strobe_next) * strobe_gap;
      end
    endcase
  endfunction

  // a soft read whose tR has passed, held back by hold_soft
  function automatic bit has_ready_soft();
    foreach (owed[i]) begin
      if (owed[i].kind == UNIT_READ && owed[i].req.strobes > 3'd1 && !owed[i].cancel_seen &&
          owed[i].strobe_next == 0 && cycle >= owed[i].ready_cycle)
        return 1;
    end
    return 0;
  endfunction

  function automatic ugr_tb_unit pick_unit();
    ugr_tb_unit candidates[$];
    foreach (owed[i]) begin
      if (hold && owed[i].kind != UNIT_FLUSH &&
          !(owed[i].kind == UNIT_READ && pass[owed[i].id.tag]))
        continue;
      if (hold_soft && owed[i].kind == UNIT_READ && owed[i].req.strobes > 3'd1 &&
          !owed[i].cancel_seen)
        continue;
      // a flush goes only once everything older has ended
      if (owed[i].kind == UNIT_FLUSH) begin
        if (i == 0) candidates.push_back(owed[i]);
        break;
      end
      if (unit_can_start(owed[i])) candidates.push_back(owed[i]);
    end
    if (candidates.size() == 0) return null;
    if (!order_random) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void start_unit(ugr_tb_unit unit);
    int beat_count;
    current = unit;
    if (trace)
      $display(
          "trace %0d bfm %0d start %s %0d.%0d strobe %0d, ready since %0d, owed %0d",
          cycle,
          CHAN,
          unit.kind.name(),
          unit.id.gen,
          unit.id.tag,
          unit.strobe_next,
          unit.ready_cycle,
          owed.size()
      );
    beat_marker = 0;
    beat_id = unit.id;
    if (unit.kind == UNIT_FLUSH) begin
      beat_marker = 1;
      beat_user   = '{kind: SENSE_FLUSH, strobe: '0};
      beat_data.delete();
      beat_data.push_back('0);
      return;
    end
    if (unit.kind == UNIT_READ && unit.cancel_seen) begin
      beat_marker = 1;
      beat_user   = '{kind: SENSE_CANCEL, strobe: '0};
      beat_data.delete();
      beat_data.push_back('0);
      return;
    end
    beat_count = int'(unit.req.cols) * BEATS_PER_COL;
    beat_user  = '{kind: SENSE_PAGE, strobe: STROBE_W'(unit.strobe_next)};
    if (unit.kind == UNIT_READ && unit.strobe_next == 0) begin
      case (unit.inj)
        INJ_SHORT: beat_count -= unit.inj_arg;
        INJ_LONG: beat_count += unit.inj_arg;
        INJ_WRONG_STROBE: beat_user.strobe = STROBE_W'(unit.strobe_next + 1);
        default: ;
      endcase
    end
    if (beat_count < 1) beat_count = 1;
    if (unit.stray) begin
      beat_data.delete();
      repeat (beat_count) beat_data.push_back({$urandom(), $urandom()});
      return;
    end
    sense_page(unit.req, unit.strobe_next, beat_count, beat_data);
  endfunction

  // the last beat of the current unit was taken
  function automatic void finish_unit();
    ugr_tb_unit unit = current;
    ugr_tb_unit stale;
    int t = int'(unit.id.tag);
    current = null;

    case (unit.kind)
      UNIT_FLUSH: begin
        flushes_done++;
        if (unit.era == era) flush_owed = 0;
        remove_unit(unit);
      end
      UNIT_STALE: remove_unit(unit);
      default: begin
        if (beat_marker) begin
          markers_sent++;
        end else begin
          pages_sent++;
          unit.strobe_next++;
          if (unit.strobe_next < int'(unit.req.strobes)) return;
        end
        if (unit.era == era && !unit.detached) begin
          if (reads_done[t] == 0) first_read_end[t] = cycle;
          reads_done[t]++;
          job_last_event[t] = cycle;
        end
        release_read(unit);

        // A single page with a wrong strobe index may leave the read open at the block, which
        // then cancels it, so the read stays to answer a cancel with a marker.
        if (unit.inj == INJ_WRONG_STROBE && !beat_marker && !unit.zombie) begin
          unit.zombie = 1;
          return;
        end
        remove_unit(unit);
        if (unit.inj == INJ_STALE_AFTER && !beat_marker) begin
          stale = new();
          stale.kind = UNIT_STALE;
          stale.req = unit.req;
          stale.req.strobes = 3'd1;
          stale.id = unit.id;
          stale.era = era;
          stale.ready_cycle = cycle + longint'(unit.inj_arg);
          stale.inj = INJ_NONE;
          stale_injected++;
          owed.push_back(stale);
        end
      end
    endcase
  endfunction

  function automatic void drive_next_beat();
    if (current == null) begin
      current = pick_unit();
      if (current == null) return;
      start_unit(current);
    end
    if (credit < rate_den) return;
    if (gap_pct > 0 && $urandom_range(99) < gap_pct) return;
    credit -= rate_den;
    sense_tvalid <= 1'b1;
    sense_tdata <= beat_data.pop_front();
    sense_tid <= beat_id;
    sense_tuser <= beat_user;
    sense_tlast <= (beat_data.size() == 0);
  endfunction

  initial begin
    rd_ready = 1'b0;
    rd_cancel_ready = 1'b0;
    sense_tvalid = 1'b0;
    sense_tdata = '0;
    sense_tid = '0;
    sense_tuser = '0;
    sense_tlast = 1'b0;
    need_flush = 1;
    flush_owed = 0;
    credit = 0;
    current = null;
    trace = $test$plusargs("trace_sequencers");

    forever begin
      @(posedge clk);

      // block reset
      if (!block_rst_n) begin
        if (!block_in_reset) begin
          need_flush = 1;
          flush_owed = 0;
          if (reset_with_block) begin
            sequencer_reset();
            sense_tvalid <= 1'b0;
          end
        end
        block_in_reset = 1;
      end else begin
        block_in_reset = 0;
      end

      // a READ presented while a cancel of its id waits, reported once
      read_meets_cancel = rd_valid && rd_data.cmd == RD_READ && rd_cancel_valid &&
          rd_data.id == rd_cancel_id;
      if (read_meets_cancel && !read_under_cancel)
        tb_error($sformatf(
                 "bfm %0d: READ %0d.%0d presented while a cancel of its id waits",
                 CHAN,
                 rd_data.id.gen,
                 rd_data.id.tag
                 ));
      read_under_cancel = read_meets_cancel && !rd_ready;

      // transfers at this edge
      if (rd_valid && rd_ready) accept_read(rd_data);
      if (rd_cancel_valid && rd_cancel_ready) accept_cancel(rd_cancel_id);
      if (sense_tvalid && !sense_tready) begin
        stall_cycles++;
        if (trace)
          $display(
              "trace %0d bfm %0d stall on %0d.%0d strobe %0d, %0d beats left",
              cycle,
              CHAN,
              sense_tid.gen,
              sense_tid.tag,
              sense_tuser.strobe,
              beat_data.size()
          );
      end
      if (sense_tvalid && sense_tready) begin
        beats_sent++;
        if (sense_tuser.kind == SENSE_PAGE) begin
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          idle_empty_streaming = idle_empty;
          idle_waiting_streaming = idle_waiting;
        end
        sense_tvalid <= 1'b0;
        if (current != null && beat_data.size() == 0 && sense_tlast) finish_unit();
      end

      // next beat
      // credit up to one beat plus a fraction, so a streaming page keeps the exact rate
      credit = (credit + rate_num > rate_den + rate_num - 1) ? rate_den + rate_num - 1 :
          credit + rate_num;
      if (!sense_tvalid || sense_tready) drive_next_beat();
      if (current == null && first_beat_cycle >= 0) begin
        if (owed.size() == 0) idle_empty++;
        else idle_waiting++;
      end

      rd_ready <= ($urandom_range(99) < rd_ready_pct);
      rd_cancel_ready <= ($urandom_range(99) < cancel_ready_pct);
    end
  end

endmodule
