module ugr_xor
  import ugr_pkg::*;
#(
    parameter int unsigned COLS = COLS_MAX
) (
    input logic clk,
    input logic rst_n,

    // slot view
    output stripe_status_vec_t xor_slot_status,
    output tag_vec_t           xor_seq_bound,

    // open and close
    input logic                       regs_xor_open_valid,
    input stripe_open_t               regs_xor_open,
    input logic         [STRIPES-1:0] regs_xor_close,

    // binds and completions
    input logic         intake_xor_bind_valid,
    input stripe_bind_t intake_xor_bind,
    input logic         seq_xor_end_valid,
    input stripe_end_t  seq_xor_end,

    // member drains and verdicts
    input  code_cfg_vec_t code_slot_cfg,
    input  logic          verify_xor_pair_valid,
    input  dec_pair_t     verify_xor_pair,
    output logic          xor_seq_check_valid,
    output stripe_check_t xor_seq_check,
    input  logic          verify_seq_verdict_valid,
    input  verdict_t      verify_seq_verdict,
    input  logic          seq_verify_verdict_ready,

    // exact rebuild
    input  logic         seq_xor_rebuild_valid,
    input  rebuild_req_t seq_xor_rebuild,
    output logic         xor_seq_rebuild_ready,
    output logic         xor_verify_dec_valid,
    output dec_pair_t    xor_verify_dec,
    input  logic         verify_xor_dec_ready,

    // assisted reads
    input  logic        llr_xor_rd_valid,
    input  xor_rd_req_t llr_xor_rd_req,
    output line_t       xor_llr_rd_data
);

  assign xor_slot_status = '0;
  assign xor_seq_bound = '0;
  assign xor_seq_check_valid = 1'b0;
  assign xor_seq_check = '0;
  assign xor_seq_rebuild_ready = 1'b0;
  assign xor_verify_dec_valid = 1'b0;
  assign xor_verify_dec = '0;
  assign xor_llr_rd_data = '0;

  logic unused;
  assign unused = ^{clk, rst_n, regs_xor_open_valid, regs_xor_open, regs_xor_close,
                    intake_xor_bind_valid, intake_xor_bind, seq_xor_end_valid, seq_xor_end,
                    code_slot_cfg, verify_xor_pair_valid, verify_xor_pair,
                    verify_seq_verdict_valid, verify_seq_verdict, seq_verify_verdict_ready,
                    seq_xor_rebuild_valid, seq_xor_rebuild, verify_xor_dec_ready,
                    llr_xor_rd_valid, llr_xor_rd_req};

endmodule
