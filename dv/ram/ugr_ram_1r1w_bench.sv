module ugr_ram_1r1w_bench #(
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

  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;

  ugr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit check_pending;
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] expected_addr;
  int unsigned checked;
  int unsigned collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] word;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      word[chunk*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // a read takes the model before the write of the same edge
  task automatic step(input bit read, input int unsigned read_address, input bit write,
                      input int unsigned write_address);
    @(negedge clk);
    rd_en   = read;
    rd_addr = ADDR_WIDTH'(read_address);
    wr_en   = write;
    wr_addr = ADDR_WIDTH'(write_address);
    wr_data = random_word();

    // new inputs are settled, so a combinational path from them shows up
    #1;
    if (check_pending) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("ugr_ram_1r1w %0dx%0d: addr %0d read %h, expected %h", DEPTH, WIDTH,
                   expected_addr, rd_data, expected);
        end
      end
    end
    check_pending = 0;
    if (read && written[rd_addr]) begin
      expected = model[rd_addr];
      expected_addr = rd_addr;
      check_pending = 1;
      if (write && wr_addr == rd_addr) begin
        collisions++;
      end
    end
    if (write) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1;
    end
  endtask

  initial begin
    rd_en = 0;
    rd_addr = '0;
    wr_en = 0;
    wr_addr = '0;
    wr_data = '0;
    done = 0;
    errors = 0;
    checked = 0;
    check_pending = 0;
    collisions = 0;
    foreach (written[address]) written[address] = 0;

    // fill, random traffic with read and write on one address, then read back
    for (int unsigned address = 0; address < DEPTH; address++) begin
      step(0, 0, 1, address);
    end
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int unsigned read_address = $urandom_range(DEPTH - 1);
      automatic
      int unsigned
      write_address = $urandom_range(
          3
      ) == 0 ? read_address : $urandom_range(
          DEPTH - 1
      );
      step($urandom_range(9) < 6, read_address, $urandom_range(9) < 6, write_address);
    end
    for (int unsigned address = 0; address < DEPTH; address++) begin
      step(1, address, 0, 0);
    end
    step(0, 0, 0, 0);

    if (checked < DEPTH + CYCLES / 4 || collisions < CYCLES / 20) begin
      $display("ugr_ram_1r1w %0dx%0d: only %0d reads and %0d collisions checked", DEPTH, WIDTH,
               checked, collisions);
      errors++;
    end
    $display("ugr_ram_1r1w %0dx%0d: %0d reads (%0d on the written address) checked, %0d errors",
             DEPTH, WIDTH, checked, collisions, errors);
    done = 1;
  end

endmodule
