module ugr_ram_sp_bench #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  ugr_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit check_pending;
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] expected_addr;
  int unsigned checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      word[chunk*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // drive the next access, then compare the read issued on the previous edge
  task automatic step(input bit access, input bit write, input int unsigned address);
    @(negedge clk);
    en = access;
    we = write;
    addr = ADDR_WIDTH'(address);
    wdata = random_word();

    // new inputs are settled, so a combinational path from them shows up
    #1;
    if (check_pending) begin
      checked++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("ugr_ram_sp %0dx%0d: addr %0d read %h, expected %h", DEPTH, WIDTH,
                   expected_addr, rdata, expected);
        end
      end
    end
    check_pending = 0;
    if (access && write) begin
      model[addr]   = wdata;
      written[addr] = 1;
    end else if (access && written[addr]) begin
      expected = model[addr];
      expected_addr = addr;
      check_pending = 1;
    end
  endtask

  initial begin
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    done = 0;
    errors = 0;
    checked = 0;
    check_pending = 0;
    foreach (written[address]) written[address] = 0;

    // fill, random traffic, then read everything back
    for (int unsigned address = 0; address < DEPTH; address++) begin
      step(1, 1, address);
    end
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      step($urandom_range(9) < 7, $urandom_range(1) == 1, $urandom_range(DEPTH - 1));
    end
    for (int unsigned address = 0; address < DEPTH; address++) begin
      step(1, 0, address);
    end
    step(0, 0, 0);

    if (checked < DEPTH + CYCLES / 5) begin
      $display("ugr_ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, checked);
      errors++;
    end
    $display("ugr_ram_sp %0dx%0d: %0d reads checked, %0d errors", DEPTH, WIDTH, checked, errors);
    done = 1;
  end

endmodule
