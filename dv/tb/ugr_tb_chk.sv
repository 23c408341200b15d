module ugr_tb_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done,

    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [           2:0] apb_pprot,
    input logic                  apb_pready,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pslverr,
    input logic                  irq,

    input logic [NUM_CHANS-1:0] req_valid,
    input logic [NUM_CHANS-1:0] req_ready,
    input req_t [NUM_CHANS-1:0] req_data,
    input logic [NUM_CHANS-1:0] cpl_valid,
    input logic [NUM_CHANS-1:0] cpl_ready,
    input cpl_t [NUM_CHANS-1:0] cpl_data,

    input logic     [NUM_CHANS-1:0] rd_valid,
    input logic     [NUM_CHANS-1:0] rd_ready,
    input rd_req_t  [NUM_CHANS-1:0] rd_data,
    input logic     [NUM_CHANS-1:0] rd_cancel_valid,
    input logic     [NUM_CHANS-1:0] rd_cancel_ready,
    input read_id_t [NUM_CHANS-1:0] rd_cancel_id,

    input logic        [NUM_CHANS-1:0]                   sense_tvalid,
    input logic        [NUM_CHANS-1:0]                   sense_tready,
    input logic        [NUM_CHANS-1:0][SENSE_DATA_W-1:0] sense_tdata,
    input read_id_t    [NUM_CHANS-1:0]                   sense_tid,
    input sense_user_t [NUM_CHANS-1:0]                   sense_tuser,
    input logic        [NUM_CHANS-1:0]                   sense_tlast,

    input logic [  AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [ AXI_LEN_W-1:0] axi_awlen,
    input logic [           2:0] axi_awsize,
    input logic [           1:0] axi_awburst,
    input logic                  axi_awlock,
    input logic [           3:0] axi_awcache,
    input logic [           2:0] axi_awprot,
    input logic [           3:0] axi_awqos,
    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic                  axi_wlast,
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic [           1:0] axi_bresp,
    input logic                  axi_bvalid,
    input logic                  axi_bready
);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } aw_payload_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_payload_t;

  aw_payload_t aw_payload;
  w_payload_t  w_payload;

  assign aw_payload = '{
          id: axi_awid,
          addr: axi_awaddr,
          len: axi_awlen,
          size: axi_awsize,
          burst: axi_awburst,
          lock: axi_awlock,
          cache: axi_awcache,
          prot: axi_awprot,
          qos: axi_awqos
      };
  assign w_payload = '{data: axi_wdata, strb: axi_wstrb, last: axi_wlast};

  logic armed;
  logic started;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  // The reset check below runs while rst_n is low, so it is armed by the first clock edge alone.
  ugr_chk_arm u_arm_reset (
      .clk  (clk),
      .rst_n(1'b1),
      .armed(started)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  // no port takes a transfer in reset or before the post-reset initialization has ended
  always @(posedge clk) begin
    if (started && (!rst_n || !top_init_done)) begin
      assert (req_ready == '0 && sense_tready == '0)
      else
        $error(
            "ready high before initialization ended: req_ready %b sense_tready %b",
            req_ready,
            sense_tready
        );
      assert (rd_valid == '0 && rd_cancel_valid == '0 && cpl_valid == '0)
      else
        $error(
            "valid high before initialization ended: rd %b cancel %b cpl %b",
            rd_valid,
            rd_cancel_valid,
            cpl_valid
        );
      assert (!axi_awvalid && !axi_wvalid && !axi_bready)
      else $error("axi handshake signal high before initialization ended");
      assert (!(apb_psel && apb_penable && apb_pready))
      else $error("apb access completed before initialization ended");
    end
  end

  // control outputs are known
  ugr_control_outputs_known :
  assert property (!$isunknown(
      {
        req_ready,
        sense_tready,
        rd_valid,
        rd_cancel_valid,
        cpl_valid,
        axi_awvalid,
        axi_wvalid,
        axi_bready,
        irq
      }
  ));

  // axi4 write channels
  ugr_axi_aw_held_until_ready :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid && $stable(aw_payload));
  ugr_axi_aw_payload_known :
  assert property (axi_awvalid |-> !$isunknown(aw_payload));
  ugr_axi_w_held_until_ready :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid && $stable(w_payload));
  ugr_axi_w_payload_known :
  assert property (axi_wvalid |-> !$isunknown(w_payload));
  ugr_axi_b_held_until_ready :
  assert property (axi_bvalid && !axi_bready |=> axi_bvalid && $stable({axi_bid, axi_bresp}));

  // apb4
  ugr_apb_setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);
  ugr_apb_enable_within_select :
  assert property (apb_penable |-> apb_psel);
  ugr_apb_access_held_until_ready :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      {apb_paddr, apb_pwrite, apb_pwdata}
  ));
  ugr_apb_response_known :
  assert property (apb_psel && apb_penable && apb_pready |-> !$isunknown(
      apb_pslverr
  ) && (apb_pwrite || !$isunknown(
      apb_prdata
  )));
  ugr_apb_ready_known :
  assert property (apb_psel && apb_penable |-> !$isunknown(apb_pready));

  // per channel ports
  for (genvar c = 0; c < NUM_CHANS; c++) begin : g_chan
    ugr_req_held_until_ready :
    assert property (req_valid[c] && !req_ready[c] |=> req_valid[c] && $stable(req_data[c]));
    ugr_cpl_held_until_ready :
    assert property (cpl_valid[c] && !cpl_ready[c] |=> cpl_valid[c] && $stable(cpl_data[c]));
    ugr_cpl_data_known :
    assert property (cpl_valid[c] |-> !$isunknown(cpl_data[c]));
    ugr_rd_held_until_ready :
    assert property (rd_valid[c] && !rd_ready[c] |=> rd_valid[c] && $stable(rd_data[c]));
    ugr_rd_data_known :
    assert property (rd_valid[c] |-> !$isunknown(rd_data[c]));
    ugr_cancel_held_until_ready :
    assert property (rd_cancel_valid[c] && !rd_cancel_ready[c] |=> rd_cancel_valid[c] && $stable(
        rd_cancel_id[c]
    ));
    ugr_cancel_id_known :
    assert property (rd_cancel_valid[c] |-> !$isunknown(rd_cancel_id[c]));
    ugr_sense_held_until_ready :
    assert property (sense_tvalid[c] && !sense_tready[c] |=> sense_tvalid[c] && $stable(
        {sense_tdata[c], sense_tid[c], sense_tuser[c], sense_tlast[c]}
    ));
  end

endmodule
