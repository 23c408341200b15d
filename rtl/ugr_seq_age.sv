module ugr_seq_age
  import ugr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    admit_valid,
    input  tag_t                    admit_tag,
    output tag_vec_t [NUM_TAGS-1:0] elders
);

  // Only the upper triangle is stored: bit (i, j) with i < j is set when job i was admitted
  // before job j. Admitting a tag rewrites its whole row and column.
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_row
    assign elders[i][i] = 1'b0;

    for (genvar j = i + 1; j < NUM_TAGS; j++) begin : g_col
      logic first_older_q;
      logic pair_en;

      assign pair_en = admit_valid && (admit_tag == TAG_W'(i) || admit_tag == TAG_W'(j));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_older_q <= 1'b0;
        end else if (pair_en) begin
          first_older_q <= (admit_tag == TAG_W'(j));
        end
      end

      assign elders[j][i] = first_older_q;
      assign elders[i][j] = !first_older_q;
    end
  end

endmodule
