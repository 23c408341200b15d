module tb_bf_code
  import ugr_pkg::*;
(
    input logic clk,

    output code_cfg_vec_t                  code_slot_cfg,
    input  logic                           bf_code_load_valid,
    input  code_col_req_t                  bf_code_load_req,
    output pair_list_t                     code_bf_load_list,
    input  logic          [BF_ENGINES-1:0] bf_code_dec_valid,
    input  code_col_req_t [BF_ENGINES-1:0] bf_code_dec_req,
    output pair_list_t    [BF_ENGINES-1:0] code_bf_dec_list
);

  localparam int unsigned PORTS = BF_ENGINES + 1;
  localparam int unsigned ENTRIES = NUM_SLOTS * COLS_MAX * COL_WEIGHT_MAX;

  col_circ_t lists[ENTRIES];
  logic [PORTS-1:0] valid;
  code_col_req_t [PORTS-1:0] req;
  pair_list_t [PORTS-1:0] stage[CODE_LIST_LATENCY];

  task automatic load(string dir);
    int fd;
    int cols;
    int thresh;
    int weight;
    int limit;
    $readmemh({dir, "/lists.hex"}, lists);
    fd = $fopen({dir, "/slots.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_bf_code: no slots.txt in %s", dir);
    code_slot_cfg = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ($fscanf(fd, "%h %h %h %h", cols, thresh, weight, limit) != 4) begin
        $fatal(1, "tb_bf_code: bad slots.txt line %0d", s);
      end
      code_slot_cfg[s].rows = ROW_W'(cols - INFO_COLS);
      code_slot_cfg[s].cols = COL_W'(cols);
      code_slot_cfg[s].bf_thresh = (BF_THRESHOLDS * BF_THRESH_W)'(thresh);
      code_slot_cfg[s].bf_weight = BF_WEIGHT_W'(weight);
      code_slot_cfg[s].bf_iter_limit = BF_ITER_W'(limit);
    end
    $fclose(fd);
  endtask

  function automatic pair_list_t lookup(code_col_req_t request);
    pair_list_t list;
    for (int h = 0; h < 2; h++) begin
      for (int e = 0; e < COL_WEIGHT_MAX; e++) begin
        int col;
        col = 2 * int'(request.pair) + h;
        list[h][e] = (col < COLS_MAX) ?
            lists[(int'(request.slot) * COLS_MAX + col) * COL_WEIGHT_MAX + e] : '0;
      end
    end
    return list;
  endfunction

  assign valid = {bf_code_dec_valid, bf_code_load_valid};
  assign req   = {bf_code_dec_req, bf_code_load_req};

  // fixed latency; a port without a request two cycles ago sees noise
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      stage[0][p] <= valid[p] ? lookup(req[p]) : pair_list_t'({5{$urandom}});
    end
    for (int n = 1; n < CODE_LIST_LATENCY; n++) begin
      stage[n] <= stage[n-1];
    end
  end

  assign code_bf_load_list = stage[CODE_LIST_LATENCY-1][0];
  for (genvar e = 0; e < BF_ENGINES; e++) begin : g_dec
    assign code_bf_dec_list[e] = stage[CODE_LIST_LATENCY-1][e+1];
  end

endmodule
