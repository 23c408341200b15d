module ugr_reset_sync_tb;

  localparam int unsigned PULSES = 2000;

  logic clk = 0;
  logic rst_n_in;
  logic rst_n_out;
  int unsigned released_edges;
  int unsigned errors;
  int unsigned releases;

  always #5 clk = ~clk;

  ugr_reset_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // reference: output follows two rising edges seen with the input released
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      released_edges <= 0;
    end else if (released_edges < 2) begin
      released_edges <= released_edges + 1;
    end
  end

  task automatic compare(input string where);
    logic expected;
    expected = rst_n_in && released_edges >= 2;
    if (rst_n_out !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("%t %s: rst_n_out %b, expected %b", $time, where, rst_n_out, expected);
      end
    end
  endtask

  // sample just after the falling edge, clear of inputs driven on it
  always @(negedge clk) begin
    #0.1;
    if ($time > 20) begin
      compare("negedge");
    end
  end

  initial begin
    errors   = 0;
    releases = 0;
    rst_n_in = 0;
    repeat (3) @(posedge clk);

    // release and assert between edges, never on one
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      repeat ($urandom_range(3) + 1) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n_in = 1;
      releases++;
      repeat ($urandom_range(6) + 1) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n_in = 0;
      #0.5;
      compare("assert");
    end

    if (errors != 0 || releases != PULSES) begin
      $fatal(1, "ugr_reset_sync_tb FAIL, %0d errors", errors);
    end
    $display("ugr_reset_sync_tb PASS, %0d releases", releases);
    $finish;
  end

endmodule
