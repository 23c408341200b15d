module ugr_tb_harness
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
();

  localparam realtime CLOCK_HALF_PERIOD = 1.111ns;

  logic                                           clk;
  logic                                           rst_n;

  logic        [APB_ADDR_W-1:0]                   apb_paddr;
  logic                                           apb_psel;
  logic                                           apb_penable;
  logic                                           apb_pwrite;
  logic        [APB_DATA_W-1:0]                   apb_pwdata;
  logic        [APB_STRB_W-1:0]                   apb_pstrb;
  logic        [           2:0]                   apb_pprot;
  logic                                           apb_pready;
  logic        [APB_DATA_W-1:0]                   apb_prdata;
  logic                                           apb_pslverr;
  logic                                           irq;

  logic        [ NUM_CHANS-1:0]                   req_valid;
  logic        [ NUM_CHANS-1:0]                   req_ready;
  req_t        [ NUM_CHANS-1:0]                   req_data;
  logic        [ NUM_CHANS-1:0]                   cpl_valid;
  logic        [ NUM_CHANS-1:0]                   cpl_ready;
  cpl_t        [ NUM_CHANS-1:0]                   cpl_data;

  logic        [ NUM_CHANS-1:0]                   rd_valid;
  logic        [ NUM_CHANS-1:0]                   rd_ready;
  rd_req_t     [ NUM_CHANS-1:0]                   rd_data;
  logic        [ NUM_CHANS-1:0]                   rd_cancel_valid;
  logic        [ NUM_CHANS-1:0]                   rd_cancel_ready;
  read_id_t    [ NUM_CHANS-1:0]                   rd_cancel_id;

  logic        [ NUM_CHANS-1:0]                   sense_tvalid;
  logic        [ NUM_CHANS-1:0]                   sense_tready;
  logic        [ NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata;
  read_id_t    [ NUM_CHANS-1:0]                   sense_tid;
  sense_user_t [ NUM_CHANS-1:0]                   sense_tuser;
  logic        [ NUM_CHANS-1:0]                   sense_tlast;

  logic        [  AXI_ID_W-1:0]                   axi_awid;
  logic        [AXI_ADDR_W-1:0]                   axi_awaddr;
  logic        [ AXI_LEN_W-1:0]                   axi_awlen;
  logic        [           2:0]                   axi_awsize;
  logic        [           1:0]                   axi_awburst;
  logic                                           axi_awlock;
  logic        [           3:0]                   axi_awcache;
  logic        [           2:0]                   axi_awprot;
  logic        [           3:0]                   axi_awqos;
  logic                                           axi_awvalid;
  logic                                           axi_awready;
  logic        [AXI_DATA_W-1:0]                   axi_wdata;
  logic        [AXI_STRB_W-1:0]                   axi_wstrb;
  logic                                           axi_wlast;
  logic                                           axi_wvalid;
  logic                                           axi_wready;
  logic        [  AXI_ID_W-1:0]                   axi_bid;
  logic        [           1:0]                   axi_bresp;
  logic                                           axi_bvalid;
  logic                                           axi_bready;

  // watchdog settings
  longint                                         max_cycles = 2_000_000;
  longint                                         idle_limit = 200_000;
  longint                                         last_progress = 0;
  bit                                             done = 0;

  // clock and cycle count; the count moves on the falling edge so every model samples one value
  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_HALF_PERIOD) clk = 1'b1;
      #(CLOCK_HALF_PERIOD) clk = 1'b0;
      cycle++;
    end
  end

  ugr_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_data(req_data),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_data(cpl_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data),
      .rd_cancel_valid(rd_cancel_valid),
      .rd_cancel_ready(rd_cancel_ready),
      .rd_cancel_id(rd_cancel_id),
      .sense_tvalid(sense_tvalid),
      .sense_tready(sense_tready),
      .sense_tdata(sense_tdata),
      .sense_tid(sense_tid),
      .sense_tuser(sense_tuser),
      .sense_tlast(sense_tlast),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awqos(axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

  bind ugr_top ugr_tb_chk u_tb_chk (.*);

  ugr_tb_apb u_apb (
      .clk        (clk),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr)
  );

  ugr_tb_req u_req (
      .clk        (clk),
      .block_rst_n(rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_data   (req_data)
  );

  ugr_tb_scoreboard u_sb (
      .clk        (clk),
      .block_rst_n(rst_n),
      .cpl_valid  (cpl_valid),
      .cpl_ready  (cpl_ready),
      .cpl_data   (cpl_data)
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

  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_seq
    ugr_tb_seq_bfm #(
        .CHAN(c)
    ) u_bfm (
        .clk            (clk),
        .block_rst_n    (rst_n),
        .rd_valid       (rd_valid[c]),
        .rd_ready       (rd_ready[c]),
        .rd_data        (rd_data[c]),
        .rd_cancel_valid(rd_cancel_valid[c]),
        .rd_cancel_ready(rd_cancel_ready[c]),
        .rd_cancel_id   (rd_cancel_id[c]),
        .sense_tvalid   (sense_tvalid[c]),
        .sense_tready   (sense_tready[c]),
        .sense_tdata    (sense_tdata[c]),
        .sense_tid      (sense_tid[c]),
        .sense_tuser    (sense_tuser[c]),
        .sense_tlast    (sense_tlast[c])
    );
  end

  // block reset, with the sequencers and the dram kept or reset as set in them
  task automatic reset_block(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    block_reset_seen();
    traffic_go  = 0;
    script_done = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // first access after reset; the block holds it until its initialization ends
  task automatic wait_init(output longint init_cycles);
    logic [APB_DATA_W-1:0] status;
    longint start = cycle;
    u_apb.read(UGR_REG_STATUS, status);
    init_cycles = cycle - start;
    if (!status[UGR_STATUS_INIT_DONE_LSB])
      tb_error($sformatf("STATUS reads %h after the first access completed", status));
  endtask

  task automatic load_case(string dir);
    for (int c = 0; c < NUM_CHANS; c++) begin
      case (c)
        0: g_seq[0].u_bfm.load_array(dir);
        1: g_seq[1].u_bfm.load_array(dir);
        2: g_seq[2].u_bfm.load_array(dir);
        default: g_seq[3].u_bfm.load_array(dir);
      endcase
    end
    u_req.load(dir);
    u_sb.load(dir);
  endtask

  // settings of every sequencer model at once
  function automatic void set_sequencers(int tr_min, int tr_max, int rate_num, int rate_den,
                                         int gap_pct, int rd_ready_pct, int cancel_ready_pct);
    g_seq[0].u_bfm.configure(tr_min, tr_max, rate_num, rate_den, gap_pct, rd_ready_pct,
                             cancel_ready_pct);
    g_seq[1].u_bfm.configure(tr_min, tr_max, rate_num, rate_den, gap_pct, rd_ready_pct,
                             cancel_ready_pct);
    g_seq[2].u_bfm.configure(tr_min, tr_max, rate_num, rate_den, gap_pct, rd_ready_pct,
                             cancel_ready_pct);
    g_seq[3].u_bfm.configure(tr_min, tr_max, rate_num, rate_den, gap_pct, rd_ready_pct,
                             cancel_ready_pct);
  endfunction

  function automatic void set_tr(int chan, int tr_min, int tr_max);
    case (chan)
      0: g_seq[0].u_bfm.set_tr(tr_min, tr_max);
      1: g_seq[1].u_bfm.set_tr(tr_min, tr_max);
      2: g_seq[2].u_bfm.set_tr(tr_min, tr_max);
      default: g_seq[3].u_bfm.set_tr(tr_min, tr_max);
    endcase
  endfunction

  // pages of ready reads in acceptance order, or in random order to mix dies
  function automatic void set_order_random(bit value);
    g_seq[0].u_bfm.order_random = value;
    g_seq[1].u_bfm.order_random = value;
    g_seq[2].u_bfm.order_random = value;
    g_seq[3].u_bfm.order_random = value;
  endfunction

  function automatic void set_hold(int chan, bit value);
    case (chan)
      0: g_seq[0].u_bfm.hold = value;
      1: g_seq[1].u_bfm.hold = value;
      2: g_seq[2].u_bfm.hold = value;
      default: g_seq[3].u_bfm.hold = value;
    endcase
  endfunction

  function automatic void set_pass(int chan, int tag, bit value);
    case (chan)
      0: g_seq[0].u_bfm.pass[tag] = value;
      1: g_seq[1].u_bfm.pass[tag] = value;
      2: g_seq[2].u_bfm.pass[tag] = value;
      default: g_seq[3].u_bfm.pass[tag] = value;
    endcase
  endfunction

  function automatic void set_hold_soft(int chan, bit value);
    case (chan)
      0: g_seq[0].u_bfm.hold_soft = value;
      1: g_seq[1].u_bfm.hold_soft = value;
      2: g_seq[2].u_bfm.hold_soft = value;
      default: g_seq[3].u_bfm.hold_soft = value;
    endcase
  endfunction

  function automatic bit sequencer_has_ready_soft(int chan);
    case (chan)
      0: return g_seq[0].u_bfm.has_ready_soft();
      1: return g_seq[1].u_bfm.has_ready_soft();
      2: return g_seq[2].u_bfm.has_ready_soft();
      default: return g_seq[3].u_bfm.has_ready_soft();
    endcase
  endfunction

  function automatic void set_reset_with_block(int chan, bit value);
    case (chan)
      0: g_seq[0].u_bfm.reset_with_block = value;
      1: g_seq[1].u_bfm.reset_with_block = value;
      2: g_seq[2].u_bfm.reset_with_block = value;
      default: g_seq[3].u_bfm.reset_with_block = value;
    endcase
  endfunction

  function automatic void inject(int chan, tag_t tag, inj_kind_e kind, int arg = 0);
    case (chan)
      0: g_seq[0].u_bfm.inject(tag, kind, arg);
      1: g_seq[1].u_bfm.inject(tag, kind, arg);
      2: g_seq[2].u_bfm.inject(tag, kind, arg);
      default: g_seq[3].u_bfm.inject(tag, kind, arg);
    endcase
  endfunction

  function automatic void sequencer_reset(int chan);
    case (chan)
      0: g_seq[0].u_bfm.sequencer_reset();
      1: g_seq[1].u_bfm.sequencer_reset();
      2: g_seq[2].u_bfm.sequencer_reset();
      default: g_seq[3].u_bfm.sequencer_reset();
    endcase
  endfunction

  function automatic int sequencer_owed(int chan);
    case (chan)
      0: return g_seq[0].u_bfm.outstanding();
      1: return g_seq[1].u_bfm.outstanding();
      2: return g_seq[2].u_bfm.outstanding();
      default: return g_seq[3].u_bfm.outstanding();
    endcase
  endfunction

  function automatic bit sequencer_has_ready(int chan);
    case (chan)
      0: return g_seq[0].u_bfm.has_ready_unit();
      1: return g_seq[1].u_bfm.has_ready_unit();
      2: return g_seq[2].u_bfm.has_ready_unit();
      default: return g_seq[3].u_bfm.has_ready_unit();
    endcase
  endfunction

  function automatic longint stall_cycles(int chan);
    case (chan)
      0: return g_seq[0].u_bfm.stall_cycles;
      1: return g_seq[1].u_bfm.stall_cycles;
      2: return g_seq[2].u_bfm.stall_cycles;
      default: return g_seq[3].u_bfm.stall_cycles;
    endcase
  endfunction

  function automatic longint beats_sent(int chan);
    case (chan)
      0: return g_seq[0].u_bfm.beats_sent;
      1: return g_seq[1].u_bfm.beats_sent;
      2: return g_seq[2].u_bfm.beats_sent;
      default: return g_seq[3].u_bfm.beats_sent;
    endcase
  endfunction

  // cycles between the first and the last beat of a port without a page to send, with no read
  // owed or with reads owed whose tR has not passed
  function automatic longint idle_cycles(int chan, bit waiting);
    case (chan)
      0:
      return waiting ? g_seq[0].u_bfm.idle_waiting_streaming : g_seq[0].u_bfm.idle_empty_streaming;
      1:
      return waiting ? g_seq[1].u_bfm.idle_waiting_streaming : g_seq[1].u_bfm.idle_empty_streaming;
      2:
      return waiting ? g_seq[2].u_bfm.idle_waiting_streaming : g_seq[2].u_bfm.idle_empty_streaming;
      default:
      return waiting ? g_seq[3].u_bfm.idle_waiting_streaming : g_seq[3].u_bfm.idle_empty_streaming;
    endcase
  endfunction

  // beats per cycle from the first beat of the port to its last
  function automatic real stream_rate(int chan);
    longint first;
    longint last;
    longint beats;
    case (chan)
      0: begin
        first = g_seq[0].u_bfm.first_beat_cycle;
        last  = g_seq[0].u_bfm.last_beat_cycle;
        beats = g_seq[0].u_bfm.beats_sent;
      end
      1: begin
        first = g_seq[1].u_bfm.first_beat_cycle;
        last  = g_seq[1].u_bfm.last_beat_cycle;
        beats = g_seq[1].u_bfm.beats_sent;
      end
      2: begin
        first = g_seq[2].u_bfm.first_beat_cycle;
        last  = g_seq[2].u_bfm.last_beat_cycle;
        beats = g_seq[2].u_bfm.beats_sent;
      end
      default: begin
        first = g_seq[3].u_bfm.first_beat_cycle;
        last  = g_seq[3].u_bfm.last_beat_cycle;
        beats = g_seq[3].u_bfm.beats_sent;
      end
    endcase
    return (last > first) ? real'(beats) / real'(last - first + 1) : 0.0;
  endfunction

  function automatic void clear_stall_counts();
    g_seq[0].u_bfm.stall_cycles = 0;
    g_seq[1].u_bfm.stall_cycles = 0;
    g_seq[2].u_bfm.stall_cycles = 0;
    g_seq[3].u_bfm.stall_cycles = 0;
  endfunction

  // a job that is done has completed and nothing of it is still moving
  function automatic bit traffic_done();
    return script_done && u_req.lines_pending() == 0 && in_flight == 0;
  endfunction

  task automatic wait_traffic_done();
    while (!traffic_done()) @(posedge clk);
  endtask

  function automatic void dump_state();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_live[t])
        $display(
            "  tag %0d: channel %0d line %0d accepted at %0d, reads ended %0d%s",
            t,
            job_chan[t],
            job_index[t] + 1,
            job_accept_cycle[t],
            reads_done[t],
            read_busy[t] ? $sformatf(
                ", read %0d owed on channel %0d", read_busy_id[t].gen, read_busy_chan[t]
            ) : ""
        );
    end
    for (int c = 0; c < NUM_CHANS; c++)
    $display(
        "  channel %0d: sequencer owes %0d, lines waiting %0d",
        c,
        sequencer_owed(
            c
        ),
        u_req.pending[c].size()
    );
    $display("  dram: %0d write addresses outstanding, %0d responses queued", u_dram.outstanding,
             u_dram.responses.size());
    $display("  script done %0d, traffic started %0d, completions %0d", script_done, traffic_go,
             cpl_count);
  endfunction

  // watchdog
  always @(posedge clk) begin
    if ((req_valid & req_ready) != '0 || (cpl_valid & cpl_ready) != '0 ||
        (rd_valid & rd_ready) != '0 || (sense_tvalid & sense_tready) != '0 ||
        (apb_psel && apb_penable && apb_pready) || (axi_wvalid && axi_wready) ||
        (axi_bvalid && axi_bready))
      last_progress = cycle;
    if (!done && cycle - last_progress > idle_limit) begin
      tb_error($sformatf("watchdog: nothing moved on any port for %0d cycles", idle_limit));
      dump_state();
      $display("FAIL hang");
      $finish;
    end
    if (!done && cycle > max_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      dump_state();
      $display("FAIL time limit");
      $finish;
    end
    if (!done && errors >= error_limit) begin
      $display("FAIL %0d errors, stopping", errors);
      dump_state();
      $finish;
    end
  end

  // The reset input starts high and falls before the first clock edge, so the asynchronous
  // reset sees an edge whatever the random initial state.
  initial begin
    if ($test$plusargs("stop_on_error")) error_limit = 1;
    rst_n = 1'b1;
    last_progress = 0;
    #(CLOCK_HALF_PERIOD / 2) rst_n = 1'b0;
  end

endmodule
