module ugr_reset_sync_chk (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  ugr_reset_sync_assert :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  // release only after two edges with the input released
  ugr_reset_sync_release :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in) && $past(rst_n_in, 2));

endmodule

bind ugr_reset_sync ugr_reset_sync_chk u_ugr_reset_sync_chk (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
);
