module ugr_sbuf_segs_chk
  import ugr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        init_done,
    input logic     [ SEG_COUNT_W-1:0] free_segs,
    input logic                        reserve_valid,
    input logic     [PLANE_SEGS_W-1:0] reserve_segs,
    input logic                        fill_step,
    input logic                        fill_start,
    input logic     [PLANE_SEGS_W-1:0] fill_index,
    input logic     [PLANE_SEGS_W-1:0] fill_segs,
    input logic                        free_pop_valid,
    input logic                        free_push,
    input logic                        release_accept,
    input logic                        walk_last,
    input tag_vec_t                    map_ready,
    input tag_vec_t                    plane_ready
);

  logic armed;

  ugr_chk_arm u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .armed(armed)
  );

  default clocking @(posedge clk);
  endclocking
  default disable iff (!armed);

  localparam int unsigned COUNT_W = 12;

  logic [COUNT_W-1:0] unfilled;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] queued_releases;
  logic [COUNT_W-1:0] queued_fills;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfilled <= '0;
    end else if (reserve_valid || fill_step) begin
      unfilled <= unfilled + (reserve_valid ? COUNT_W'(reserve_segs) : '0) - COUNT_W'(fill_step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (fill_step || free_push) begin
      held <= held + COUNT_W'(fill_step) - COUNT_W'(free_push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_releases <= '0;
    end else if (release_accept || walk_last) begin
      queued_releases <= queued_releases + COUNT_W'(release_accept) - COUNT_W'(walk_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_fills <= '0;
    end else if (reserve_valid || fill_start) begin
      queued_fills <= queued_fills + COUNT_W'(reserve_valid) - COUNT_W'(fill_start);
    end
  end

  // every segment is free, reserved and not yet in a map, or held in a map
  ugr_sbuf_segment_count :
  assert property (init_done |-> COUNT_W'(free_segs) + unfilled + held == COUNT_W'(NUM_SEGS));

  ugr_sbuf_fill_has_id :
  assert property (fill_step |-> free_pop_valid);

  ugr_sbuf_fill_in_map :
  assert property (fill_step |-> fill_index < fill_segs && 32'(fill_segs) <= PLANE_SEGS_MAX);

  ugr_sbuf_fill_reserved :
  assert property (fill_start |-> unfilled != 0);

  ugr_sbuf_reserve_after_init :
  assert property (reserve_valid |-> init_done);

  ugr_sbuf_plane_ready_filled :
  assert property ((plane_ready & ~map_ready) == '0);

  ugr_sbuf_fill_queue_room :
  assert property (reserve_valid |-> queued_fills < COUNT_W'(NUM_TAGS));

  ugr_sbuf_release_queue_room :
  assert property (release_accept |-> queued_releases < COUNT_W'(NUM_TAGS));

endmodule

bind ugr_sbuf_segs ugr_sbuf_segs_chk u_ugr_sbuf_segs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .free_segs     (free_segs),
    .reserve_valid (reserve_valid),
    .reserve_segs  (reserve.segs),
    .fill_step     (fill_step),
    .fill_start    (fill_start),
    .fill_index    (fill_index_q),
    .fill_segs     (fill_segs_q),
    .free_pop_valid(free_pop_valid),
    .free_push     (free_push),
    .release_accept(release_accept),
    .walk_last     (walk_last),
    .map_ready     (map_ready),
    .plane_ready   (plane_ready)
);
