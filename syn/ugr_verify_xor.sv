// Synthesis only. ugr_verify and ugr_xor joined as in ugr_top, so that the member pairs, the
// verdicts and the rebuild stream are timed from register to register across both units.
module ugr_verify_xor
  import ugr_pkg::*;
  import ugr_xor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoded codewords
    input  logic      [BF_ENGINES-1:0] bf_verify_dec_valid,
    input  dec_pair_t [BF_ENGINES-1:0] bf_verify_dec,
    output logic      [BF_ENGINES-1:0] verify_bf_dec_ready,
    input  logic                       ms_verify_dec_valid,
    input  dec_pair_t                  ms_verify_dec,
    output logic                       verify_ms_dec_ready,

    // code
    input  code_cfg_vec_t code_slot_cfg,
    output logic          verify_code_valid,
    output code_col_req_t verify_code_req,
    input  pair_list_t    code_verify_list,

    // output slots
    input  logic      [OUT_SLOTS-1:0] out_verify_slot_free,
    output logic                      verify_out_alloc_valid,
    output out_slot_t                 verify_out_alloc_slot,
    output logic                      verify_out_wr_valid,
    output out_wr_t                   verify_out_wr,

    // verdicts
    output logic     verify_seq_verdict_valid,
    output verdict_t verify_seq_verdict,
    input  logic     seq_verify_verdict_ready,

    // per-die statistics
    input  logic                     seq_verify_stat_valid,
    input  stat_event_t              seq_verify_stat,
    input  logic                     regs_verify_stat_valid,
    input  stat_req_t                regs_verify_stat_req,
    output logic        [STAT_W-1:0] verify_regs_stat_rdata,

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

    // member checks
    output logic          xor_seq_check_valid,
    output stripe_check_t xor_seq_check,

    // exact rebuild
    input  logic         seq_xor_rebuild_valid,
    input  rebuild_req_t seq_xor_rebuild,
    output logic         xor_seq_rebuild_ready,

    // assisted reads
    input  logic        llr_xor_rd_valid,
    input  xor_rd_req_t llr_xor_rd,
    output line_t       xor_llr_rd_data
);

  // between the two units
  logic      verify_xor_pair_valid;
  dec_pair_t verify_xor_pair;
  logic      xor_verify_dec_valid;
  dec_pair_t xor_verify_dec;
  logic      verify_xor_dec_ready;

  ugr_verify u_verify (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bf_verify_dec_valid     (bf_verify_dec_valid),
      .bf_verify_dec           (bf_verify_dec),
      .verify_bf_dec_ready     (verify_bf_dec_ready),
      .ms_verify_dec_valid     (ms_verify_dec_valid),
      .ms_verify_dec           (ms_verify_dec),
      .verify_ms_dec_ready     (verify_ms_dec_ready),
      .code_slot_cfg           (code_slot_cfg),
      .verify_code_valid       (verify_code_valid),
      .verify_code_req         (verify_code_req),
      .code_verify_list        (code_verify_list),
      .out_verify_slot_free    (out_verify_slot_free),
      .verify_out_alloc_valid  (verify_out_alloc_valid),
      .verify_out_alloc_slot   (verify_out_alloc_slot),
      .verify_out_wr_valid     (verify_out_wr_valid),
      .verify_out_wr           (verify_out_wr),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_verify_verdict_ready(seq_verify_verdict_ready),
      .seq_verify_stat_valid   (seq_verify_stat_valid),
      .seq_verify_stat         (seq_verify_stat),
      .regs_verify_stat_valid  (regs_verify_stat_valid),
      .regs_verify_stat_req    (regs_verify_stat_req),
      .verify_regs_stat_rdata  (verify_regs_stat_rdata),
      .xor_verify_dec_valid    (xor_verify_dec_valid),
      .xor_verify_dec          (xor_verify_dec),
      .verify_xor_dec_ready    (verify_xor_dec_ready),
      .verify_xor_pair_valid   (verify_xor_pair_valid),
      .verify_xor_pair         (verify_xor_pair)
  );

  ugr_xor u_xor (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .code_slot_cfg           (code_slot_cfg),
      .xor_slot_status         (xor_slot_status),
      .xor_seq_bound           (xor_seq_bound),
      .regs_xor_open_valid     (regs_xor_open_valid),
      .regs_xor_open           (regs_xor_open),
      .regs_xor_close          (regs_xor_close),
      .intake_xor_bind_valid   (intake_xor_bind_valid),
      .intake_xor_bind         (intake_xor_bind),
      .verify_xor_pair_valid   (verify_xor_pair_valid),
      .verify_xor_pair         (verify_xor_pair),
      .xor_seq_check_valid     (xor_seq_check_valid),
      .xor_seq_check           (xor_seq_check),
      .verify_seq_verdict_valid(verify_seq_verdict_valid),
      .verify_seq_verdict      (verify_seq_verdict),
      .seq_verify_verdict_ready(seq_verify_verdict_ready),
      .seq_xor_end_valid       (seq_xor_end_valid),
      .seq_xor_end             (seq_xor_end),
      .seq_xor_rebuild_valid   (seq_xor_rebuild_valid),
      .xor_seq_rebuild_ready   (xor_seq_rebuild_ready),
      .seq_xor_rebuild         (seq_xor_rebuild),
      .xor_verify_dec_valid    (xor_verify_dec_valid),
      .xor_verify_dec          (xor_verify_dec),
      .verify_xor_dec_ready    (verify_xor_dec_ready),
      .llr_xor_rd_valid        (llr_xor_rd_valid),
      .llr_xor_rd_req          (llr_xor_rd),
      .xor_llr_rd_data         (xor_llr_rd_data)
  );

endmodule
