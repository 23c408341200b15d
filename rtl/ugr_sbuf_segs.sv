module ugr_sbuf_segs
  import ugr_pkg::*;
#(
    localparam int unsigned MAP_W = PLANE_SEGS_MAX * SEG_W
) (
    input logic clk,
    input logic rst_n,

    output logic                   init_done,
    output logic [SEG_COUNT_W-1:0] free_segs,

    // reservation and release
    input logic          reserve_valid,
    input sbuf_reserve_t reserve,
    input logic          release_valid,
    input tag_t          release_tag,

    // queued line writes of the tag at the head of the release queue
    output tag_t drain_tag,
    input  logic drain_busy,

    // release walk starting, once those writes have drained
    output logic walk_start_valid,
    output tag_t walk_start_tag,

    // map rows for the sense ports, granted one per cycle
    input  logic [NUM_CHANS-1:0] row_req,
    input  tag_t [NUM_CHANS-1:0] row_tag,
    output logic [NUM_CHANS-1:0] row_gnt,
    output logic [    MAP_W-1:0] row_data,

    // map rows for the decoder reads
    input  logic             map_rd_en,
    input  tag_t             map_rd_tag,
    output logic [MAP_W-1:0] map_rd_data,

    // map rows for the soft reads
    input  logic             soft_map_rd_en,
    input  tag_t             soft_map_rd_tag,
    output logic [MAP_W-1:0] soft_map_rd_data,

    // tags whose map is filled and not released
    output tag_vec_t plane_ready
);

  // Two reservations of one tag can be outstanding when a tag is reused before the release of
  // its previous job has been walked, so the per-tag counts run to two.
  localparam int unsigned RSV_COUNT_W = 2;
  localparam int unsigned QUEUE_DEPTH = NUM_TAGS;

  typedef logic [SEG_W-1:0] seg_id_t;
  typedef seg_id_t [PLANE_SEGS_MAX-1:0] seg_map_t;
  typedef logic [PLANE_SEGS_W-1:0] seg_index_t;

  // free list
  logic                            free_pop_valid;
  seg_id_t                         free_pop_id;
  logic                            free_pop;
  logic                            free_push;
  seg_id_t                         free_push_id;

  logic                            list_ready;
  logic                            free_load;

  // per-tag state
  logic          [   NUM_TAGS-1:0] held_q;
  logic          [RSV_COUNT_W-1:0] reserved_count_q   [NUM_TAGS];
  logic          [RSV_COUNT_W-1:0] release_count_q    [NUM_TAGS];
  seg_index_t                      tag_segs_q         [NUM_TAGS];
  logic          [   NUM_TAGS-1:0] map_ready;
  logic                            release_accept;
  tag_vec_t                        release_hit;
  tag_vec_t                        plane_ready_next;

  // fill queue and engine
  sbuf_reserve_t                   fill_head;
  logic                            fill_head_valid;
  logic                            fill_start;
  logic                            fill_active_q;
  tag_t                            fill_tag_q;
  seg_index_t                      fill_segs_q;
  seg_index_t                      fill_index_q;
  seg_map_t                        fill_map_q;
  seg_map_t                        fill_map_next;
  logic                            fill_step;
  logic                            fill_last;

  // release queue and walk
  tag_t                            release_head;
  logic                            release_head_valid;
  logic                            walk_start;
  logic                            walk_load_q;
  logic                            walk_active_q;
  tag_t                            walk_tag_q;
  seg_index_t                      walk_segs_q;
  seg_index_t                      walk_index_q;
  seg_map_t                        walk_map_q;
  logic                            walk_last;

  // map copy for the ports and the walk
  logic                            map_a_rd_en;
  tag_t                            map_a_rd_tag;
  logic                            walk_gnt;

  ugr_sbuf_freelist u_freelist (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(list_ready),
      .pop_valid(free_pop_valid),
      .pop_id   (free_pop_id),
      .pop      (free_pop),
      .push     (free_push),
      .push_id  (free_push_id)
  );

  // free count
  // the free count is loaded once the reset walk has filled the list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (list_ready) begin
      init_done <= 1'b1;
    end
  end

  assign free_load = list_ready && !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_segs <= '0;
    end else if (free_load || reserve_valid || free_push) begin
      if (free_load) begin
        free_segs <= SEG_COUNT_W'(NUM_SEGS);
      end else begin
        free_segs <= free_segs + SEG_COUNT_W'(free_push) -
            (reserve_valid ? SEG_COUNT_W'(reserve.segs) : '0);
      end
    end
  end

  // a release counts only against a reservation not yet released
  assign release_accept = release_valid &&
      reserved_count_q[release_tag] != release_count_q[release_tag];

  assign map_ready = held_q & ~release_pending_vec();

  function automatic logic [NUM_TAGS-1:0] release_pending_vec();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      release_pending_vec[tag] = release_count_q[tag] != 0;
    end
  endfunction

  // The registered copy rises a cycle after the map and falls in the cycle after the release,
  // so it is never set for a map that is not ready.
  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      release_hit[tag] = release_accept && release_tag == TAG_W'(tag);
    end
  end

  assign plane_ready_next = map_ready & ~release_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plane_ready <= '0;
    end else if (plane_ready_next != plane_ready) begin
      plane_ready <= plane_ready_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        reserved_count_q[tag] <= '0;
        release_count_q[tag]  <= '0;
      end
    end else if (reserve_valid || release_accept || walk_last) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        reserved_count_q[tag] <= reserved_count_q[tag] +
            RSV_COUNT_W'(reserve_valid && reserve.tag == TAG_W'(tag)) -
            RSV_COUNT_W'(walk_last && walk_tag_q == TAG_W'(tag));
        release_count_q[tag] <= release_count_q[tag] +
            RSV_COUNT_W'(release_accept && release_tag == TAG_W'(tag)) -
            RSV_COUNT_W'(walk_last && walk_tag_q == TAG_W'(tag));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if ((fill_step && fill_last) || walk_last) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (fill_step && fill_last && fill_tag_q == TAG_W'(tag)) begin
          held_q[tag] <= 1'b1;
        end else if (walk_last && walk_tag_q == TAG_W'(tag)) begin
          held_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      tag_segs_q[fill_head.tag] <= fill_head.segs;
    end
  end

  // fill queue
  ugr_sbuf_fifo #(
      .WIDTH($bits(sbuf_reserve_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_fill_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (reserve_valid),
      .push_data (reserve),
      .head_valid(fill_head_valid),
      .head_data (fill_head),
      .pop       (fill_start)
  );

  // A reused tag waits until the map of its previous job has been walked back.
  assign fill_start = fill_head_valid && !fill_active_q && !held_q[fill_head.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
    end else if (fill_start || (fill_step && fill_last)) begin
      fill_active_q <= fill_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      fill_tag_q  <= fill_head.tag;
      fill_segs_q <= fill_head.segs;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_index_q <= '0;
    end else if (fill_start || fill_step) begin
      fill_index_q <= fill_start ? '0 : fill_index_q + 1'b1;
    end
  end

  assign fill_step = fill_active_q && free_pop_valid;
  assign fill_last = fill_index_q == fill_segs_q - 1'b1;
  assign free_pop  = fill_step;

  always_comb begin
    fill_map_next = fill_map_q;
    fill_map_next[fill_index_q] = free_pop_id;
  end

  always_ff @(posedge clk) begin
    if (fill_step) begin
      fill_map_q <= fill_map_next;
    end
  end

  // The whole row is rewritten at every step, because the register files have no write mask.
  ugr_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(NUM_TAGS)
  ) u_map_ports (
      .clk    (clk),
      .rd_en  (map_a_rd_en),
      .rd_addr(map_a_rd_tag),
      .rd_data(row_data),
      .wr_en  (fill_step),
      .wr_addr(fill_tag_q),
      .wr_data(fill_map_next)
  );

  ugr_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(NUM_TAGS)
  ) u_map_decoder (
      .clk    (clk),
      .rd_en  (map_rd_en),
      .rd_addr(map_rd_tag),
      .rd_data(map_rd_data),
      .wr_en  (fill_step),
      .wr_addr(fill_tag_q),
      .wr_data(fill_map_next)
  );

  ugr_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(NUM_TAGS)
  ) u_map_soft (
      .clk    (clk),
      .rd_en  (soft_map_rd_en),
      .rd_addr(soft_map_rd_tag),
      .rd_data(soft_map_rd_data),
      .wr_en  (fill_step),
      .wr_addr(fill_tag_q),
      .wr_data(fill_map_next)
  );

  // row reads: ports by fixed priority, then the release walk
  always_comb begin
    row_gnt = '0;
    map_a_rd_tag = release_head;
    for (int port = NUM_CHANS - 1; port >= 0; port--) begin
      if (row_req[port] && map_ready[row_tag[port]]) begin
        row_gnt = '0;
        row_gnt[port] = 1'b1;
        map_a_rd_tag = row_tag[port];
      end
    end
  end

  assign walk_gnt = walk_start && row_gnt == '0;
  assign map_a_rd_en = row_gnt != '0 || walk_gnt;

  // release queue
  ugr_sbuf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_release_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (release_accept),
      .push_data (release_tag),
      .head_valid(release_head_valid),
      .head_data (release_head),
      .pop       (walk_gnt)
  );

  assign drain_tag = release_head;
  assign walk_start_valid = walk_gnt;
  assign walk_start_tag = release_head;

  // walk: wait for the fill and the queued writes, read the row, push one id per cycle
  assign walk_start = release_head_valid && !walk_active_q && !walk_load_q && held_q[release_head] &&
      !drain_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_load_q <= 1'b0;
    end else if (walk_gnt || walk_load_q) begin
      walk_load_q <= walk_gnt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
    end else if (walk_load_q || walk_last) begin
      walk_active_q <= walk_load_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_gnt) begin
      walk_tag_q  <= release_head;
      walk_segs_q <= tag_segs_q[release_head];
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load_q) begin
      walk_map_q <= row_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= '0;
    end else if (walk_load_q || walk_active_q) begin
      walk_index_q <= walk_load_q ? '0 : walk_index_q + 1'b1;
    end
  end

  assign walk_last = walk_active_q && walk_index_q == walk_segs_q - 1'b1;
  assign free_push = walk_active_q;
  assign free_push_id = walk_map_q[walk_index_q];

endmodule
