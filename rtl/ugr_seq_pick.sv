module ugr_seq_pick
  import ugr_pkg::*;
(
    input  tag_vec_t                req,
    input  tag_vec_t [NUM_TAGS-1:0] elders,
    output logic                    grant_valid,
    output tag_vec_t                grant,
    output tag_t                    grant_tag
);

  // a requester wins when no older job requests
  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      grant[t] = req[t] && !(|(req & elders[t]));
    end
  end

  assign grant_valid = |req;

  // one-hot to binary
  always_comb begin
    grant_tag = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      grant_tag |= grant[t] ? TAG_W'(t) : '0;
    end
  end

endmodule
