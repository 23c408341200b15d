module ugr_tb_apb
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
(
    input logic clk,

    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic                  apb_psel,
    output logic                  apb_penable,
    output logic                  apb_pwrite,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_STRB_W-1:0] apb_pstrb,
    output logic [           2:0] apb_pprot,
    input  logic                  apb_pready,
    input  logic [APB_DATA_W-1:0] apb_prdata,
    input  logic                  apb_pslverr
);

  localparam int POLL_LIMIT = 200_000;

  bit busy = 0;
  int lock_waiting = 0;
  int accesses = 0;

  // register images the rest of the testbench needs
  int shadow_rows = ROWS_DEFAULT;

  initial begin
    apb_paddr = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    apb_pstrb = '1;
    apb_pprot = '0;
    busy = 0;
  end

  // one transfer, with a setup and an access phase
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output bit error);
    while (busy || lock_waiting > 0) @(posedge clk);
    busy = 1;
    @(posedge clk);
    transfer(write, addr, wdata, rdata, error);
    busy = 0;
  endtask

  // setup and access phases from the next edge, the cycle of the end kept in access_end
  longint access_end = -1;

  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output bit error);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : $urandom();
    apb_pstrb <= '1;
    apb_pprot <= '0;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    error = apb_pslverr;
    access_end = cycle;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    accesses++;
    if (write && !error) note_write(addr, wdata);
    if (!write && !error) note_read(addr, rdata);
  endtask

  // One transfer whose access phase begins in the given cycle, counted as the cycle variable
  // reads after that rising edge. A call that comes too late for the setup phase is an error.
  // The cycle in which the access ended is left in access_end. Select is driven one edge after
  // the call at the earliest, because a select raised at the edge that ends the access before
  // can lose to that access's own release of it.
  task automatic access_at(input longint at, input bit write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                           output bit error);
    while (busy) @(posedge clk);
    busy = 1;
    do @(posedge clk); while (cycle < at - 2);
    if (cycle != at - 2)
      tb_error($sformatf("apb access for cycle %0d asked for in cycle %0d", at, cycle));
    transfer(write, addr, wdata, rdata, error);
    busy = 0;
  endtask

  // The caller of lock owns the bus until unlock, for accesses placed on exact cycles with
  // transfer and read_train. A pending lock goes ahead of plain accesses (lock_waiting),
  // because a process that loops on access takes the bus again in the cycle it frees it.
  task automatic lock();
    lock_waiting++;
    while (busy) @(posedge clk);
    busy = 1;
    lock_waiting--;
  endtask

  function automatic void unlock();
    busy = 0;
  endfunction

  // Back-to-back reads under a held lock, with select kept high between them, so the access
  // phases fall in cycles at, at + 2 and so on. Each access end is returned with its data.
  task automatic read_train(input longint at, input logic [APB_ADDR_W-1:0] addrs[$],
                            output logic [APB_DATA_W-1:0] data[$], output longint ends[$]);
    data = '{};
    ends = '{};
    do @(posedge clk); while (cycle < at - 2);
    if (cycle != at - 2)
      tb_error($sformatf("apb read train for cycle %0d asked for in cycle %0d", at, cycle));
    foreach (addrs[i]) begin
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= addrs[i];
      apb_pwdata <= $urandom();
      @(posedge clk);
      apb_penable <= 1'b1;
      do @(posedge clk); while (!apb_pready);
      data.push_back(apb_prdata);
      ends.push_back(cycle);
      accesses++;
      if (apb_pslverr) tb_error($sformatf("apb read %h: unexpected PSLVERR", addrs[i]));
      else note_read(addrs[i], apb_prdata);
    end
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  function automatic void note_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    case (addr)
      UGR_REG_DATA_BASE_LO: data_base[31:0] = data;
      UGR_REG_DATA_BASE_HI: data_base[AXI_ADDR_W-1:32] = data[AXI_ADDR_W-33:0];
      UGR_REG_META_BASE_LO: meta_base[31:0] = data;
      UGR_REG_META_BASE_HI: meta_base[AXI_ADDR_W-1:32] = data[AXI_ADDR_W-33:0];
      UGR_REG_CODE_DIM: shadow_rows = int'(data[ROW_W-1:0]);
      UGR_REG_COMMIT:
      if (data[UGR_COMMIT_REQUEST_LSB]) begin
        page_cols   = shadow_rows + INFO_COLS;
        commit_open = 1;
        commit_lo   = cycle;
      end
      default: ;
    endcase
  endfunction

  function automatic void note_read(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    if (addr != UGR_REG_COMMIT_STATUS || !commit_open) return;
    if (data[UGR_COMMIT_STATUS_BUSY_LSB]) begin
      commit_lo = cycle;
      return;
    end
    commit_open = 0;
    if (!data[UGR_COMMIT_STATUS_ERROR_LSB]) note_swap(commit_lo, cycle);
  endfunction

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    bit error;
    access (1, addr, data, unused, error);
    if (error) tb_error($sformatf("apb write %h = %h: unexpected PSLVERR", addr, data));
  endtask

  task automatic write_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                             input bit expect_error);
    logic [APB_DATA_W-1:0] unused;
    bit error;
    access (1, addr, data, unused, error);
    if (error != expect_error)
      tb_error($sformatf(
               "apb write %h = %h: PSLVERR %0d, expected %0d", addr, data, error, expect_error));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit error;
    access (0, addr, '0, data, error);
    if (error) tb_error($sformatf("apb read %h: unexpected PSLVERR", addr));
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input logic [APB_DATA_W-1:0] mask, input string what);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) != value)
      tb_error($sformatf(
               "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask
               ));
  endtask

  task automatic poll(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                      input logic [APB_DATA_W-1:0] mask, input string what);
    logic [APB_DATA_W-1:0] data;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      read(addr, data);
      if ((data & mask) == value) return;
    end
    tb_error(
        $sformatf(
        "%s: register %h still reads %h, waited for %h under mask %h", what, addr, data, value, mask
        ));
  endtask

  // firmware calls
  task automatic tbl_write_retry(int ptype, int row, offsets_t offsets);
    write(
        UGR_WIN_RETRY + APB_ADDR_W'(ptype * UGR_WIN_RETRY_PTYPE_STRIDE +
                                       row * UGR_WIN_RETRY_ROW_STRIDE),
        APB_DATA_W'(offsets));
  endtask

  task automatic tbl_write_retry_cfg(int ptype, int rows);
    write(UGR_WIN_RETRY_CFG + APB_ADDR_W'(ptype * UGR_WIN_RETRY_CFG_PTYPE_STRIDE),
          APB_DATA_W'(rows));
  endtask

  task automatic tbl_write_code(int row, int col, int shift, bit valid);
    write(UGR_WIN_CODE + APB_ADDR_W'(row * UGR_WIN_CODE_ROW_STRIDE + col * UGR_WIN_CODE_COL_STRIDE),
          APB_DATA_W'((32'(valid) << UGR_CODE_ENTRY_VALID_LSB) | 32'(shift)));
  endtask

  task automatic commit(output int epoch);
    logic [APB_DATA_W-1:0] data;
    write(UGR_REG_COMMIT, 32'(1) << UGR_COMMIT_REQUEST_LSB);
    poll(UGR_REG_COMMIT_STATUS, 0, 32'(1) << UGR_COMMIT_STATUS_BUSY_LSB, "commit");
    read(UGR_REG_EPOCH, data);
    epoch = int'(data[EPOCH_W-1:0]);
  endtask

  task automatic epoch_retired(input int epoch, output bit retired);
    logic [APB_DATA_W-1:0] data;
    write(UGR_REG_RETIRED, APB_DATA_W'(epoch));
    read(UGR_REG_RETIRED, data);
    retired = data[UGR_RETIRED_FLAG_LSB];
  endtask

  task automatic chan_enable(logic [NUM_CHANS-1:0] mask);
    write(UGR_REG_CHAN_ENABLE, APB_DATA_W'(mask));
  endtask

  task automatic chan_quiesce(logic [NUM_CHANS-1:0] mask);
    write(UGR_REG_CHAN_QUIESCE, APB_DATA_W'(mask));
  endtask

  task automatic chan_abort(logic [NUM_CHANS-1:0] mask);
    write(UGR_REG_CHAN_ABORT, APB_DATA_W'(mask));
  endtask

  task automatic chan_flush(logic [NUM_CHANS-1:0] mask);
    write(UGR_REG_CHAN_FLUSH, APB_DATA_W'(mask));
  endtask

  task automatic chan_status(input int chan, output logic [UGR_CHAN_STATUS_STRIDE-1:0] status);
    logic [APB_DATA_W-1:0] data;
    read(UGR_REG_CHAN_STATUS, data);
    status = data[chan*UGR_CHAN_STATUS_STRIDE+:UGR_CHAN_STATUS_STRIDE];
  endtask

  // configuration script of a case
  task automatic replay(string path, bit whole_script = 1);
    int fd;
    int code;
    int line;
    string opcode;
    logic [31:0] field1;
    logic [31:0] field2;
    logic [31:0] field3;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      if (whole_script) script_done = 1;
      return;
    end
    line = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s %h %h %h\n", opcode, field1, field2, field3);
      if (code <= 0) break;
      line++;
      if (code != 4) begin
        tb_error($sformatf("%s line %0d: %0d fields", path, line, code));
        break;
      end
      case (opcode)
        "W": write_check(field1[APB_ADDR_W-1:0], field2, field3[0]);
        "R":
        read_check(field1[APB_ADDR_W-1:0], field2, field3, $sformatf("apb.txt line %0d", line));
        "P": poll(field1[APB_ADDR_W-1:0], field2, field3, $sformatf("apb.txt line %0d", line));
        "D": repeat (int'(field1)) @(posedge clk);
        "E": begin
          while (cpl_count < int'(field1)) @(posedge clk);
        end
        "G": traffic_go = 1;
        default: tb_error($sformatf("%s line %0d: unknown opcode %s", path, line, opcode));
      endcase
    end
    $fclose(fd);
    if (whole_script) script_done = 1;
  endtask

endmodule
