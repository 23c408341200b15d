package ugr_line_pkg;

  import ugr_pkg::*;

  // ones counts of a line
  localparam int unsigned POP_GROUP = 16;
  localparam int unsigned POP_GROUP_W = $clog2(POP_GROUP + 1);
  localparam int unsigned LINE_GROUPS = LIFT / POP_GROUP;
  localparam int unsigned LANE_COUNT_W = $clog2(LIFT + 1);

  typedef logic [POP_GROUP_W-1:0] group_count_t;
  typedef group_count_t [LINE_GROUPS-1:0] line_groups_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;

  // out[l] = value[(l - shift) mod LIFT]
  function automatic line_t rotate_up(line_t value, logic [SHIFT_W-1:0] shift);
    line_t result;
    result = value;
    for (int unsigned b = 0; b < SHIFT_W; b++) begin
      if (shift[b]) begin
        result = (result << (1 << b)) | (result >> (LIFT - (1 << b)));
      end
    end
    return result;
  endfunction

  // Both counts are balanced adder trees, and a line is counted in two steps (groups, then their
  // sum) so that the count can be split across pipeline stages.
  function automatic group_count_t group_ones(logic [POP_GROUP-1:0] value);
    logic [1:0] level1[POP_GROUP/2];
    logic [2:0] level2[POP_GROUP/4];
    logic [3:0] level3[POP_GROUP/8];
    for (int unsigned i = 0; i < POP_GROUP / 2; i++) begin
      level1[i] = {1'b0, value[2*i]} + {1'b0, value[2*i+1]};
    end
    for (int unsigned i = 0; i < POP_GROUP / 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < POP_GROUP / 8; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  function automatic lane_count_t line_ones(line_groups_t groups);
    logic [  POP_GROUP_W:0] level1[LINE_GROUPS/2];
    logic [POP_GROUP_W+1:0] level2[LINE_GROUPS/4];
    logic [POP_GROUP_W+2:0] level3[LINE_GROUPS/8];
    for (int unsigned i = 0; i < LINE_GROUPS / 2; i++) begin
      level1[i] = {1'b0, groups[2*i]} + {1'b0, groups[2*i+1]};
    end
    for (int unsigned i = 0; i < LINE_GROUPS / 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < LINE_GROUPS / 8; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

endpackage
