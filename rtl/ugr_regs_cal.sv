module ugr_regs_cal
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access, decided in the apb access cycle
    input  logic                  apb_cal_select,
    input  logic [APB_ADDR_W-1:0] apb_cal_addr,
    input  logic [APB_DATA_W-1:0] apb_cal_wdata,
    input  logic                  apb_cal_write,
    input  logic                  epoch_copying,
    output logic                  cal_apb_refused,
    output logic [APB_DATA_W-1:0] cal_apb_rdata,
    output logic                  cal_apply_running,

    // ugr_cal
    output cal_cfg_t                         regs_cal_cfg,
    output logic                             regs_cal_apply_valid,
    output logic            [NUM_PTYPES-1:0] regs_cal_apply_mask,
    output logic                             regs_cal_clear_valid,
    output logic            [NUM_PTYPES-1:0] regs_cal_clear_mask,
    output logic                             regs_cal_samples_clear,
    input  cal_status_t                      cal_regs_status,
    input  cal_record_vec_t                  cal_regs_record
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned RECORD_PTYPE_LSB = $clog2(UGR_REG_CAL_RECORD_STRIDE);
  localparam int unsigned RECORD_SPAN = NUM_PTYPES * UGR_REG_CAL_RECORD_STRIDE;
  localparam logic [APB_DATA_W-1:0] CTRL_RESET = APB_DATA_W'(UGR_CAL_CTRL_RESET);
  localparam logic [CAL_MIN_W-1:0] MIN_RESET = CAL_MIN_W'(1);

  logic                   sel_ctrl;
  logic                   sel_scale;
  logic                   sel_min;
  logic                   sel_apply;
  logic                   sel_clear;
  logic                   sel_status;
  logic                   sel_samples;
  logic                   sel_record;
  logic [    PTYPE_W-1:0] record_ptype;

  logic                   enable_q;
  logic [    CAL_K_W-1:0] k_q;
  logic [  CAL_AGE_W-1:0] age_q;
  logic [CAL_SCALE_W-1:0] scale_q;
  logic [  CAL_MIN_W-1:0] min_q;

  logic [  CAL_AGE_W-1:0] wdata_age;
  logic [  CAL_MIN_W-1:0] wdata_min;
  logic [ NUM_PTYPES-1:0] wdata_apply;
  logic [ NUM_PTYPES-1:0] wdata_clear;

  logic                   apply_start;
  logic                   clear_start;
  logic                   samples_write;
  logic                   apply_pending_q;
  logic                   apply_pending_en;
  logic                   clear_pending_q;
  logic                   clear_pending_en;
  logic                   clear_running;

  function automatic logic is_reg(input logic [APB_ADDR_W-1:0] addr,
                                  input logic [APB_ADDR_W-1:0] offset);
    return (addr >> WORD_LSB) == (offset >> WORD_LSB);
  endfunction

  // register select
  assign sel_ctrl = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_CTRL);
  assign sel_scale = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_SCALE);
  assign sel_min = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_MIN);
  assign sel_apply = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_APPLY);
  assign sel_clear = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_CLEAR);
  assign sel_status = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_STATUS);
  assign sel_samples = apb_cal_select && is_reg(apb_cal_addr, UGR_REG_CAL_SAMPLES);
  assign sel_record = apb_cal_select && (32'(apb_cal_addr) >= 32'(UGR_REG_CAL_RECORD)) &&
      (32'(apb_cal_addr) < 32'(UGR_REG_CAL_RECORD) + RECORD_SPAN);
  assign record_ptype = apb_cal_addr[RECORD_PTYPE_LSB+:PTYPE_W];

  assign wdata_age = apb_cal_wdata[UGR_CAL_CTRL_AGE_LSB+:UGR_CAL_CTRL_AGE_W];
  assign wdata_min = apb_cal_wdata[UGR_CAL_MIN_COUNT_LSB+:UGR_CAL_MIN_COUNT_W];
  assign wdata_apply = apb_cal_wdata[UGR_CAL_APPLY_PTYPES_LSB+:UGR_CAL_APPLY_PTYPES_W];
  assign wdata_clear = apb_cal_wdata[UGR_CAL_CLEAR_PTYPES_LSB+:UGR_CAL_CLEAR_PTYPES_W];

  // An apply or clear runs from its accepted write, before ugr_cal shows busy, so the pending
  // flops cover the cycles until the busy bit of ugr_cal rises.
  assign cal_apply_running = apply_pending_q || cal_regs_status.busy;
  assign clear_running = clear_pending_q || cal_regs_status.clear_busy;

  // refusals, a zero mask is never refused and has no effect
  assign cal_apb_refused = (sel_ctrl && (32'(wdata_age) < CAL_AGE_MIN)) ||
      (sel_min && (wdata_min == '0)) ||
      (sel_apply && (wdata_apply != '0) && (cal_apply_running || clear_running || epoch_copying)) ||
      (sel_clear && (wdata_clear != '0) && (cal_apply_running || clear_running));

  // live settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= CTRL_RESET[UGR_CAL_CTRL_ENABLE_LSB];
      k_q      <= CTRL_RESET[UGR_CAL_CTRL_K_LSB+:UGR_CAL_CTRL_K_W];
      age_q    <= CTRL_RESET[UGR_CAL_CTRL_AGE_LSB+:UGR_CAL_CTRL_AGE_W];
    end else if (apb_cal_write && sel_ctrl) begin
      enable_q <= apb_cal_wdata[UGR_CAL_CTRL_ENABLE_LSB];
      k_q      <= apb_cal_wdata[UGR_CAL_CTRL_K_LSB+:UGR_CAL_CTRL_K_W];
      age_q    <= wdata_age;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= CAL_SCALE_W'(CAL_SCALE_DEFAULT);
    end else if (apb_cal_write && sel_scale) begin
      scale_q <= apb_cal_wdata[UGR_CAL_SCALE_S_LSB+:UGR_CAL_SCALE_S_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_q <= MIN_RESET;
    end else if (apb_cal_write && sel_min) begin
      min_q <= wdata_min;
    end
  end

  assign regs_cal_cfg  = '{enable: enable_q, k: k_q, age: age_q, scale: scale_q, min: min_q};

  // apply and clear requests, one-cycle pulses after the write
  assign apply_start   = apb_cal_write && sel_apply && (wdata_apply != '0);
  assign clear_start   = apb_cal_write && sel_clear && (wdata_clear != '0);
  assign samples_write = apb_cal_write && sel_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cal_apply_valid   <= 1'b0;
      regs_cal_clear_valid   <= 1'b0;
      regs_cal_samples_clear <= 1'b0;
    end else if (apply_start || clear_start || samples_write || regs_cal_apply_valid ||
                 regs_cal_clear_valid || regs_cal_samples_clear) begin
      regs_cal_apply_valid   <= apply_start;
      regs_cal_clear_valid   <= clear_start;
      regs_cal_samples_clear <= samples_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cal_apply_mask <= '0;
    end else if (apply_start) begin
      regs_cal_apply_mask <= wdata_apply;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cal_clear_mask <= '0;
    end else if (clear_start) begin
      regs_cal_clear_mask <= wdata_clear;
    end
  end

  // pending until ugr_cal shows busy
  assign apply_pending_en = apply_start || (apply_pending_q && cal_regs_status.busy);
  assign clear_pending_en = clear_start || (clear_pending_q && cal_regs_status.clear_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_pending_q <= 1'b0;
    end else if (apply_pending_en) begin
      apply_pending_q <= apply_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
    end else if (clear_pending_en) begin
      clear_pending_q <= clear_start;
    end
  end

  // read data in the access cycle
  always_comb begin
    cal_apb_rdata = '0;
    if (sel_ctrl) begin
      cal_apb_rdata[UGR_CAL_CTRL_ENABLE_LSB] = enable_q;
      cal_apb_rdata[UGR_CAL_CTRL_K_LSB+:UGR_CAL_CTRL_K_W] = k_q;
      cal_apb_rdata[UGR_CAL_CTRL_AGE_LSB+:UGR_CAL_CTRL_AGE_W] = age_q;
    end else if (sel_scale) begin
      cal_apb_rdata[UGR_CAL_SCALE_S_LSB+:UGR_CAL_SCALE_S_W] = scale_q;
    end else if (sel_min) begin
      cal_apb_rdata[UGR_CAL_MIN_COUNT_LSB+:UGR_CAL_MIN_COUNT_W] = min_q;
    end else if (sel_status) begin
      cal_apb_rdata[UGR_CAL_STATUS_BUSY_LSB] = cal_apply_running;
      cal_apb_rdata[UGR_CAL_STATUS_CLEAR_BUSY_LSB] = clear_running;
      cal_apb_rdata[UGR_CAL_STATUS_WRITTEN_LSB+:UGR_CAL_STATUS_WRITTEN_W] =
          cal_regs_status.rows_written;
      cal_apb_rdata[UGR_CAL_STATUS_SKIPPED_LSB+:UGR_CAL_STATUS_SKIPPED_W] =
          cal_regs_status.rows_skipped;
      cal_apb_rdata[UGR_CAL_STATUS_PTYPES_SKIPPED_LSB+:UGR_CAL_STATUS_PTYPES_SKIPPED_W] =
          cal_regs_status.ptypes_skipped;
    end else if (sel_samples) begin
      cal_apb_rdata[UGR_CAL_SAMPLES_ADDED_LSB+:UGR_CAL_SAMPLES_ADDED_W] = cal_regs_status.added;
      cal_apb_rdata[UGR_CAL_SAMPLES_DROPPED_LSB+:UGR_CAL_SAMPLES_DROPPED_W] =
          cal_regs_status.dropped;
    end else if (sel_record) begin
      cal_apb_rdata[UGR_CAL_RECORD_PAIRS_LSB+:UGR_CAL_RECORD_PAIRS_W] =
          cal_regs_record[record_ptype].pairs;
      cal_apb_rdata[UGR_CAL_RECORD_STEP_LSB+:UGR_CAL_RECORD_STEP_W] =
          cal_regs_record[record_ptype].step;
      cal_apb_rdata[UGR_CAL_RECORD_VALID_LSB] = cal_regs_record[record_ptype].valid;
    end
  end

endmodule
