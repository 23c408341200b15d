module ugr_tb_req
  import ugr_pkg::*;
  import ugr_tb_pkg::*;
(
    input logic clk,
    input logic block_rst_n,

    output logic [NUM_CHANS-1:0] req_valid,
    input  logic [NUM_CHANS-1:0] req_ready,
    output req_t [NUM_CHANS-1:0] req_data
);

  localparam int NUM_LINES_MAX = 1 << 20;

  // lines still to present, per channel, in order
  int     pending          [NUM_CHANS]                  [$];
  bit     presenting       [NUM_CHANS] = '{default: 0};
  int     presenting_line  [NUM_CHANS] = '{default: 0};
  longint last_accept      [NUM_CHANS] = '{default: 0};
  bit     was_in_reset = 0;
  bit     pause            [NUM_CHANS] = '{default: 0};
  // lines from this index on wait, -1 lets every line go
  int     hold_from        [NUM_CHANS] = '{default: -1};
  longint line_accepted    [NUM_CHANS]                  [int];
  // no line is presented before this cycle, so one presented then is accepted in the next
  longint send_at          [NUM_CHANS] = '{default: 0};

  // duplicates the testbench adds: after line index of channel c is accepted, a request with its
  // tag goes to the planned channel while the job is held in flight
  int     dup_plan         [int];
  req_t   dup_queue        [NUM_CHANS]                  [$];
  bit     presenting_dup   [NUM_CHANS] = '{default: 0};
  int     dups_planned = 0;

  task automatic load(string dir);
    string path;
    int fd;
    int code;
    logic [31:0] gap;
    logic [31:0] fields[9];
    req_line_t line;

    for (int c = 0; c < NUM_CHANS; c++) begin
      req_lines[c].delete();
      line_state[c].delete();
      pending[c].delete();
      path = $sformatf("%s/req%0d.txt", dir, c);
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s", path));
        continue;
      end
      while (!$feof(
          fd
      )) begin
        code = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h\n",
            gap,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8]
        );
        if (code <= 0) break;
        if (code != 10 || fields[7] > 32'hff || fields[8] > 32'hff) begin
          tb_error($sformatf(
                   "%s line %0d: %0d fields, flags %h, stripe %h",
                   path,
                   req_lines[c].size() + 1,
                   code,
                   fields[7],
                   fields[8]
                   ));
          break;
        end
        line.gap = int'(gap);
        line.tag = tag_t'(fields[0]);
        line.req = '{
            tag: tag_t'(fields[0]),
            die: fields[1][DIE_W-1:0],
            plane: fields[2][PLANE_W-1:0],
            block: fields[3][BLOCK_W-1:0],
            page: fields[4][PAGE_W-1:0],
            ptype: fields[5][PTYPE_W-1:0],
            bucket: fields[6][BUCKET_W-1:0],
            stripe: stripe_t'(fields[8][7:0])
        };
        line.flags = fields[7][7:0];
        if (line.req.ptype != line.req.page[1:0])
          tb_error($sformatf(
                   "%s line %0d: ptype %0d on page %0d",
                   path,
                   req_lines[c].size() + 1,
                   line.req.ptype,
                   line.req.page
                   ));
        pending[c].push_back(req_lines[c].size());
        req_lines[c].push_back(line);
        line_state[c].push_back(LINE_WAITING);
      end
      $fclose(fd);
    end
  endtask

  function automatic int lines_total();
    int total = 0;
    for (int c = 0; c < NUM_CHANS; c++) total += req_lines[c].size();
    return total;
  endfunction

  function automatic int lines_pending();
    int total = 0;
    for (int c = 0; c < NUM_CHANS; c++) total += pending[c].size() + dup_queue[c].size();
    return total;
  endfunction

  function automatic bit is_duplicate(int c, int index);
    return req_lines[c][index].flags[REQ_FLAG_DUPLICATE];
  endfunction

  // Hold the completion of a job whose duplicate is still to come, so the duplicate meets
  // the job in flight as the request list intends.
  function automatic void hold_for_duplicate(int c, int index);
    tag_t tag = req_lines[c][index].tag;
    for (int i = index + 1; i < req_lines[c].size(); i++) begin
      if (req_lines[c][i].tag == tag) begin
        if (is_duplicate(c, i)) cpl_hold[tag] = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void plan_duplicate(int c, int index, int dup_chan);
    dup_plan[c*NUM_LINES_MAX+index] = dup_chan;
    dups_planned++;
  endfunction

  function automatic void retag(int c, int index, tag_t tag);
    req_lines[c][index].tag = tag;
    req_lines[c][index].req.tag = tag;
  endfunction

  function automatic void accepted(int c);
    int   index = presenting_line[c];
    int   t = int'(req_lines[c][index].tag);
    req_t dup;
    presenting[c] = 0;
    if (presenting_dup[c]) begin
      presenting_dup[c] = 0;
      t = int'(dup_queue[c][0].tag);
      void'(dup_queue[c].pop_front());
      dups_accepted++;
      cpl_hold[t] = 1'b0;
      return;
    end
    last_accept[c] = cycle;
    void'(pending[c].pop_front());
    if (is_duplicate(c, index)) begin
      line_state[c][index] = LINE_DROPPED;
      dups_accepted++;
      cpl_hold[t] = 1'b0;
      return;
    end
    line_state[c][index] = LINE_LIVE;
    line_accepted[c][index] = cycle;
    tag_live[t] = 1;
    job_chan[t] = c;
    job_index[t] = index;
    job_accept_cycle[t] = cycle;
    reads_done[t] = 0;
    job_reads[t].delete();
    job_read_cycles[t].delete();
    job_first_read[t] = -1;
    job_last_event[t] = cycle;
    abort_class[t] = ABORT_NOT_IN_FLIGHT;
    clear_tag_writes(t);
    jobs_accepted++;
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    hold_for_duplicate(c, index);
    if (dup_plan.exists(c * NUM_LINES_MAX + index)) begin
      dup = req_lines[c][index].req;
      dup.page = dup.page ^ PAGE_W'(4);
      dup.bucket = ~dup.bucket;
      dup_queue[dup_plan[c*NUM_LINES_MAX+index]].push_back(dup);
      cpl_hold[t] = 1'b1;
    end
  endfunction

  function automatic bit try_present(int c);
    int index;
    int t;
    if (dup_queue[c].size() > 0) begin
      presenting[c] = 1;
      presenting_dup[c] = 1;
      return 1;
    end
    if (pending[c].size() == 0 || pause[c]) return 0;
    index = pending[c][0];
    if (hold_from[c] >= 0 && index >= hold_from[c]) return 0;
    if (cycle < send_at[c]) return 0;
    if (cycle < last_accept[c] + longint'(req_lines[c][index].gap)) return 0;
    t = int'(req_lines[c][index].tag);
    if (is_duplicate(c, index)) begin
      if (!tag_live[t]) begin
        tb_error($sformatf(
                 "req%0d.txt line %0d: duplicate of tag %0d finds no job in flight", c, index + 1, t
                 ));
        void'(pending[c].pop_front());
        line_state[c][index] = LINE_DROPPED;
        return 0;
      end
    end else begin
      if (tag_claimed[t]) return 0;
      if (req_lines[c][index].flags[REQ_FLAG_AFTER_PREVIOUS] &&
          cycle < tag_done_cycle[t] + longint'(req_lines[c][index].gap))
        return 0;
      tag_claimed[t] = 1;
    end
    presenting[c] = 1;
    presenting_line[c] = index;
    return 1;
  endfunction

  // Send a completed line again, as firmware resubmits an aborted member. It goes ahead of the
  // lines still waiting on its channel.
  function automatic void resubmit(int c, int index);
    if (line_state[c][index] != LINE_DONE) begin
      tb_error($sformatf("req%0d.txt line %0d: resubmitted before it completed", c, index + 1));
      return;
    end
    line_state[c][index] = LINE_WAITING;
    pending[c].push_front(index);
  endfunction

  // A line taken out of its channel's order, so the lines behind it go on. It stays waiting
  // until bring_back puts it ahead of the others.
  function automatic void set_aside(int c, int index);
    foreach (pending[c][i]) begin
      if (pending[c][i] == index) begin
        pending[c].delete(i);
        return;
      end
    end
    tb_error($sformatf("req%0d.txt line %0d: set aside while not waiting", c, index + 1));
  endfunction

  function automatic void bring_back(int c, int index);
    if (line_state[c][index] != LINE_WAITING) begin
      tb_error($sformatf("req%0d.txt line %0d: brought back while not waiting", c, index + 1));
      return;
    end
    pending[c].push_front(index);
  endfunction

  // a request that the test adds to a channel's list, sent after the lines waiting there or
  // ahead of them
  function automatic int add_line(int c, req_t req, bit ahead);
    req_line_t line;
    line.gap   = 0;
    line.tag   = req.tag;
    line.req   = req;
    line.flags = '0;
    if (ahead) pending[c].push_front(req_lines[c].size());
    else pending[c].push_back(req_lines[c].size());
    req_lines[c].push_back(line);
    line_state[c].push_back(LINE_WAITING);
    return req_lines[c].size() - 1;
  endfunction

  // present every line again, once every job has completed
  function automatic void rewind();
    for (int c = 0; c < NUM_CHANS; c++) begin
      pending[c].delete();
      foreach (line_state[c][i]) begin
        line_state[c][i] = LINE_WAITING;
        pending[c].push_back(i);
      end
      last_accept[c] = cycle;
    end
  endfunction

  // a block reset loses every job in flight, which is presented again later
  function automatic void reset_jobs();
    for (int c = 0; c < NUM_CHANS; c++) begin
      presenting_dup[c] = 0;
      dup_queue[c].delete();
      if (presenting[c]) begin
        presenting[c] = 0;
        if (!is_duplicate(c, presenting_line[c]))
          tag_claimed[int'(req_lines[c][presenting_line[c]].tag)] = 0;
      end
      for (int i = line_state[c].size() - 1; i >= 0; i--) begin
        if (line_state[c][i] == LINE_LIVE) begin
          line_state[c][i] = LINE_WAITING;
          pending[c].push_front(i);
        end
      end
      pending[c].sort();
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_live[t] = 0;
      tag_claimed[t] = 0;
    end
    cpl_hold  = '0;
    in_flight = 0;
  endfunction

  initial begin
    req_valid = '0;
    req_data  = '0;
    for (int c = 0; c < NUM_CHANS; c++) presenting[c] = 0;

    forever begin
      @(posedge clk);
      if (!block_rst_n) begin
        if (!was_in_reset) reset_jobs();
        was_in_reset = 1;
        req_valid <= '0;
        continue;
      end
      was_in_reset = 0;

      for (int c = 0; c < NUM_CHANS; c++) begin
        if (presenting[c] && req_valid[c] && req_ready[c]) begin
          accepted(c);
          req_valid[c] <= 1'b0;
        end
        if (!presenting[c] && traffic_go && try_present(c)) begin
          req_valid[c] <= 1'b1;
          req_data[c] <= presenting_dup[c] ? dup_queue[c][0] : req_lines[c][presenting_line[c]].req;
        end
        if (!traffic_go) last_accept[c] = cycle;
      end
    end
  end

endmodule
