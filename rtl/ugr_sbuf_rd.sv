module ugr_sbuf_rd
  import ugr_pkg::*;
#(
    localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W,
    localparam int unsigned BANK_W = $clog2(GEN_BANKS + SOFT_BANKS),
    localparam int unsigned ROW_ADDR_W = $clog2(BANK_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // requests from the ugr_bf load engine
    input  logic         bf_sbuf_rd_valid,
    input  sbuf_rd_req_t bf_sbuf_rd_req,
    output logic         sbuf_bf_rd_ready,

    // map rows
    output logic             map_rd_en,
    output tag_t             map_rd_tag,
    input  logic [MAP_W-1:0] map_rd_data,

    // bank pair taken by the write lane this cycle, or given to a soft read
    input logic              write_valid,
    input logic [BANK_W-2:0] write_bank_pair,
    input logic              bank_hold,

    // bank pair wanted by the bank stage
    output logic              bank_want,
    output logic [BANK_W-2:0] bank_want_pair,

    // bank reads
    output logic  [ GEN_BANKS-1:0] bank_rd_en,
    output logic  [ROW_ADDR_W-1:0] bank_rd_row,
    input  line_t [ GEN_BANKS-1:0] bank_rd_data,

    // lines in request order
    output logic         sbuf_llr_rd_valid,
    output sbuf_rd_rsp_t sbuf_llr_rd_rsp
);

  localparam int unsigned REQ_SLOTS = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_SLOTS + 1);
  localparam int unsigned GROUP_W = SEG_W - ROW_ADDR_W;
  localparam int unsigned PAIRS_PER_SEG = SEG_LINES / 2;
  localparam int unsigned PAIR_OFFSET_W = $clog2(PAIRS_PER_SEG);
  localparam int unsigned BANK_PAIR_W = BANK_W - 1;
  localparam int unsigned BANK_PAIRS = GEN_BANKS / 2;

  typedef logic [SEG_W-1:0] seg_id_t;
  typedef seg_id_t [PLANE_SEGS_MAX-1:0] seg_map_t;

  // request queue
  logic                            req_valid;
  logic                            req_push;
  logic         [ REQ_COUNT_W-1:0] req_count;
  logic                            req_pop;
  sbuf_rd_req_t                    req_head;

  // map stage
  logic                            map_valid;
  logic                            map_fresh;
  sbuf_rd_req_t                    map_req;
  seg_map_t                        map_row;
  seg_map_t                        map_row_held;
  seg_id_t                         map_seg;
  logic         [PLANE_SEGS_W-1:0] map_index;
  logic                            map_go;

  // bank stage
  logic                            bank_valid;
  sbuf_rd_req_t                    bank_req;
  logic         [ BANK_PAIR_W-1:0] bank_pair;
  logic         [  ROW_ADDR_W-1:0] bank_row;
  logic                            bank_conflict;
  logic                            bank_go;

  // data stage
  logic                            data_valid;
  sbuf_rd_req_t                    data_req;
  logic         [  BANK_PAIRS-1:0] data_select;
  pair_data_t                      data_lines;

  // request queue
  ugr_fifo #(
      .WIDTH($bits(sbuf_rd_req_t)),
      .DEPTH(REQ_SLOTS)
  ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (req_push),
      .push_data (bf_sbuf_rd_req),
      .head_valid(req_valid),
      .head_data (req_head),
      .pop       (req_pop),
      .count     (req_count)
  );

  assign sbuf_bf_rd_ready = req_count != REQ_COUNT_W'(REQ_SLOTS);
  assign req_push = bf_sbuf_rd_valid && sbuf_bf_rd_ready;

  assign req_pop = req_valid && (!map_valid || map_go);

  // the first pair of a page reads the map row of its tag
  assign map_rd_en = req_pop && req_head.first;
  assign map_rd_tag = req_head.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid <= 1'b0;
      map_fresh <= 1'b0;
    end else if (req_pop || map_go || map_fresh) begin
      map_valid <= req_pop || (map_valid && !map_go);
      map_fresh <= map_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      map_req <= req_head;
    end
  end

  always_ff @(posedge clk) begin
    if (map_fresh) begin
      map_row_held <= map_rd_data;
    end
  end

  assign map_row = map_fresh ? map_rd_data : map_row_held;
  assign map_index = PLANE_SEGS_W'(map_req.pair >> PAIR_OFFSET_W);
  assign map_seg = (32'(map_index) < PLANE_SEGS_MAX) ? map_row[map_index] : '0;
  assign map_go = map_valid && (!bank_valid || bank_go);

  // bank stage: both lines of a pair sit in one group, so one compare finds a write conflict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else if (map_go || bank_go) begin
      bank_valid <= map_go;
    end
  end

  always_ff @(posedge clk) begin
    if (map_go) begin
      bank_req  <= map_req;
      bank_pair <= {map_seg[GROUP_W-1:0], map_req.pair[PAIR_OFFSET_W-1:0]};
      bank_row  <= map_seg[SEG_W-1:GROUP_W];
    end
  end

  assign bank_conflict = (write_valid && write_bank_pair == bank_pair) || bank_hold;
  assign bank_want = bank_valid;
  assign bank_want_pair = bank_pair;
  assign bank_go = bank_valid && !bank_conflict;
  assign bank_rd_row = bank_row;

  always_comb begin
    bank_rd_en = '0;
    for (int pair = 0; pair < BANK_PAIRS; pair++) begin
      if (bank_go && bank_pair == BANK_PAIR_W'(pair)) begin
        bank_rd_en[2*pair]   = 1'b1;
        bank_rd_en[2*pair+1] = 1'b1;
      end
    end
  end

  // data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid  <= 1'b0;
      data_select <= '0;
    end else if (bank_go || data_valid) begin
      data_valid <= bank_go;
      for (int pair = 0; pair < BANK_PAIRS; pair++) begin
        data_select[pair] <= bank_pair == BANK_PAIR_W'(pair);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bank_go) begin
      data_req <= bank_req;
    end
  end

  always_comb begin
    data_lines = '0;
    for (int pair = 0; pair < BANK_PAIRS; pair++) begin
      data_lines[0] |= bank_rd_data[2*pair] & {LINE_W{data_select[pair]}};
      data_lines[1] |= bank_rd_data[2*pair+1] & {LINE_W{data_select[pair]}};
    end
    for (int line = 0; line < 2; line++) begin
      data_lines[line] &= {LINE_W{data_req.cols_valid[line]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_llr_rd_valid <= 1'b0;
    end else if (data_valid || sbuf_llr_rd_valid) begin
      sbuf_llr_rd_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      sbuf_llr_rd_rsp <= '{
          tag: data_req.tag,
          pair: data_req.pair,
          cols_valid: data_req.cols_valid,
          first: data_req.first,
          last: data_req.last,
          data: data_lines
      };
    end
  end

endmodule
