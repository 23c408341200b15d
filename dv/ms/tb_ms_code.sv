module tb_ms_code
  import ugr_pkg::*;
(
    input logic clk,

    output code_cfg_vec_t   code_slot_cfg,
    input  logic            ms_code_layer_valid,
    input  code_layer_req_t ms_code_layer_req,
    output layer_slot_t     code_ms_layer
);

  localparam int unsigned CONFIGS_MAX = 16;
  localparam int unsigned ENTRIES_MAX = 8192;

  typedef struct {
    int unsigned rows;
    int unsigned cols;
    int unsigned entries;
    int unsigned base;
    int unsigned offset;
    int unsigned limit;
    int unsigned fixed;
  } config_t;

  layer_slot_t lists[ENTRIES_MAX];
  config_t configs[CONFIGS_MAX];
  int unsigned config_count;
  int unsigned slot_config[NUM_SLOTS];
  int unsigned errors;
  layer_slot_t stage[CODE_LIST_LATENCY];

  task automatic load(string dir);
    int fd;
    $readmemh({dir, "/lists.hex"}, lists);
    fd = $fopen({dir, "/configs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ms_code: no configs.txt in %s", dir);
    if ($fscanf(fd, "%h", config_count) != 1) $fatal(1, "tb_ms_code: bad configs.txt");
    for (int c = 0; c < config_count; c++) begin
      int unsigned index;
      config_t item;
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h",
              index,
              item.rows,
              item.cols,
              item.entries,
              item.base,
              item.offset,
              item.limit,
              item.fixed
          ) != 8 || index != c) begin
        $fatal(1, "tb_ms_code: bad configs.txt line %0d", c + 2);
      end
      configs[c] = item;
    end
    $fclose(fd);
    errors = 0;
    code_slot_cfg = '0;
  endtask

  // a slot takes another config only while no job of the slot is in the decoder
  task automatic set_slot(int unsigned slot, int unsigned index);
    config_t item;
    item = configs[index];
    slot_config[slot] = index;
    code_slot_cfg[slot] = '0;
    code_slot_cfg[slot].rows = ROW_W'(item.rows);
    code_slot_cfg[slot].cols = COL_W'(item.cols);
    code_slot_cfg[slot].ms_offset = MS_OFFSET_W'(item.offset);
    code_slot_cfg[slot].ms_iter_limit = MS_ITER_W'(item.limit);
    code_slot_cfg[slot].ms_fixed = item.fixed[0];
    code_slot_cfg[slot].ms_slots = CIRC_W'(item.entries);
  endtask

  // fixed latency; no request two cycles ago leaves noise on the list
  always @(posedge clk) begin
    if (ms_code_layer_valid) begin
      config_t item;
      item = configs[slot_config[ms_code_layer_req.slot]];
      if (int'(ms_code_layer_req.index) >= item.entries) begin
        errors++;
        $display("ERROR tb_ms_code: list index %0d of slot %0d beyond %0d entries",
                 ms_code_layer_req.index, ms_code_layer_req.slot, item.entries);
      end
      stage[0] <= lists[item.base+int'(ms_code_layer_req.index)];
    end else begin
      stage[0] <= layer_slot_t'({$urandom, $urandom});
    end
    for (int n = 1; n < CODE_LIST_LATENCY; n++) begin
      stage[n] <= stage[n-1];
    end
  end

  assign code_ms_layer = stage[CODE_LIST_LATENCY-1];

endmodule
