module ugr_regs_epoch
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commit request from the register file
    input  logic      apb_epoch_commit,
    output logic      epoch_busy,
    output logic      epoch_copying,
    output logic      epoch_waiting,
    output logic      epoch_error,
    output code_err_e epoch_cause,
    output logic      epoch_done_pulse,
    output logic      epoch_error_pulse,

    // copy of the retry and llr shadows
    output logic  epoch_tables_copy_start,
    output slot_t epoch_tables_copy_slot,
    input  logic  tables_epoch_copy_done,

    // compile of the code shadow
    output logic      regs_code_compile_valid,
    output slot_t     regs_code_compile_slot,
    input  logic      code_regs_compile_done,
    input  code_err_e code_regs_compile_error,

    // live jobs per slot
    input logic  intake_regs_admit_valid,
    input slot_t intake_regs_admit_slot,
    input logic  out_regs_live_dec_valid,
    input slot_t out_regs_live_dec_slot,

    // epochs and slot roles
    output epoch_t                             epoch_active,
    output logic                               epoch_valid,
    output slot_t                              epoch_slot_draining,
    output slot_t                              epoch_slot_staging,
    output logic   [  EPOCH_W-1:0]             epoch_drain_number,
    output logic   [   LIVE_W-1:0]             epoch_drain_live,
    output logic   [NUM_SLOTS-1:0][LIVE_W-1:0] epoch_live,
    output logic                               epoch_swap,

    // retired query of the RETIRED register
    input  logic [EPOCH_W-1:0] apb_epoch_retired_number,
    output logic               epoch_retired
);

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_COPY,
    COMMIT_WAIT
  } commit_state_e;

  localparam slot_t SLOT_ACTIVE_RESET = slot_t'(0);
  localparam slot_t SLOT_DRAINING_RESET = slot_t'(1);
  localparam slot_t SLOT_STAGING_RESET = slot_t'(2);

  commit_state_e               state_q;
  commit_state_e               state_d;
  logic                        state_en;

  logic                        copy_seen_q;
  logic                        compile_seen_q;
  code_err_e                   compile_err_q;
  logic                        seen_en;
  logic                        copy_finished;

  logic                        start;
  logic                        fail;
  logic                        error_en;

  logic                        admit_s1_q;
  slot_t                       admit_slot_s1_q;
  logic                        live_dec_s1_q;
  slot_t                       live_dec_slot_s1_q;
  logic                        live_s1_en;

  epoch_t                      active_q;
  logic                        valid_q;
  slot_t                       draining_q;
  slot_t                       staging_q;
  logic                        drain_live_zero;
  logic                        drain_admit_pending;
  logic          [EPOCH_W-1:0] retired_distance;

  // commit sequence
  assign start = apb_epoch_commit && (state_q == COMMIT_IDLE);
  assign copy_finished = copy_seen_q && compile_seen_q;
  assign fail = (state_q == COMMIT_COPY) && copy_finished && (compile_err_q != CODE_ERR_NONE);
  assign drain_live_zero = epoch_live[draining_q] == '0;
  assign epoch_swap = (state_q == COMMIT_WAIT) && drain_live_zero;

  always_comb begin
    state_d = state_q;
    case (state_q)
      COMMIT_IDLE: if (start) state_d = COMMIT_COPY;
      COMMIT_COPY: begin
        if (copy_finished) state_d = fail ? COMMIT_IDLE : COMMIT_WAIT;
      end
      COMMIT_WAIT: if (epoch_swap) state_d = COMMIT_IDLE;
      default: state_d = COMMIT_IDLE;
    endcase
  end

  assign state_en = state_d != state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  // copy and compile ends
  assign seen_en = start || tables_epoch_copy_done || code_regs_compile_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_seen_q    <= 1'b0;
      compile_seen_q <= 1'b0;
      compile_err_q  <= CODE_ERR_NONE;
    end else if (seen_en) begin
      copy_seen_q    <= !start && (copy_seen_q || tables_epoch_copy_done);
      compile_seen_q <= !start && (compile_seen_q || code_regs_compile_done);
      if (start) begin
        compile_err_q <= CODE_ERR_NONE;
      end else if (code_regs_compile_done) begin
        compile_err_q <= code_regs_compile_error;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_tables_copy_start <= 1'b0;
      regs_code_compile_valid <= 1'b0;
    end else if (start || epoch_tables_copy_start) begin
      epoch_tables_copy_start <= start;
      regs_code_compile_valid <= start;
    end
  end

  assign epoch_tables_copy_slot = staging_q;
  assign regs_code_compile_slot = staging_q;

  // status of the last commit
  assign error_en = start || fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_error <= 1'b0;
      epoch_cause <= CODE_ERR_NONE;
    end else if (error_en) begin
      epoch_error <= fail;
      epoch_cause <= fail ? compile_err_q : CODE_ERR_NONE;
    end
  end

  assign epoch_busy = state_q != COMMIT_IDLE;
  assign epoch_copying = state_q == COMMIT_COPY;
  assign epoch_waiting = state_q == COMMIT_WAIT;
  assign epoch_done_pulse = epoch_swap;
  assign epoch_error_pulse = fail;

  // slot rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q           <= '{slot: SLOT_ACTIVE_RESET, number: '0};
      valid_q            <= 1'b0;
      draining_q         <= SLOT_DRAINING_RESET;
      staging_q          <= SLOT_STAGING_RESET;
      epoch_drain_number <= '0;
    end else if (epoch_swap) begin
      active_q.slot      <= staging_q;
      active_q.number    <= active_q.number + EPOCH_W'(1);
      valid_q            <= 1'b1;
      draining_q         <= active_q.slot;
      staging_q          <= draining_q;
      epoch_drain_number <= active_q.number;
    end
  end

  assign epoch_active = active_q;
  assign epoch_valid = valid_q;
  assign epoch_slot_draining = draining_q;
  assign epoch_slot_staging = staging_q;

  // Live counts. The events are registered first to keep the admission path short.
  assign live_s1_en = intake_regs_admit_valid || out_regs_live_dec_valid || admit_s1_q || live_dec_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_s1_q         <= 1'b0;
      admit_slot_s1_q    <= '0;
      live_dec_s1_q      <= 1'b0;
      live_dec_slot_s1_q <= '0;
    end else if (live_s1_en) begin
      admit_s1_q         <= intake_regs_admit_valid;
      admit_slot_s1_q    <= intake_regs_admit_slot;
      live_dec_s1_q      <= out_regs_live_dec_valid;
      live_dec_slot_s1_q <= out_regs_live_dec_slot;
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_live
    logic inc;
    logic dec;

    assign inc = admit_s1_q && (admit_slot_s1_q == slot_t'(slot));
    assign dec = live_dec_s1_q && (live_dec_slot_s1_q == slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_live[slot] <= '0;
      end else if (inc != dec) begin
        epoch_live[slot] <= inc ? epoch_live[slot] + LIVE_W'(1) : epoch_live[slot] - LIVE_W'(1);
      end
    end
  end

  // An admission made in the swap cycle belongs to the slot that has just started draining, and
  // its registered event reaches the count a cycle late. It is added here so that DRAIN and
  // RETIRED never show that epoch empty while the job is live.
  assign drain_admit_pending = admit_s1_q && (admit_slot_s1_q == draining_q);
  assign epoch_drain_live = epoch_live[draining_q] + LIVE_W'(drain_admit_pending);

  // retired query
  assign retired_distance = active_q.number - apb_epoch_retired_number;
  assign epoch_retired = (retired_distance != '0) && !retired_distance[EPOCH_W-1] &&
      !((apb_epoch_retired_number == epoch_drain_number) && (epoch_drain_live != '0));

endmodule
