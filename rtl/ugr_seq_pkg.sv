package ugr_seq_pkg;

  import ugr_pkg::*;

  typedef enum logic [3:0] {
    PH_IDLE     = 4'd0,
    PH_RD_WANT  = 4'd1,
    PH_RD_PREP  = 4'd2,
    PH_RD_PORT  = 4'd3,
    PH_RD_OUT   = 4'd4,
    PH_RD_END   = 4'd5,
    PH_ESC      = 4'd6,
    PH_DEC_WANT = 4'd7,
    PH_DEC_PREP = 4'd8,
    PH_DEC_RUN  = 4'd9,
    PH_VERDICT  = 4'd10,
    PH_CPL_WANT = 4'd11,
    PH_CPL_PREP = 4'd12
  } seq_phase_e;

  typedef enum logic [1:0] {
    STAGE_H = 2'd0,
    STAGE_R = 2'd1,
    STAGE_T = 2'd2,
    STAGE_S = 2'd3
  } seq_stage_e;

  typedef enum logic [1:0] {
    CANCEL_NONE   = 2'd0,
    CANCEL_QUEUED = 2'd1,
    CANCEL_SENT   = 2'd2
  } seq_cancel_e;

  typedef struct packed {
    seq_stage_e             stage;
    logic [RETRY_ROW_W-1:0] row;
  } seq_esc_t;

  typedef struct packed {
    logic     more;
    seq_esc_t next;
  } seq_esc_step_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [PLANE_W-1:0] plane;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
  } seq_addr_t;

  typedef struct packed {
    logic [ITER_W-1:0]      iterations;
    logic [BIT_COUNT_W-1:0] corrected_bits;
  } seq_dec_stats_t;

  function automatic tag_vec_t tag_bit(input logic valid, input tag_t tag);
    tag_vec_t vec;
    vec      = '0;
    vec[tag] = valid;
    return vec;
  endfunction

  function automatic tag_vec_t first_set(input tag_vec_t vec);
    return vec & (~vec + NUM_TAGS'(1));
  endfunction

  function automatic tag_t tag_of(input tag_vec_t onehot);
    tag_t tag;
    tag = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      tag |= onehot[t] ? TAG_W'(t) : '0;
    end
    return tag;
  endfunction

  // next stage after a failed decode
  function automatic seq_esc_step_t escalate(input seq_esc_t esc,
                                             input logic [RETRY_COUNT_W-1:0] rows);
    seq_esc_step_t step;
    step.more = 1'b1;
    step.next = esc;
    case (esc.stage)
      STAGE_H: begin
        step.next.stage = (rows != '0) ? STAGE_R : STAGE_T;
        step.next.row   = '0;
      end
      STAGE_R: begin
        if (RETRY_COUNT_W'(esc.row) + RETRY_COUNT_W'(1) < rows) begin
          step.next.row = esc.row + RETRY_ROW_W'(1);
        end else begin
          step.next.stage = STAGE_T;
          step.next.row   = '0;
        end
      end
      STAGE_T: begin
        step.next.stage = STAGE_S;
        step.next.row   = '0;
      end
      default: begin
        step.more = 1'b0;
      end
    endcase
    return step;
  endfunction

  // Stage S needs a complete stage-T page, so a failed stage-T read is repeated at the same
  // offsets instead of moving on. The row field counts the tries there.
  function automatic seq_esc_step_t escalate_read(input seq_esc_t esc,
                                                  input logic [RETRY_COUNT_W-1:0] rows);
    seq_esc_step_t step;
    step = escalate(esc, rows);
    if (esc.stage == STAGE_T) begin
      step.more     = 32'(esc.row) + 1 < T_READ_TRIES;
      step.next     = esc;
      step.next.row = esc.row + RETRY_ROW_W'(1);
    end
    return step;
  endfunction

endpackage
