module ugr_code_layers_chk
  import ugr_pkg::*;
#(
    parameter int unsigned POS_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              swap,
    input logic              pass_last,
    input logic              pad_on,
    input logic              s3_valid_q,
    input logic [ POS_W-1:0] s3_pos_q,
    input logic [ POS_W-1:0] length_q,
    input logic [       1:0] list_write,
    input logic              done,
    input logic [CIRC_W-1:0] entries
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (start) busy_q <= 1'b1;
    else if (swap && pass_last) busy_q <= 1'b0;
  end

  ugr_code_layers_start_idle :
  assert property (start |-> !busy_q);

  ugr_code_layers_fill_done :
  assert property (swap |-> !pad_on);

  ugr_code_layers_write_in_layer :
  assert property (s3_valid_q |-> s3_pos_q < length_q);

  ugr_code_layers_length_bound :
  assert property (32'(length_q) <= LAYER_WEIGHT_MAX);

  ugr_code_layers_write_while_busy :
  assert property (|list_write |-> busy_q);

  ugr_code_layers_entries_bound :
  assert property (done |-> 32'(entries) <= CIRCS_MAX);

endmodule

bind ugr_code_layers ugr_code_layers_chk #(
    .POS_W(POS_W)
) u_ugr_code_layers_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .swap      (swap),
    .pass_last (pass_last),
    .pad_on    (pad_on),
    .s3_valid_q(s3_valid_q),
    .s3_pos_q  (s3_pos_q),
    .length_q  (length_q),
    .list_write(list_write),
    .done      (done),
    .entries   (entries)
);
