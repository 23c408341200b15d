module ugr_ram_sp_tb;

  // flops, the flop limit, and macro tilings in depth, width and both
  localparam int unsigned BENCHES = 9;
  localparam int unsigned WIDTHS[BENCHES] = '{64, 100, 64, 8, 256, 72, 256, 512, 180};
  localparam int unsigned DEPTHS[BENCHES] = '{16, 40, 64, 513, 256, 300, 512, 256, 149};

  logic clk = 0;
  logic [BENCHES-1:0] done;
  int unsigned errors[BENCHES];

  always #5 clk = ~clk;

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    ugr_ram_sp_bench #(
        .WIDTH(WIDTHS[bench]),
        .DEPTH(DEPTHS[bench])
    ) u_bench (
        .clk   (clk),
        .done  (done[bench]),
        .errors(errors[bench])
    );
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) begin
      $fatal(1, "ugr_ram_sp_tb FAIL, %0d errors", total);
    end
    $display("ugr_ram_sp_tb PASS");
    $finish;
  end

endmodule
