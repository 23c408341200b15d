module ugr_tb_dram
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
(
    input logic clk,
    input logic block_rst_n,

    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic                  axi_awlock,
    input  logic [           3:0] axi_awcache,
    input  logic [           2:0] axi_awprot,
    input  logic [           3:0] axi_awqos,
    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    output logic [  AXI_ID_W-1:0] axi_bid,
    output logic [           1:0] axi_bresp,
    output logic                  axi_bvalid,
    input  logic                  axi_bready
);

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    beat;
    int                    tag;
    bit                    meta;
    bit                    error;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    longint     due;
    bit         error;
    logic [1:0] resp;
    int         tag;
    bit         meta;
    int         era;
  } response_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic [1:0]            resp;
  } error_range_t;

  // settings
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_latency_min = 2;
  int b_latency_max = 2;
  int b_valid_delay_pct = 0;
  bit reset_with_block = 1;

  burst_t bursts[$];
  logic [AXI_DATA_W-1:0] w_data[$];
  bit w_last[$];
  response_t responses[$];
  error_range_t error_ranges[$];
  int outstanding = 0;
  int max_outstanding = 0;

  // A metadata response of a tag with a hold is presented no earlier than the cycle after
  // meta_hold_until, and then without the random delay, so a test can place its handshake.
  longint meta_hold_until[NUM_TAGS] = '{default: -1};
  longint meta_response_cycle[NUM_TAGS] = '{default: -1};
  longint last_due = 0;
  bit in_reset = 0;

  // statistics
  int aw_count = 0;
  int w_count = 0;
  int b_count = 0;
  int error_count = 0;

  function automatic void inject_error(logic [AXI_ADDR_W-1:0] low, logic [AXI_ADDR_W-1:0] high,
                                       logic [1:0] resp = AXI_RESP_SLVERR);
    error_range_t item;
    item.low  = low;
    item.high = high;
    item.resp = resp;
    error_ranges.push_back(item);
  endfunction

  // a response for a write that was never issued
  function automatic void stray_response();
    response_t response;
    response.due   = cycle;
    response.error = 0;
    response.resp  = AXI_RESP_OKAY;
    response.tag   = -1;
    response.meta  = 0;
    response.era   = -1;
    responses.push_back(response);
  endfunction

  // which tag a burst belongs to, from the address map of the registers
  function automatic void decode(ref burst_t burst);
    logic [AXI_ADDR_W-1:0] data_base_aligned = {data_base[AXI_ADDR_W-1:12], 12'h0};
    logic [AXI_ADDR_W-1:0] meta_base_aligned = {meta_base[AXI_ADDR_W-1:5], 5'h0};
    logic [AXI_ADDR_W-1:0] offset;
    burst.tag  = -1;
    burst.meta = 0;
    if (burst.len == AXI_BURST_BEATS - 1 && burst.addr >= data_base_aligned) begin
      offset = burst.addr - data_base_aligned;
      if (offset < AXI_ADDR_W'(NUM_TAGS * DATA_STRIDE) &&
          offset % AXI_ADDR_W'(AXI_BURST_BEATS * AXI_DATA_W / 8) == 0)
        burst.tag = int'(offset / AXI_ADDR_W'(DATA_STRIDE));
    end
    if (burst.tag < 0 && burst.len == 0 && burst.addr >= meta_base_aligned) begin
      offset = burst.addr - meta_base_aligned;
      if (offset < AXI_ADDR_W'(NUM_TAGS * META_STRIDE)) begin
        burst.tag  = int'(offset / AXI_ADDR_W'(META_STRIDE));
        burst.meta = 1;
      end
    end
  endfunction

  function automatic void accept_address();
    burst_t burst;
    aw_count++;
    if (axi_awid != '0) tb_error($sformatf("dram: AWID %0d", axi_awid));
    if (axi_awsize != 3'(WORD_SHIFT)) tb_error($sformatf("dram: AWSIZE %0d", axi_awsize));
    if (axi_awburst != AXI_BURST_INCR) tb_error($sformatf("dram: AWBURST %0d", axi_awburst));
    if (axi_awlock != 1'b0 || axi_awcache != AXI_CACHE_WRITE || axi_awprot != '0 || axi_awqos != '0)
      tb_error($sformatf(
               "dram: AWLOCK %0d AWCACHE %b AWPROT %0d AWQOS %0d",
               axi_awlock,
               axi_awcache,
               axi_awprot,
               axi_awqos
               ));
    if (axi_awaddr[WORD_SHIFT-1:0] != '0)
      tb_error($sformatf("dram: unaligned address %h", axi_awaddr));
    if ((axi_awaddr & 40'hfff) + (AXI_ADDR_W'(axi_awlen) + 1) * AXI_ADDR_W'(AXI_DATA_W / 8) > 40'h1000)
      tb_error($sformatf("dram: burst at %h of %0d beats crosses 4 KiB", axi_awaddr, axi_awlen + 1
               ));
    burst.addr  = axi_awaddr;
    burst.len   = int'(axi_awlen);
    burst.beat  = 0;
    burst.error = 0;
    burst.resp  = AXI_RESP_OKAY;
    decode(burst);
    if (burst.tag < 0)
      tb_error($sformatf(
               "dram: write of %0d beats at %h is outside every tag's data and metadata",
               axi_awlen + 1,
               axi_awaddr
               ));
    else bursts_open[burst.tag]++;
    foreach (error_ranges[i]) begin
      if (burst.addr >= error_ranges[i].low && burst.addr < error_ranges[i].high) begin
        burst.error = 1;
        burst.resp  = error_ranges[i].resp;
        error_ranges.delete(i);
        break;
      end
    end
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > AXI_OUTSTANDING)
      tb_error($sformatf("dram: %0d write addresses outstanding", outstanding));
    bursts.push_back(burst);
  endfunction

  // pair data beats with addresses in order
  function automatic void drain_beats();
    response_t response;
    logic [AXI_ADDR_W-1:0] addr;
    int word;
    while (bursts.size() > 0 && w_data.size() > 0) begin
      addr = bursts[0].addr + AXI_ADDR_W'(bursts[0].beat) * AXI_ADDR_W'(AXI_DATA_W / 8);
      dram_mem[addr>>WORD_SHIFT] = w_data[0];
      if (bursts[0].tag >= 0) begin
        word = bursts[0].meta ? USER_WORDS : int'(addr[11:WORD_SHIFT]);
        if (words_written[bursts[0].tag][word]) word_rewrites[bursts[0].tag]++;
        words_written[bursts[0].tag][word] = 1'b1;
      end
      if (w_last[0] != (bursts[0].beat == bursts[0].len))
        tb_error($sformatf(
                 "dram: WLAST %0d on beat %0d of a burst of %0d at %h",
                 w_last[0],
                 bursts[0].beat,
                 bursts[0].len + 1,
                 bursts[0].addr
                 ));
      void'(w_data.pop_front());
      void'(w_last.pop_front());
      bursts[0].beat++;
      if (bursts[0].beat > bursts[0].len) begin
        response.due = cycle + random_between(b_latency_min, b_latency_max);
        if (response.due < last_due) response.due = last_due;
        last_due = response.due;
        response.error = bursts[0].error;
        response.resp = bursts[0].resp;
        response.tag = bursts[0].tag;
        response.meta = bursts[0].meta;
        response.era = era;
        responses.push_back(response);
        void'(bursts.pop_front());
      end
    end
  endfunction

  function automatic bit held_head();
    return responses.size() > 0 && responses[0].meta && responses[0].tag >= 0 &&
        responses[0].era == era && meta_hold_until[responses[0].tag] >= 0;
  endfunction

  // the metadata response of the tag is due and waits for its hold alone
  function automatic bit meta_blocked(int tag);
    return held_head() && responses[0].tag == tag && responses[0].due <= cycle && !axi_bvalid;
  endfunction

  initial begin
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    outstanding = 0;

    forever begin
      @(posedge clk);

      if (!block_rst_n) begin
        if (!in_reset) begin
          bursts.delete();
          w_data.delete();
          w_last.delete();
          outstanding = 0;
          for (int t = 0; t < NUM_TAGS; t++) bursts_open[t] = 0;
          if (reset_with_block) begin
            responses.delete();
            axi_bvalid <= 1'b0;
          end
        end
        in_reset = 1;
      end else begin
        in_reset = 0;
      end

      if (axi_awvalid && axi_awready) accept_address();
      if (axi_wvalid && axi_wready) begin
        w_count++;
        if (axi_wstrb != '1) tb_error($sformatf("dram: WSTRB %h", axi_wstrb));
        w_data.push_back(axi_wdata);
        w_last.push_back(axi_wlast);
      end
      drain_beats();

      if (axi_bvalid && axi_bready) begin
        b_count++;
        // responses owed from before a block reset count for nothing
        if (responses[0].era == era) begin
          outstanding--;
          if (responses[0].tag >= 0) begin
            bursts_open[responses[0].tag]--;
            job_last_event[responses[0].tag] = cycle;
            if (responses[0].meta) meta_response_cycle[responses[0].tag] = cycle;
          end
        end
        if (responses[0].error && responses[0].era == era) begin
          error_count++;
          if (responses[0].tag >= 0) xfer_error_sent[responses[0].tag] = 1;
        end
        void'(responses.pop_front());
        axi_bvalid <= 1'b0;
      end
      if ((!axi_bvalid || axi_bready) && responses.size() > 0 && responses[0].due <= cycle &&
          (held_head() ? cycle >= meta_hold_until[responses[0].tag] :
           !(b_valid_delay_pct > 0 && $urandom_range(
              99
          ) < b_valid_delay_pct))) begin
        if (held_head()) meta_hold_until[responses[0].tag] = -1;
        axi_bvalid <= 1'b1;
        axi_bid <= '0;
        axi_bresp <= responses[0].error ? responses[0].resp : AXI_RESP_OKAY;
      end

      axi_awready <= ($urandom_range(99) < aw_ready_pct);
      axi_wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

endmodule
