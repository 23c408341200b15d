module ugr_tb_selftest;
  import ugr_pkg::*;
  import ugr_tb_pkg::*;

  typedef struct {
    read_id_t                id;
    sense_kind_e             kind;
    int                      strobe;
    logic [SENSE_DATA_W-1:0] beats[$];
  } page_t;

  typedef struct {
    rd_req_t req;
    logic [SENSE_DATA_W-1:0] beats[$];
  } sense_read_t;

  logic clk;
  logic rst_n;

  logic rd_valid;
  logic rd_ready;
  rd_req_t rd_data;
  logic rd_cancel_valid;
  logic rd_cancel_ready;
  read_id_t rd_cancel_id;
  logic sense_tvalid;
  logic sense_tready;
  logic [SENSE_DATA_W-1:0] sense_tdata;
  read_id_t sense_tid;
  sense_user_t sense_tuser;
  logic sense_tlast;

  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  string case_dir;
  page_t pages[$];
  page_t building;
  bit building_open;
  int tready_pct = 70;
  logic [AXI_DATA_W-1:0] model_mem[logic [AXI_ADDR_W-1:0]];
  int b_seen;
  int b_errors;

  logic [NUM_CHANS-1:0] cpl_valid;
  logic [NUM_CHANS-1:0] cpl_ready;
  cpl_t [NUM_CHANS-1:0] cpl_data;

  ugr_tb_scoreboard u_sb (
      .clk        (clk),
      .block_rst_n(rst_n),
      .cpl_valid  (cpl_valid),
      .cpl_ready  (cpl_ready),
      .cpl_data   (cpl_data)
  );

  ugr_tb_seq_bfm #(
      .CHAN(0)
  ) u_bfm (
      .clk            (clk),
      .block_rst_n    (rst_n),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .rd_cancel_valid(rd_cancel_valid),
      .rd_cancel_ready(rd_cancel_ready),
      .rd_cancel_id   (rd_cancel_id),
      .sense_tvalid   (sense_tvalid),
      .sense_tready   (sense_tready),
      .sense_tdata    (sense_tdata),
      .sense_tid      (sense_tid),
      .sense_tuser    (sense_tuser),
      .sense_tlast    (sense_tlast)
  );

  ugr_tb_dram u_dram (
      .clk        (clk),
      .block_rst_n(rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awqos  (axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      cycle++;
    end
  end

  // stream monitor with random ready; a source must hold its beat until it is taken
  logic stream_pending;
  logic [SENSE_DATA_W+$bits(read_id_t)+$bits(sense_user_t):0] stream_held;

  always @(posedge clk) begin
    if (stream_pending && !sense_tvalid) tb_error("sense_tvalid fell before the beat was taken");
    if (stream_pending && sense_tvalid &&
        stream_held != {sense_tdata, sense_tid, sense_tuser, sense_tlast})
      tb_error("sense beat changed before it was taken");
    if (sense_tvalid && sense_tready) begin
      if (!building_open) begin
        building.id = sense_tid;
        building.kind = sense_tuser.kind;
        building.strobe = int'(sense_tuser.strobe);
        building.beats.delete();
        building_open = 1;
      end
      building.beats.push_back(sense_tdata);
      if (sense_tlast) begin
        pages.push_back(building);
        building_open = 0;
      end
    end
    stream_pending <= sense_tvalid && !sense_tready;
    stream_held <= {sense_tdata, sense_tid, sense_tuser, sense_tlast};
    sense_tready <= ($urandom_range(99) < tready_pct);
  end

  // block side of the rd and cancel ports
  task automatic issue(rd_req_t req);
    @(posedge clk);
    rd_valid <= 1'b1;
    rd_data  <= req;
    do @(posedge clk); while (!rd_ready);
    rd_valid <= 1'b0;
  endtask

  task automatic cancel(read_id_t id);
    @(posedge clk);
    rd_cancel_valid <= 1'b1;
    rd_cancel_id <= id;
    do @(posedge clk); while (!rd_cancel_ready);
    rd_cancel_valid <= 1'b0;
  endtask

  function automatic rd_req_t flush_request();
    rd_req_t req = '0;
    req.cmd = RD_FLUSH;
    return req;
  endfunction

  function automatic rd_req_t read_request(tag_t tag, logic [GEN_W-1:0] gen, int strobes);
    rd_req_t req = '0;
    req.cmd = RD_READ;
    req.id = '{gen: gen, tag: tag};
    req.block = 5;
    req.page = 4 * 1 + 2;
    req.ptype = 2;
    req.cols = COL_W'(page_cols);
    req.strobes = STROBE_W'(strobes);
    req.step = 8'd10;
    return req;
  endfunction

  task automatic wait_pages(int count, longint limit = 100_000);
    longint start = cycle;
    while (pages.size() < count && cycle - start < limit) @(posedge clk);
    if (pages.size() < count)
      tb_error($sformatf("%0d pages arrived, waited for %0d", pages.size(), count));
  endtask

  task automatic expect_quiet(int cycles);
    int count_before = pages.size();
    repeat (cycles) @(posedge clk);
    if (pages.size() != count_before || building_open)
      tb_error($sformatf("%0d unexpected pages or beats", pages.size() - count_before));
  endtask

  function automatic void expect_page(page_t page, sense_kind_e kind, read_id_t id, int strobe,
                                      int beats, string what);
    if (page.kind != kind || page.id != id || page.strobe != strobe || page.beats.size() != beats)
      tb_error($sformatf(
               "%s: got %s id %0d.%0d strobe %0d with %0d beats, expected %s %0d.%0d %0d %0d",
               what,
               page.kind.name(),
               page.id.gen,
               page.id.tag,
               page.strobe,
               page.beats.size(),
               kind.name(),
               id.gen,
               id.tag,
               strobe,
               beats
               ));
  endfunction

  // pages sensed by the model
  task automatic check_sensing();
    int fd;
    int code;
    int count;
    hex_field_t f[$];
    hex_field_t word[$];
    sense_read_t reads[$];
    sense_read_t item;
    int beats = page_cols * BEATS_PER_COL;
    int expected_pages = 0;
    int seen[int];

    fd = $fopen({case_dir, "/sense.txt"}, "r");
    if (fd == 0) begin
      tb_error("cannot open sense.txt");
      return;
    end
    if (read_hex_row(fd, f) != 1) begin
      tb_error("sense.txt: no read count");
      $fclose(fd);
      return;
    end
    count = int'(f[0]);
    for (int r = 0; r < count; r++) begin
      code = read_hex_row(fd, f);
      if (code != 11) begin
        tb_error($sformatf("sense.txt read %0d: %0d fields", r, code));
        break;
      end
      item.req = '0;
      item.req.cmd = RD_READ;
      item.req.id = '{gen: GEN_W'(r), tag: tag_t'(r)};
      item.req.die = DIE_W'(f[0]);
      item.req.plane = PLANE_W'(f[1]);
      item.req.block = BLOCK_W'(f[2]);
      item.req.page = PAGE_W'(f[3]);
      item.req.ptype = PTYPE_W'(f[4]);
      item.req.cols = COL_W'(page_cols);
      item.req.offsets = {f[8][7:0], f[7][7:0], f[6][7:0], f[5][7:0]};
      item.req.strobes = STROBE_W'(f[9]);
      item.req.step = STROBE_STEP_W'(f[10]);
      item.beats.delete();
      for (int k = 0; k < int'(f[9]) * beats; k++) begin
        if (read_hex_row(fd, word) != 1) begin
          tb_error($sformatf("sense.txt read %0d beat %0d: not one field", r, k));
          break;
        end
        item.beats.push_back(SENSE_DATA_W'(word[0]));
      end
      reads.push_back(item);
      expected_pages += int'(f[9]);
    end
    $fclose(fd);

    // every read issued at once, so pages of different reads come back out of order
    pages.delete();
    foreach (reads[r]) issue(reads[r].req);
    wait_pages(expected_pages, 400_000);
    foreach (pages[p]) begin
      int r = int'(pages[p].id.tag);
      int strobe = seen.exists(r) ? seen[r] : 0;
      if (pages[p].kind != SENSE_PAGE || r >= reads.size() || pages[p].id != reads[r].req.id) begin
        tb_error($sformatf(
                 "page %0d: %s with id %0d.%0d",
                 p,
                 pages[p].kind.name(),
                 pages[p].id.gen,
                 pages[p].id.tag
                 ));
        continue;
      end
      if (pages[p].strobe != strobe)
        tb_error($sformatf("read %0d: strobe %0d arrived, expected %0d", r, pages[p].strobe, strobe
                 ));
      if (pages[p].beats.size() != beats)
        tb_error($sformatf("read %0d strobe %0d: %0d beats", r, strobe, pages[p].beats.size()));
      for (int k = 0; k < beats && k < pages[p].beats.size(); k++) begin
        if (pages[p].beats[k] !== reads[r].beats[strobe*beats+k]) begin
          tb_error($sformatf(
                   "read %0d strobe %0d beat %0d: %h, model %h",
                   r,
                   strobe,
                   k,
                   pages[p].beats[k],
                   reads[r].beats[strobe*beats+k]
                   ));
          break;
        end
      end
      seen[r] = strobe + 1;
    end
    if (u_bfm.pages_sent != expected_pages) tb_error("page count differs");
  endtask

  // cancels, flush order and faults
  task automatic check_protocol();
    int beats = page_cols * BEATS_PER_COL;
    read_id_t id;

    // cancel before the page starts: one marker and nothing else
    pages.delete();
    u_bfm.tr_min = 5000;
    u_bfm.tr_max = 5000;
    issue(read_request(40, 1, 1));
    repeat (20) @(posedge clk);
    cancel('{gen: 1, tag: 40});
    wait_pages(1);
    expect_page(pages[0], SENSE_CANCEL, '{gen: 1, tag: 40}, 0, 1, "cancel before start");
    cancel('{gen: 1, tag: 40});
    expect_quiet(6000);

    // cancel in the middle of strobe 0 of four: the page finishes, then the marker
    pages.delete();
    u_bfm.tr_min = 10;
    u_bfm.tr_max = 10;
    issue(read_request(41, 2, 4));
    while (!(sense_tvalid && sense_tuser.kind == SENSE_PAGE)) @(posedge clk);
    repeat (30) @(posedge clk);
    cancel('{gen: 2, tag: 41});
    wait_pages(2);
    expect_page(pages[0], SENSE_PAGE, '{gen: 2, tag: 41}, 0, beats, "cancel mid page");
    expect_page(pages[1], SENSE_CANCEL, '{gen: 2, tag: 41}, 0, 1, "cancel mid page marker");
    expect_quiet(2000);

    // a flush marker comes after everything older
    pages.delete();
    u_bfm.tr_min = 300;
    u_bfm.tr_max = 900;
    issue(read_request(42, 0, 2));
    issue(read_request(43, 3, 1));
    issue(flush_request());
    wait_pages(4);
    expect_page(pages[3], SENSE_FLUSH, '0, 0, 1, "flush last");

    // malformed, late and stale pages
    pages.delete();
    u_bfm.tr_min = 50;
    u_bfm.tr_max = 50;
    u_bfm.inject(44, INJ_SHORT, 3);
    u_bfm.inject(45, INJ_LONG, 2);
    u_bfm.inject(46, INJ_WRONG_STROBE);
    u_bfm.inject(47, INJ_STALE_AFTER, 100);
    u_bfm.inject(48, INJ_STALE_BEFORE, 500);
    u_bfm.order_random = 0;
    issue(read_request(44, 0, 1));
    wait_pages(1);
    expect_page(pages[0], SENSE_PAGE, '{gen: 0, tag: 44}, 0, beats - 3, "short page");
    issue(read_request(45, 0, 1));
    wait_pages(2);
    expect_page(pages[1], SENSE_PAGE, '{gen: 0, tag: 45}, 0, beats + 2, "long page");
    issue(read_request(46, 0, 2));
    wait_pages(4);
    expect_page(pages[2], SENSE_PAGE, '{gen: 0, tag: 46}, 1, beats, "wrong strobe");
    expect_page(pages[3], SENSE_PAGE, '{gen: 0, tag: 46}, 1, beats, "strobe after the wrong one");
    issue(read_request(47, 0, 1));
    wait_pages(6);
    expect_page(pages[4], SENSE_PAGE, '{gen: 0, tag: 47}, 0, beats, "page before its stale copy");
    expect_page(pages[5], SENSE_PAGE, '{gen: 0, tag: 47}, 0, beats, "stale copy");
    issue(read_request(48, 2, 1));
    wait_pages(8);
    expect_page(pages[6], SENSE_PAGE, '{gen: 3, tag: 48}, 0, beats, "stale generation first");
    expect_page(pages[7], SENSE_PAGE, '{gen: 2, tag: 48}, 0, beats, "real page after it");

    // a READ presented while a cancel of its id waits is reported once, and the cancel then
    // ends that READ
    pages.delete();
    u_bfm.tr_min = 5000;
    u_bfm.tr_max = 5000;
    u_bfm.cancel_ready_pct = 0;
    errors_expected = 1;
    errors_provoked = 0;
    fork
      cancel('{gen: 2, tag: 51});
      begin
        repeat (4) @(posedge clk);
        issue(read_request(51, 2, 1));
        repeat (20) @(posedge clk);
        u_bfm.cancel_ready_pct = 50;
      end
    join
    errors_expected = 0;
    if (errors_provoked != 1)
      tb_error($sformatf("%0d reports of a READ under a waiting cancel, expected 1", errors_provoked
               ));
    wait_pages(1);
    expect_page(pages[0], SENSE_CANCEL, '{gen: 2, tag: 51}, 0, 1, "READ under a waiting cancel");

    // a hung read answers its cancel; a deaf one waits for a sequencer reset
    pages.delete();
    u_bfm.inject(49, INJ_HANG);
    u_bfm.inject(50, INJ_HANG_DEAF);
    issue(read_request(49, 1, 1));
    issue(read_request(50, 1, 1));
    expect_quiet(3000);
    cancel('{gen: 1, tag: 49});
    cancel('{gen: 1, tag: 50});
    wait_pages(1);
    expect_page(pages[0], SENSE_CANCEL, '{gen: 1, tag: 49}, 0, 1, "hung read cancelled");
    expect_quiet(3000);
    u_bfm.sequencer_reset();
    issue(flush_request());
    wait_pages(2);
    expect_page(pages[1], SENSE_FLUSH, '0, 0, 1, "flush after sequencer reset");
  endtask

  // manager side of the dram
  task automatic axi_write(logic [AXI_ADDR_W-1:0] addr, int len, bit data_first);
    logic [AXI_DATA_W-1:0] data;
    fork
      begin
        if (data_first) repeat (len + 3) @(posedge clk);
        @(posedge clk);
        axi_awvalid <= 1'b1;
        axi_awaddr  <= addr;
        axi_awlen   <= AXI_LEN_W'(len - 1);
        do @(posedge clk); while (!axi_awready);
        axi_awvalid <= 1'b0;
      end
      begin
        for (int k = 0; k < len; k++) begin
          for (int i = 0; i < AXI_DATA_W / 32; i++) data[i*32+:32] = $urandom();
          model_mem[(addr>>WORD_SHIFT)+AXI_ADDR_W'(k)] = data;
          @(posedge clk);
          axi_wvalid <= 1'b1;
          axi_wdata  <= data;
          axi_wlast  <= (k == len - 1);
          do @(posedge clk); while (!axi_wready);
          axi_wvalid <= 1'b0;
        end
      end
    join
  endtask

  task automatic check_dram();
    data_base = 40'h10_0000_0000;
    meta_base = 40'h20_0000_0000;
    u_dram.aw_ready_pct = 40;
    u_dram.w_ready_pct = 50;
    u_dram.b_latency_min = 1;
    u_dram.b_latency_max = 40;
    u_dram.b_valid_delay_pct = 20;
    for (int t = 0; t < 4; t++) clear_tag_writes(t);
    u_dram.inject_error(data_base + 40'h1200, data_base + 40'h1400);

    for (int t = 0; t < 4; t++) begin
      for (int b = 0; b < 8; b++)
      axi_write(data_base + AXI_ADDR_W'(t * DATA_STRIDE + b * 512), 16, (b % 3) == 1);
      axi_write(meta_base + AXI_ADDR_W'(t * META_STRIDE), 1, 0);
    end
    while (b_seen < 36 && cycle < 2_000_000) @(posedge clk);
    if (b_seen != 36) tb_error($sformatf("%0d write responses, expected 36", b_seen));
    if (b_errors != 1) tb_error($sformatf("%0d error responses, expected 1", b_errors));
    for (int t = 0; t < 4; t++) begin
      if (words_written[t] != '1 || word_rewrites[t] != 0 || bursts_open[t] != 0)
        tb_error($sformatf(
                 "tag %0d: written %h rewrites %0d open %0d",
                 t,
                 words_written[t],
                 word_rewrites[t],
                 bursts_open[t]
                 ));
      if (xfer_error_sent[t] != (t == 1)) tb_error($sformatf("tag %0d: error flag wrong", t));
    end
    foreach (model_mem[a]) begin
      if (!dram_mem.exists(a) || dram_mem[a] !== model_mem[a])
        tb_error($sformatf("dram word %h differs", a));
    end

    // a write outside every tag's region is reported
    errors_expected = 1;
    errors_provoked = 0;
    axi_write(data_base + AXI_ADDR_W'(NUM_TAGS * DATA_STRIDE), 16, 0);
    repeat (100) @(posedge clk);
    errors_expected = 0;
    if (errors_provoked != 1) tb_error("a stray write was not reported");
  endtask

  // the scoreboard passes a right completion and reports every wrong field
  task automatic present(int c, cpl_t cpl);
    @(posedge clk);
    cpl_valid[c] <= 1'b1;
    cpl_data[c]  <= cpl;
    do @(posedge clk); while (!cpl_ready[c]);
    cpl_valid[c] <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  function automatic void make_job(int c, int index, tag_t tag, cpl_expect_t exp);
    req_line_t line;
    line.gap = 0;
    line.tag = tag;
    line.req = '0;
    line.req.tag = tag;
    line.flags = '0;
    while (req_lines[c].size() <= index) begin
      req_lines[c].push_back(line);
      line_state[c].push_back(LINE_WAITING);
    end
    line_state[c][index] = LINE_LIVE;
    tag_live[tag] = 1;
    tag_claimed[tag] = 1;
    job_chan[tag] = c;
    job_index[tag] = index;
    in_flight++;
    job_accept_cycle[tag] = cycle;
    job_first_read[tag]   = cycle;
    job_reads[tag].delete();
    job_reads[tag].push_back('0);
    job_reads[tag].push_back(exp.offsets);
    abort_class[tag] = ABORT_NOT_IN_FLIGHT;
    u_sb.expects[c][index].delete();
    u_sb.expects[c][index].push_back(exp);
    u_sb.model_reads[c][u_sb.read_key(index, exp.epoch)].delete();
    u_sb.model_reads[c][u_sb.read_key(index, exp.epoch)].push_back('0);
    u_sb.model_reads[c][u_sb.read_key(index, exp.epoch)].push_back(exp.offsets);
  endfunction

  task automatic check_scoreboard();
    cpl_expect_t exp;
    cpl_t cpl;
    int provoked;
    logic [AXI_ADDR_W-1:0] addr;

    exp.chan = 2;
    exp.index = 0;
    exp.tag = 9;
    exp.status = CPL_RETRY;
    exp.corrected_bits = 17;
    exp.iterations = 3;
    exp.steps = 2;
    exp.offsets = {8'sd4, -8'sd3, 8'sd2, -8'sd1};
    exp.epoch = 1;
    exp.flags = '0;
    exp.image = 0;
    exp.care = 8'hff;
    cpl = '{
        tag: 9,
        status: CPL_RETRY,
        corrected_bits: 17,
        iterations: 3,
        steps: 2,
        final_offsets: exp.offsets,
        epoch: 1,
        flags: '0
    };

    // dram holds the image of tag 9
    clear_tag_writes(9);
    for (int w = 0; w < IMAGE_WORDS; w++) begin
      addr = (w < USER_WORDS) ? data_base + AXI_ADDR_W'(9 * DATA_STRIDE + w * 32) :
          meta_base + AXI_ADDR_W'(9 * META_STRIDE);
      u_sb.images[w] = {8{$urandom()}};
      dram_mem[addr>>WORD_SHIFT] = u_sb.images[w];
    end
    words_written[9] = '1;

    swaps.delete();
    epoch_known = 0;
    note_swap(cycle, cycle);
    make_job(2, 0, 9, exp);
    present(2, cpl);
    if (u_sb.mismatches != 0 || errors != 0) tb_error("a right completion was reported");
    if (tag_live[9] || line_state[2][0] != LINE_DONE) tb_error("the job was not retired");

    // one fault at a time, each reported once
    errors_expected = 1;
    for (int fault = 0; fault < 15; fault++) begin
      cpl_t wrong = cpl;
      errors_provoked = 0;
      provoked = u_sb.mismatches;
      make_job(2, 1 + fault, 9, exp);
      case (fault)
        0: wrong.status = CPL_SOFT;
        1: wrong.corrected_bits = 16;
        2: wrong.iterations = 4;
        3: wrong.steps = 1;
        4: wrong.final_offsets[2] = 8'sd5;
        5: wrong.epoch = 2;
        6: wrong.flags.sense_error = 1'b1;
        7: dram_mem[(data_base+AXI_ADDR_W'(9*DATA_STRIDE+64*32))>>WORD_SHIFT] = '0;
        9: job_reads[9][1][0] = 8'sd7;
        10: begin
          exp.epoch = 2;
          u_sb.expects[2][1+fault].push_back(exp);
          exp.epoch = 1;
          wrong.epoch = 2;
          wrong.status = CPL_ABORTED;
        end
        11: wrong.flags.stripe_error = 1'b1;
        12: wrong.flags.parity_assist = 1'b1;
        14: wrong.flags.calibrated = 1'b1;
        13: begin
          wrong.status = CPL_PARITY;
          wrong.corrected_bits = '0;
          wrong.iterations = '0;
          wrong.steps = '0;
          wrong.final_offsets = '0;
        end
        default: wrong.tag = 10;
      endcase
      present(2, wrong);
      if (fault == 7)
        dram_mem[(data_base+AXI_ADDR_W'(9*DATA_STRIDE+64*32))>>WORD_SHIFT] = u_sb.images[64];
      if (errors_provoked == 0) begin
        errors_expected = 0;
        tb_error($sformatf("scoreboard fault %0d went unreported", fault));
        errors_expected = 1;
      end
      if (fault == 8) begin
        tag_live[9] = 0;
        in_flight--;
      end
    end
    errors_expected = 0;
  endtask

  always @(posedge clk) begin
    if (axi_bvalid && axi_bready) begin
      b_seen++;
      if (axi_bresp != AXI_RESP_OKAY) b_errors++;
    end
    axi_bready <= ($urandom_range(99) < 60);
  end

  initial begin
    rst_n = 1'b0;
    stream_pending = 1'b0;
    cpl_valid = '0;
    cpl_data = '0;
    rd_valid = 1'b0;
    rd_data = '0;
    rd_cancel_valid = 1'b0;
    rd_cancel_id = '0;
    axi_awid = '0;
    axi_awaddr = '0;
    axi_awlen = '0;
    axi_awsize = 3'(WORD_SHIFT);
    axi_awburst = AXI_BURST_INCR;
    axi_awlock = 1'b0;
    axi_awcache = AXI_CACHE_WRITE;
    axi_awprot = '0;
    axi_awqos = '0;
    axi_awvalid = 1'b0;
    axi_wdata = '0;
    axi_wstrb = '1;
    axi_wlast = 1'b0;
    axi_wvalid = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "case";
    u_bfm.load_array(case_dir);
    u_bfm.rd_ready_pct = 50;
    u_bfm.cancel_ready_pct = 50;
    u_bfm.gap_pct = 20;
    u_bfm.tr_min = 100;
    u_bfm.tr_max = 4000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    issue(flush_request());
    wait_pages(1);
    expect_page(pages[0], SENSE_FLUSH, '0, 0, 1, "first flush");

    check_sensing();
    check_protocol();
    check_dram();
    u_sb.cpl_ready_pct = 50;
    check_scoreboard();

    if (errors == 0) $display("PASS selftest");
    else $display("FAIL selftest: %0d errors", errors);
    $finish;
  end

endmodule
