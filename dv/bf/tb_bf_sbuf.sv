module tb_bf_sbuf
  import ugr_pkg::*;
#(
    parameter int unsigned READY_PCT = 70,
    parameter int unsigned DELAY_MAX = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic         bf_sbuf_rd_valid,
    input  sbuf_rd_req_t bf_sbuf_rd_req,
    output logic         sbuf_bf_rd_ready,
    output logic         llr_bf_pair_valid,
    output hard_pair_t   llr_bf_pair,
    output logic         llr_bf_count_valid,
    output hard_count_t  llr_bf_count
);

  localparam int unsigned PLANE_LINES = NUM_TAGS * COLS_MAX;

  line_t planes[PLANE_LINES];
  int unsigned erased_threshold;
  longint unsigned cycle;
  sbuf_rd_req_t queue[$];
  longint unsigned due[$];
  longint unsigned last_due;
  int unsigned ones;
  int unsigned cols;
  logic count_pending;
  longint unsigned count_due;
  tag_t count_tag;

  task automatic load(string dir, int unsigned threshold);
    $readmemh({dir, "/planes.hex"}, planes);
    erased_threshold = threshold;
  endtask

  function automatic int unsigned line_ones(line_t line);
    int unsigned count = 0;
    for (int l = 0; l < LIFT; l++) count += int'(line[l]);
    return count;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      queue.delete();
      due.delete();
      last_due <= 0;
      ones <= 0;
      cols <= 0;
      count_pending <= 1'b0;
      sbuf_bf_rd_ready <= 1'b0;
      llr_bf_pair_valid <= 1'b0;
      llr_bf_count_valid <= 1'b0;
    end else begin
      longint unsigned when;
      int unsigned delay;
      cycle <= cycle + 1;
      sbuf_bf_rd_ready <= ($urandom % 100) < READY_PCT;
      llr_bf_pair_valid <= 1'b0;
      llr_bf_count_valid <= 1'b0;

      // requests keep their order, each after its own delay
      if (bf_sbuf_rd_valid && sbuf_bf_rd_ready) begin
        delay = $urandom() % DELAY_MAX;
        when  = cycle + 2 + longint'(delay);
        if (when <= last_due) when = last_due + 1;
        queue.push_back(bf_sbuf_rd_req);
        due.push_back(when);
        last_due <= when;
      end

      if (queue.size() != 0 && due[0] <= cycle) begin
        sbuf_rd_req_t head;
        int unsigned  page_ones;
        head = queue.pop_front();
        void'(due.pop_front());
        llr_bf_pair_valid <= 1'b1;
        llr_bf_pair.tag <= head.tag;
        llr_bf_pair.pair <= head.pair;
        llr_bf_pair.cols_valid <= head.cols_valid;
        llr_bf_pair.first <= head.first;
        llr_bf_pair.last <= head.last;
        page_ones = head.first ? 0 : ones;
        for (int h = 0; h < 2; h++) begin
          if (head.cols_valid[h]) begin
            line_t line;
            line = planes[int'(head.tag)*COLS_MAX+2*int'(head.pair)+h];
            llr_bf_pair.data[h] <= line;
            page_ones += line_ones(line);
          end else begin
            llr_bf_pair.data[h] <= {8{$urandom}};
          end
        end
        ones <= page_ones;
        cols <= 2 * int'(head.pair) + int'(head.cols_valid[1]) + 1;
        if (head.last) begin
          count_pending <= 1'b1;
          delay = $urandom() % 4;
          count_due <= cycle + 1 + longint'(delay);
          count_tag <= head.tag;
        end
      end

      if (count_pending && count_due <= cycle) begin
        count_pending <= 1'b0;
        llr_bf_count_valid <= 1'b1;
        llr_bf_count.tag <= count_tag;
        llr_bf_count.ones <= BIT_COUNT_W'(ones);
        llr_bf_count.erased <= (cols * LIFT - ones) <= erased_threshold;
      end
    end
  end

endmodule
