module ugr_ms_issue_chk
  import ugr_pkg::*;
  import ugr_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                        running,
    input logic                                        fire,
    input logic                                        arrive,
    input layer_circ_t [               1:0]            arrival_circ,
    input logic        [         ROW_W-1:0]            arrival_row,
    input layer_circ_t [               1:0]            picked_circ,
    input logic                                        picked_layer_first,
    input logic        [$clog2(WINDOW)-1:0]            pick,
    input logic        [        WINDOW-1:0]            front,
    input logic        [WINDOW_COUNT_W-1:0]            count_q,
    input logic        [      COLS_MAX-1:0]            pending_q,
    input logic        [         ROW_W-1:0]            rows_q,
    input logic        [               1:0]            phase2_issue_clear_en,
    input logic        [               1:0][COL_W-1:0] phase2_issue_clear_col
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default disable iff (!armed);
  default clocking @(posedge clk);
  endclocking

  // scoreboard
  for (genvar h = 0; h < 2; h++) begin : g_half
    ugr_ms_issue_issue_clear :
    assert property (fire && picked_circ[h].valid |-> !pending_q[picked_circ[h].col]);

    ugr_ms_issue_write_pending :
    assert property (phase2_issue_clear_en[h] |-> pending_q[phase2_issue_clear_col[h]]);

    ugr_ms_issue_list_parity :
    assert property (arrive && arrival_circ[h].valid |->
        arrival_circ[h].col[0] == 1'(h) && 32'(arrival_circ[h].col) < COLS_MAX);
  end

  // front layer only
  ugr_ms_issue_pick_front :
  assert property (fire |-> running && front[pick]);

  ugr_ms_issue_first_at_head :
  assert property (fire && picked_layer_first |-> pick == '0);

  ugr_ms_issue_window_bound :
  assert property (count_q <= WINDOW_COUNT_W'(WINDOW));

  ugr_ms_issue_list_entry :
  assert property (arrive |-> (arrival_circ[0].valid || arrival_circ[1].valid) && arrival_row < rows_q);

endmodule

bind ugr_ms_issue ugr_ms_issue_chk u_ms_issue_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .running               (running),
    .fire                  (fire),
    .arrive                (arrive),
    .arrival_circ          (arrival.circ),
    .arrival_row           (arrival.row),
    .picked_circ           (picked.circ),
    .picked_layer_first    (picked.layer_first),
    .pick                  (pick),
    .front                 (front),
    .count_q               (count_q),
    .pending_q             (pending_q),
    .rows_q                (rows_q),
    .phase2_issue_clear_en (phase2_issue_clear_en),
    .phase2_issue_clear_col(phase2_issue_clear_col)
);
