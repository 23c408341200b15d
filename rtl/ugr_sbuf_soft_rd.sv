module ugr_sbuf_soft_rd
  import ugr_pkg::*;
#(
    localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W,
    localparam int unsigned BANK_W = $clog2(GEN_BANKS + SOFT_BANKS),
    localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // column requests from the ugr_ms load
    input  logic         ms_sbuf_soft_rd_valid,
    input  soft_rd_req_t ms_sbuf_soft_rd_req,
    output logic         sbuf_ms_soft_rd_ready,

    // map rows
    output logic             map_rd_en,
    output tag_t             map_rd_tag,
    input  logic [MAP_W-1:0] map_rd_data,

    // bank stage, held while bank_block is high
    output logic                    bank_valid,
    output logic  [     BANK_W-1:0] bank_index,
    output logic  [SOFT_SLOT_W-1:0] bank_slot,
    input  logic                    bank_block,
    output logic  [  GEN_BANKS-1:0] gen_rd_en,
    output logic  [ ROW_ADDR_W-1:0] gen_rd_row,
    output logic  [ SOFT_SLOTS-1:0] soft_rd_en,
    output logic  [      COL_W-1:0] soft_rd_col,
    input  line_t [  GEN_BANKS-1:0] gen_rd_data,
    input  line_t [ SOFT_BANKS-1:0] soft_rd_data,

    // columns in request order
    output logic         sbuf_llr_soft_rsp_valid,
    output soft_rd_rsp_t sbuf_llr_soft_rsp
);

  localparam int unsigned REQ_SLOTS = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_SLOTS + 1);
  localparam int unsigned GROUP_W = SEG_W - ROW_ADDR_W;
  localparam int unsigned SEG_OFFSET_W = $clog2(SEG_LINES);

  typedef struct packed {
    tag_t             tag;
    logic [COL_W-1:0] col;
    logic             last;
  } col_meta_t;

  typedef logic [SEG_W-1:0] seg_id_t;
  typedef seg_id_t [PLANE_SEGS_MAX-1:0] seg_map_t;

  // request queue
  logic                            req_valid;
  logic                            req_push;
  logic         [ REQ_COUNT_W-1:0] req_count;
  logic                            req_pop;
  soft_rd_req_t                    req_head;

  // map stage
  logic                            map_valid;
  soft_rd_req_t                    map_req;
  seg_map_t                        map_row;
  seg_id_t                         map_seg;
  logic         [PLANE_SEGS_W-1:0] map_index;
  logic                            map_go;

  // bank stage
  soft_rd_req_t                    bank_req;
  logic         [  ROW_ADDR_W-1:0] bank_row;
  logic                            bank_go;

  // data stage
  logic                            data_valid;
  col_meta_t                       data_req;
  logic         [   GEN_BANKS-1:0] data_bank_select;
  logic         [  SOFT_SLOTS-1:0] data_slot_select;
  line_t                           data_hard;
  logic         [    2*LINE_W-1:0] data_diff;

  // request queue
  ugr_fifo #(
      .WIDTH($bits(soft_rd_req_t)),
      .DEPTH(REQ_SLOTS)
  ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (req_push),
      .push_data (ms_sbuf_soft_rd_req),
      .head_valid(req_valid),
      .head_data (req_head),
      .pop       (req_pop),
      .count     (req_count)
  );

  assign sbuf_ms_soft_rd_ready = req_count != REQ_COUNT_W'(REQ_SLOTS);
  assign req_push = ms_sbuf_soft_rd_valid && sbuf_ms_soft_rd_ready;

  assign req_pop = req_valid && (!map_valid || map_go);

  // Every column reads the map row of its tag. The copy has a read port of its own and the row
  // stays on the RAM output while the stage waits.
  assign map_rd_en = req_pop;
  assign map_rd_tag = req_head.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid <= 1'b0;
    end else if (req_pop || map_go) begin
      map_valid <= req_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      map_req <= req_head;
    end
  end

  assign map_row = map_rd_data;
  assign map_index = PLANE_SEGS_W'(map_req.col >> SEG_OFFSET_W);
  assign map_seg = (32'(map_index) < PLANE_SEGS_MAX) ? map_row[map_index] : '0;
  assign map_go = map_valid && (!bank_valid || bank_go);

  // bank stage: the h line from the general banks, the d word from the slot's bank pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else if (map_go || bank_go) begin
      bank_valid <= map_go;
    end
  end

  always_ff @(posedge clk) begin
    if (map_go) begin
      bank_req   <= map_req;
      bank_index <= {map_seg[GROUP_W-1:0], map_req.col[SEG_OFFSET_W-1:0]};
      bank_row   <= map_seg[SEG_W-1:GROUP_W];
    end
  end

  assign bank_slot = bank_req.soft_slot;
  assign bank_go = bank_valid && !bank_block;
  assign gen_rd_row = bank_row;
  assign soft_rd_col = bank_req.col;

  always_comb begin
    gen_rd_en  = '0;
    soft_rd_en = '0;
    for (int bank = 0; bank < GEN_BANKS; bank++) begin
      gen_rd_en[bank] = bank_go && bank_index == BANK_W'(bank);
    end
    for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
      soft_rd_en[slot] = bank_go && bank_slot == SOFT_SLOT_W'(slot);
    end
  end

  // data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_bank_select <= '0;
      data_slot_select <= '0;
    end else if (bank_go || data_valid) begin
      data_valid <= bank_go;
      data_bank_select <= gen_rd_en;
      data_slot_select <= soft_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_go) begin
      data_req <= '{tag: bank_req.tag, col: bank_req.col, last: bank_req.last};
    end
  end

  always_comb begin
    data_hard = '0;
    data_diff = '0;
    for (int bank = 0; bank < GEN_BANKS; bank++) begin
      data_hard |= gen_rd_data[bank] & {LINE_W{data_bank_select[bank]}};
    end
    for (int slot = 0; slot < SOFT_SLOTS; slot++) begin
      data_diff |= {soft_rd_data[2*slot+1], soft_rd_data[2*slot]} &
          {2 * LINE_W{data_slot_select[slot]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_llr_soft_rsp_valid <= 1'b0;
    end else if (data_valid || sbuf_llr_soft_rsp_valid) begin
      sbuf_llr_soft_rsp_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      sbuf_llr_soft_rsp <= '{
          tag: data_req.tag,
          col: data_req.col,
          last: data_req.last,
          hard: data_hard,
          diff: data_diff
      };
    end
  end

endmodule
