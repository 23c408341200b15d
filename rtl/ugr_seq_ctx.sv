module ugr_seq_ctx
  import ugr_pkg::*;
  import ugr_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission
    input logic                      admit_valid,
    input tag_t                      admit_tag,
    input logic                      admit_admitted,
    input seq_phase_e                admit_phase,
    input cpl_status_e               admit_status,
    input chan_t                     admit_chan,
    input slot_t                     admit_slot,
    input logic        [PTYPE_W-1:0] admit_ptype,

    // reads
    input tag_vec_t               read_grant_hit,
    input tag_vec_t               read_fire_hit,
    input tag_vec_t               read_kill_hit,
    input logic     [  GEN_W-1:0] read_fire_gen,
    input logic     [STEPS_W-1:0] read_fire_steps,
    input logic                   read_fire_bank,
    input tag_vec_t               accept_hit,
    input tag_vec_t               end_hit,
    input tag_vec_t               end_ok,
    input tag_vec_t               end_abort_hit,
    input tag_vec_t               end_abort,
    input tag_vec_t               cancel_queue_hit,
    input tag_vec_t               cancel_sent_hit,
    input tag_vec_t               restart_clear_hit,
    input tag_vec_t               timed_out_hit,
    input tag_vec_t               expired_hit,

    // read-end events
    input tag_vec_t    e_pick_hit,
    input tag_vec_t    e1_hit,
    input seq_phase_e  e1_phase,
    input cpl_status_e e1_status,
    input logic        e1_esc_we,
    input seq_esc_t    e1_esc,
    input logic        e1_sense_error,

    // decodes and verdicts
    input tag_vec_t    dispatch_hit,
    input tag_vec_t    dec_fire_hit,
    input tag_vec_t    r1_hit,
    input seq_phase_e  r1_phase,
    input cpl_status_e r1_status,
    input logic        r1_esc_we,
    input seq_esc_t    r1_esc,
    input logic        r1_decoded,
    input logic        r1_clean,
    input tag_vec_t    v1_hit,
    input cpl_status_e v1_status,
    input logic        v1_write,
    input out_slot_t   v1_out_slot,

    // completions
    input tag_vec_t cpl_grant_hit,
    input tag_vec_t out_fire_hit,

    // state of every job
    output tag_vec_t                                 in_rd_want,
    output tag_vec_t                                 in_rd_out,
    output tag_vec_t                                 in_rd_end,
    output tag_vec_t                                 in_dec_want,
    output tag_vec_t                                 in_cpl_want,
    output tag_vec_t    [NUM_CHANS-1:0]              on_chan,
    output chan_t       [ NUM_TAGS-1:0]              chan_q,
    output slot_t       [ NUM_TAGS-1:0]              slot_q,
    output logic        [ NUM_TAGS-1:0][PTYPE_W-1:0] ptype_q,
    output seq_esc_t    [ NUM_TAGS-1:0]              esc_q,
    output logic        [ NUM_TAGS-1:0][  GEN_W-1:0] gen_q,
    output logic        [ NUM_TAGS-1:0][STEPS_W-1:0] steps_q,
    output cpl_status_e [ NUM_TAGS-1:0]              status_q,
    output out_slot_t   [ NUM_TAGS-1:0]              out_slot_q,
    output seq_cancel_e [ NUM_TAGS-1:0]              cancel_q,
    output tag_vec_t                                 admitted_q,
    output tag_vec_t                                 issued_q,
    output tag_vec_t                                 iss_bank_q,
    output tag_vec_t                                 decoded_q,
    output tag_vec_t                                 dec_bank_q,
    output tag_vec_t                                 clean_q,
    output tag_vec_t                                 sense_error_q,
    output tag_vec_t                                 slot_valid_q,
    output tag_vec_t                                 write_data_q,
    output tag_vec_t                                 end_ok_q,
    output tag_vec_t                                 end_abort_q,
    output tag_vec_t                                 timed_out_q,
    output tag_vec_t                                 restart_q,
    output tag_vec_t                                 expired_q
);

  tag_vec_t                  admit_hit;
  tag_vec_t                  phase_en;
  seq_phase_e [NUM_TAGS-1:0] phase_q;
  seq_phase_e [NUM_TAGS-1:0] phase_d;

  assign admit_hit = tag_bit(admit_valid, admit_tag);

  // Events of one cycle always name different jobs, because a job waits in exactly one phase
  // and each phase has a single way out.
  assign phase_en = admit_hit | read_grant_hit | read_fire_hit | read_kill_hit | accept_hit |
      end_hit | e_pick_hit | e1_hit | dispatch_hit | dec_fire_hit | r1_hit | v1_hit |
      cpl_grant_hit | out_fire_hit;

  always_comb begin
    phase_d = phase_q;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (admit_hit[t]) begin
        phase_d[t] = admit_phase;
      end
      if (read_grant_hit[t]) begin
        phase_d[t] = PH_RD_PREP;
      end
      if (read_fire_hit[t]) begin
        phase_d[t] = PH_RD_PORT;
      end
      if (read_kill_hit[t]) begin
        phase_d[t] = PH_RD_WANT;
      end
      if (accept_hit[t]) begin
        phase_d[t] = PH_RD_OUT;
      end
      if (end_hit[t]) begin
        phase_d[t] = PH_RD_END;
      end
      if (e_pick_hit[t]) begin
        phase_d[t] = PH_ESC;
      end
      if (e1_hit[t]) begin
        phase_d[t] = e1_phase;
      end
      if (dispatch_hit[t]) begin
        phase_d[t] = PH_DEC_PREP;
      end
      if (dec_fire_hit[t]) begin
        phase_d[t] = PH_DEC_RUN;
      end
      if (r1_hit[t]) begin
        phase_d[t] = r1_phase;
      end
      if (v1_hit[t]) begin
        phase_d[t] = PH_CPL_WANT;
      end
      if (cpl_grant_hit[t]) begin
        phase_d[t] = PH_CPL_PREP;
      end
      if (out_fire_hit[t]) begin
        phase_d[t] = PH_IDLE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {NUM_TAGS{PH_IDLE}};
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (phase_en[t]) begin
          phase_q[t] <= phase_d[t];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      in_rd_want[t]  = phase_q[t] == PH_RD_WANT;
      in_rd_out[t]   = phase_q[t] == PH_RD_OUT;
      in_rd_end[t]   = phase_q[t] == PH_RD_END;
      in_dec_want[t] = phase_q[t] == PH_DEC_WANT;
      in_cpl_want[t] = phase_q[t] == PH_CPL_WANT;
      for (int unsigned c = 0; c < NUM_CHANS; c++) begin
        on_chan[c][t] = chan_q[t] == CHAN_W'(c);
      end
    end
  end

  // fields captured at admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q     <= '0;
      slot_q     <= '0;
      ptype_q    <= '0;
      admitted_q <= '0;
    end else if (admit_valid) begin
      chan_q[admit_tag]     <= admit_chan;
      slot_q[admit_tag]     <= admit_slot;
      ptype_q[admit_tag]    <= admit_ptype;
      admitted_q[admit_tag] <= admit_admitted;
    end
  end

  // escalation position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esc_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          esc_q[t].stage <= STAGE_H;
          esc_q[t].row   <= '0;
        end else if (e1_hit[t] && e1_esc_we) begin
          esc_q[t] <= e1_esc;
        end else if (r1_hit[t] && r1_esc_we) begin
          esc_q[t] <= r1_esc;
        end
      end
    end
  end

  // The generation is kept across jobs of a tag, so that a late page of an earlier job never
  // matches a new read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q      <= '0;
      steps_q    <= '0;
      issued_q   <= '0;
      iss_bank_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          steps_q[t]  <= '0;
          issued_q[t] <= 1'b0;
        end else if (read_fire_hit[t]) begin
          gen_q[t]      <= read_fire_gen;
          steps_q[t]    <= read_fire_steps;
          issued_q[t]   <= 1'b1;
          iss_bank_q[t] <= read_fire_bank;
        end
      end
    end
  end

  // outcome so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q     <= '0;
      dec_bank_q    <= '0;
      clean_q       <= '0;
      sense_error_q <= '0;
      status_q      <= {NUM_TAGS{CPL_UNCORRECTABLE}};
      slot_valid_q  <= '0;
      write_data_q  <= '0;
      out_slot_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t]) begin
          decoded_q[t]     <= 1'b0;
          clean_q[t]       <= 1'b0;
          sense_error_q[t] <= 1'b0;
          status_q[t]      <= admit_status;
          slot_valid_q[t]  <= 1'b0;
          write_data_q[t]  <= 1'b0;
        end else if (e1_hit[t]) begin
          sense_error_q[t] <= sense_error_q[t] || e1_sense_error;
          status_q[t]      <= e1_status;
        end else if (r1_hit[t]) begin
          status_q[t] <= r1_status;
          if (r1_decoded) begin
            decoded_q[t]  <= 1'b1;
            dec_bank_q[t] <= iss_bank_q[t];
            clean_q[t]    <= r1_clean;
          end
        end else if (v1_hit[t]) begin
          status_q[t]     <= v1_status;
          slot_valid_q[t] <= 1'b1;
          write_data_q[t] <= v1_write;
          out_slot_q[t]   <= v1_out_slot;
        end
      end
    end
  end

  // Read ends waiting for the event pipeline. The abort bit for sense_error is kept from the cycle
  // in which the read ended, because a flush can end many reads at once and the pipeline takes
  // one per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_ok_q    <= '0;
      end_abort_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (end_hit[t]) begin
          end_ok_q[t] <= end_ok[t];
        end
        if (end_abort_hit[t]) begin
          end_abort_q[t] <= end_abort[t];
        end
      end
    end
  end

  // cancel and timeout state of the outstanding read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q    <= {NUM_TAGS{CANCEL_NONE}};
      timed_out_q <= '0;
      expired_q   <= '0;
      restart_q   <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (admit_hit[t] || read_fire_hit[t]) begin
          cancel_q[t]    <= CANCEL_NONE;
          timed_out_q[t] <= 1'b0;
          expired_q[t]   <= 1'b0;
          restart_q[t]   <= 1'b0;
        end else begin
          if (cancel_queue_hit[t]) begin
            cancel_q[t] <= CANCEL_QUEUED;
          end else if (cancel_sent_hit[t]) begin
            cancel_q[t] <= CANCEL_SENT;
          end
          if (timed_out_hit[t]) begin
            timed_out_q[t] <= 1'b1;
          end
          if (expired_hit[t]) begin
            expired_q[t] <= 1'b1;
          end
          if (accept_hit[t] || cancel_sent_hit[t]) begin
            restart_q[t] <= 1'b1;
          end else if (restart_clear_hit[t]) begin
            restart_q[t] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
