module tb_ms_soft
  import ugr_pkg::*;
#(
    parameter int unsigned JOBS_MAX  = 128,
    parameter int unsigned READY_PCT = 70,
    parameter int unsigned DELAY_MAX = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic                           ms_llr_table_valid,
    input  llr_rd_req_t                    ms_llr_table_req,
    input  logic                           ms_sbuf_soft_rd_valid,
    output logic                           sbuf_ms_soft_rd_ready,
    input  soft_rd_req_t                   ms_sbuf_soft_rd_req,
    output logic                           llr_ms_col_valid,
    output soft_col_t                      llr_ms_col,
    input  logic                           ms_sbuf_slot_release_valid,
    input  logic         [SOFT_SLOT_W-1:0] ms_sbuf_slot_release_slot
);

  localparam int unsigned LINES = JOBS_MAX * COLS_MAX;

  logic [LIFT*LLR_W-1:0] llr_mem[LINES];
  line_t hard_mem[LINES];

  // what the bench asked for, per tag
  int unsigned tag_job[NUM_TAGS];
  ms_req_t tag_req[NUM_TAGS];
  int unsigned tag_cols[NUM_TAGS];

  longint unsigned cycle;
  longint unsigned table_cycle;
  llr_rd_req_t table_req;
  logic table_seen;
  int unsigned next_col;
  soft_rd_req_t queue[$];
  longint unsigned due[$];
  longint unsigned last_due;
  int unsigned release_owed;
  logic [SOFT_SLOT_W-1:0] release_slot;
  int unsigned errors;
  int unsigned loads;

  task automatic load(string dir);
    $readmemh({dir, "/llr.hex"}, llr_mem);
    $readmemh({dir, "/hard.hex"}, hard_mem);
    errors = 0;
    loads  = 0;
  endtask

  function automatic void fail(string message);
    errors++;
    $display("ERROR tb_ms_soft %0d: %s", cycle, message);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      queue.delete();
      due.delete();
      last_due <= 0;
      table_seen <= 1'b0;
      next_col <= 0;
      release_owed <= 0;
      sbuf_ms_soft_rd_ready <= 1'b0;
      llr_ms_col_valid <= 1'b0;
    end else begin
      longint unsigned when;
      int unsigned delay;
      cycle <= cycle + 1;
      sbuf_ms_soft_rd_ready <= ($urandom % 100) < READY_PCT;
      llr_ms_col_valid <= 1'b0;

      if (ms_llr_table_valid) begin
        if (next_col != 0) fail("table request in the middle of a load");
        table_seen  <= 1'b1;
        table_cycle <= cycle;
        table_req   <= ms_llr_table_req;
      end

      // reads in column order, the first well after the table request
      if (ms_sbuf_soft_rd_valid && sbuf_ms_soft_rd_ready) begin
        soft_rd_req_t request;
        ms_req_t job;
        request = ms_sbuf_soft_rd_req;
        job = tag_req[request.tag];
        if (int'(request.col) != next_col) begin
          fail($sformatf("soft read of column %0d, expected %0d", request.col, next_col));
        end
        if (request.soft_slot != job.soft_slot) fail("soft read from the wrong slot");
        if (request.last != (int'(request.col) == tag_cols[request.tag] - 1)) begin
          fail("soft read last flag");
        end
        if (request.col == 0) begin
          loads++;
          if (!table_seen || cycle < table_cycle + longint'(LLR_RD_LATENCY) + 1) begin
            fail("first soft read too close to its table request");
          end
          if (table_req.slot != job.slot || table_req.ptype != job.ptype ||
              table_req.bucket != job.bucket || table_req.assist != job.assist) begin
            fail($sformatf("table request for tag %0d does not match its job", request.tag));
          end
        end
        next_col <= request.last ? 0 : int'(request.col) + 1;
        if (request.last) table_seen <= 1'b0;
        delay = $urandom() % DELAY_MAX;
        when  = cycle + 2 + longint'(delay);
        if (when <= last_due) when = last_due + 1;
        queue.push_back(request);
        due.push_back(when);
        last_due <= when;
      end

      if (queue.size() != 0 && due[0] <= cycle) begin
        soft_rd_req_t head;
        int unsigned  line;
        head = queue.pop_front();
        void'(due.pop_front());
        line = tag_job[head.tag] * COLS_MAX + int'(head.col);
        llr_ms_col_valid <= 1'b1;
        llr_ms_col.tag   <= head.tag;
        llr_ms_col.col   <= head.col;
        llr_ms_col.last  <= head.last;
        llr_ms_col.llr   <= llr_col_t'(llr_mem[line]);
        llr_ms_col.hard  <= hard_mem[line];
        if (head.last) begin
          release_owed <= release_owed + 1;
          release_slot <= tag_req[head.tag].soft_slot;
        end
      end

      // one release per load, after its last column
      if (ms_sbuf_slot_release_valid) begin
        if (release_owed == 0) fail("slot release without a finished load");
        else if (ms_sbuf_slot_release_slot != release_slot) fail("release of the wrong slot");
        release_owed <= release_owed - 1;
      end
    end
  end

endmodule
