module ugr_cal_hist
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CAL_AGE_W-1:0] regs_cal_age,

    // additions, with or without a clear of the page type first
    input  logic                                  add_valid,
    input  logic                                  add_reset,
    input  logic [CAL_ROW_W-1:0]                  add_row,
    input  logic [ CAL_BINS-1:0][CAL_COUNT_W-1:0] add_counts,
    output logic                                  add_ready,
    output logic                                  add_done,

    // row clears
    input  logic                 clear_valid,
    input  logic [CAL_ROW_W-1:0] clear_row,
    output logic                 clear_ready,

    // row reads of the apply
    input  logic                                fit_rd_valid,
    input  logic [CAL_ROW_W-1:0]                fit_rd_row,
    output logic                                fit_rd_ready,
    output logic                                fit_row_valid,
    output logic [ CAL_BINS-1:0][CAL_BIN_W-1:0] fit_row,

    // bin reads
    input  logic                        regs_cal_bin_rd_valid,
    input  cal_bin_rd_t                 regs_cal_bin_rd,
    output logic                        cal_regs_bin_rd_ready,
    output logic                        cal_regs_bin_rvalid,
    output logic        [CAL_BIN_W-1:0] cal_regs_bin_rdata
);

  localparam int unsigned ROW_BITS = CAL_BINS * CAL_BIN_W;
  localparam int unsigned QUADS = CAL_BINS / 4;
  localparam int unsigned QUAD_W = CAL_BIN_W + 2;
  localparam int unsigned TOTAL_W = CAL_BIN_W + 4;

  typedef logic [CAL_BINS-1:0][CAL_BIN_W-1:0] row_bins_t;

  // port order: an addition, then a bin read, a row clear, a row read of the apply
  logic add_busy_q;
  logic add_fire;
  logic bin_fire;
  logic clear_fire;
  logic fit_fire;

  assign add_ready = !add_busy_q;
  assign cal_regs_bin_rd_ready = !add_busy_q && !add_valid;
  assign clear_ready = !add_busy_q && !add_valid && !regs_cal_bin_rd_valid;
  assign fit_rd_ready = !add_busy_q && !add_valid && !regs_cal_bin_rd_valid && !clear_valid;

  assign add_fire = add_valid && add_ready;
  assign bin_fire = regs_cal_bin_rd_valid && cal_regs_bin_rd_ready;
  assign clear_fire = clear_valid && clear_ready;
  assign fit_fire = fit_rd_valid && fit_rd_ready;

  // addition in flight
  logic                                  sum_valid_s1;
  logic                                  sum_valid_s2;
  logic                                  total_valid_s3;
  logic                                  write_valid_s4;
  logic                                  reset_active_q;
  logic      [ BUCKET_W-1:0]             reset_bucket_q;
  logic                                  reset_last;
  logic      [CAL_ROW_W-1:0]             add_row_q;
  row_bins_t                             sum_s2;
  logic      [    QUADS-1:0][QUAD_W-1:0] quad_s3;
  logic                                  halve_s4;
  logic      [  TOTAL_W-1:0]             total;
  logic      [  TOTAL_W-1:0]             age_mask;
  row_bins_t                             rd_data;

  assign reset_last = reset_active_q && (reset_bucket_q == BUCKET_W'(NUM_BUCKETS - 1));
  assign add_done   = write_valid_s4 || reset_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_busy_q <= 1'b0;
    end else if (add_fire || add_done) begin
      add_busy_q <= add_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_row_q <= '0;
    end else if (add_fire) begin
      add_row_q <= add_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s1   <= 1'b0;
      sum_valid_s2   <= 1'b0;
      total_valid_s3 <= 1'b0;
      write_valid_s4 <= 1'b0;
    end else if (add_busy_q || add_fire) begin
      sum_valid_s1   <= add_fire && !add_reset;
      sum_valid_s2   <= sum_valid_s1;
      total_valid_s3 <= sum_valid_s2;
      write_valid_s4 <= total_valid_s3;
    end
  end

  // a clear of the page type writes its eight rows, the added one with the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_active_q <= 1'b0;
      reset_bucket_q <= '0;
    end else if (add_fire || reset_active_q) begin
      reset_active_q <= add_fire ? add_reset : !reset_last;
      reset_bucket_q <= add_fire ? '0 : reset_bucket_q + 1'b1;
    end
  end

  // bins plus counts
  always_ff @(posedge clk) begin
    if (sum_valid_s1) begin
      for (int bin = 0; bin < CAL_BINS; bin++) begin
        sum_s2[bin] <= rd_data[bin] + CAL_BIN_W'(add_counts[bin]);
      end
    end
  end

  // row total, in two stages
  always_ff @(posedge clk) begin
    if (sum_valid_s2) begin
      for (int quad = 0; quad < QUADS; quad++) begin
        quad_s3[quad] <= (QUAD_W'(sum_s2[4*quad]) + QUAD_W'(sum_s2[4*quad+1])) +
            (QUAD_W'(sum_s2[4*quad+2]) + QUAD_W'(sum_s2[4*quad+3]));
      end
    end
  end

  assign total = (TOTAL_W'(quad_s3[0]) + TOTAL_W'(quad_s3[1])) +
      (TOTAL_W'(quad_s3[2]) + TOTAL_W'(quad_s3[3]));
  assign age_mask = {TOTAL_W{1'b1}} << regs_cal_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halve_s4 <= 1'b0;
    end else if (total_valid_s3) begin
      halve_s4 <= (total & age_mask) != '0;
    end
  end

  // row being read
  typedef enum logic [1:0] {
    READ_ADD = 2'd0,
    READ_BIN = 2'd1,
    READ_FIT = 2'd2
  } read_kind_e;

  logic                             read_valid_q;
  read_kind_e                       read_kind_q;
  logic       [CAL_BIN_INDEX_W-1:0] read_bin_q;
  logic                             rd_en;
  logic       [      CAL_ROW_W-1:0] rd_addr;

  assign rd_en = (add_fire && !add_reset) || bin_fire || fit_fire;

  always_comb begin
    rd_addr = fit_rd_row;
    if (add_fire) begin
      rd_addr = add_row;
    end else if (bin_fire) begin
      rd_addr = {regs_cal_bin_rd.ptype, regs_cal_bin_rd.bucket};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_valid_q || rd_en) begin
      read_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q <= READ_ADD;
      read_bin_q  <= '0;
    end else if (rd_en) begin
      read_kind_q <= add_fire ? READ_ADD : (bin_fire ? READ_BIN : READ_FIT);
      read_bin_q  <= regs_cal_bin_rd.bin;
    end
  end

  // row write
  logic                      wr_en;
  logic      [CAL_ROW_W-1:0] wr_addr;
  row_bins_t                 wr_data;

  assign wr_en = clear_fire || write_valid_s4 || reset_active_q;

  always_comb begin
    wr_addr = clear_row;
    wr_data = '0;
    if (write_valid_s4) begin
      wr_addr = add_row_q;
      for (int bin = 0; bin < CAL_BINS; bin++) begin
        wr_data[bin] = halve_s4 ? (sum_s2[bin] >> 1) : sum_s2[bin];
      end
    end else if (reset_active_q) begin
      wr_addr = {add_row_q[CAL_ROW_W-1-:PTYPE_W], reset_bucket_q};
      if (reset_bucket_q == add_row_q[BUCKET_W-1:0]) begin
        for (int bin = 0; bin < CAL_BINS; bin++) begin
          wr_data[bin] = CAL_BIN_W'(add_counts[bin]);
        end
      end
    end
  end

  ugr_ram_1r1w #(
      .WIDTH(ROW_BITS),
      .DEPTH(CAL_ROWS)
  ) u_bins (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // read results
  assign fit_row_valid = read_valid_q && (read_kind_q == READ_FIT);
  assign fit_row = rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_bin_rvalid <= 1'b0;
    end else if (cal_regs_bin_rvalid || read_valid_q) begin
      cal_regs_bin_rvalid <= read_valid_q && (read_kind_q == READ_BIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_regs_bin_rdata <= '0;
    end else if (read_valid_q && (read_kind_q == READ_BIN)) begin
      cal_regs_bin_rdata <= rd_data[read_bin_q];
    end
  end

endmodule
