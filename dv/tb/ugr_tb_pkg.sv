package ugr_tb_pkg;
  import ugr_pkg::*;

  // nand array geometry and sensing
  localparam int unsigned WL_CELLS = COLS_MAX * LIFT;
  localparam int unsigned NUM_STATES = 16;
  localparam int STATE_SPACING = 64;
  localparam int OFFSET_MIN = -128;
  localparam int OFFSET_MAX = 127;
  localparam int unsigned PAGE_LEVELS_MAX = 4;
  localparam int unsigned BEATS_PER_COL = LIFT / SENSE_DATA_W;
  localparam int unsigned WL_KEY_W = DIE_W + PLANE_W + BLOCK_W + PAGE_W - 2;

  // state to page bits, bit p is the bit of page type p
  localparam logic [NUM_PTYPES-1:0] GRAY[NUM_STATES] = '{
      4'b1111,
      4'b1110,
      4'b1100,
      4'b1101,
      4'b1001,
      4'b1000,
      4'b0000,
      4'b0100,
      4'b0110,
      4'b0010,
      4'b1010,
      4'b1011,
      4'b0011,
      4'b0001,
      4'b0101,
      4'b0111
  };

  // dram image geometry
  localparam int unsigned USER_WORDS = DATA_STRIDE / (AXI_DATA_W / 8);
  localparam int unsigned IMAGE_WORDS = USER_WORDS + 1;
  localparam int unsigned WORD_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_WRITE = 4'b0011;

  // cpl.txt care bits
  localparam int unsigned CARE_STATUS = 0;
  localparam int unsigned CARE_CORRECTED = 1;
  localparam int unsigned CARE_ITERATIONS = 2;
  localparam int unsigned CARE_STEPS = 3;
  localparam int unsigned CARE_OFFSETS = 4;
  localparam int unsigned CARE_EPOCH = 5;
  localparam int unsigned CARE_FLAGS = 6;
  localparam int unsigned CARE_DATA = 7;
  localparam logic [31:0] NO_IMAGE = 32'hffff_ffff;
  localparam int unsigned REQ_FLAG_DUPLICATE = 0;
  localparam int unsigned REQ_FLAG_AFTER_PREVIOUS = 1;

  typedef logic [63:0] hex_field_t;
  typedef logic signed [15:0] voltage_t;
  typedef logic [WL_KEY_W-1:0] wl_key_t;

  // faults the sequencer model can put on one read
  typedef enum int {
    INJ_NONE,
    INJ_SHORT,
    INJ_LONG,
    INJ_WRONG_STROBE,
    INJ_LATE,
    INJ_HANG,
    INJ_HANG_DEAF,
    INJ_STALE_AFTER,
    INJ_STALE_BEFORE
  } inj_kind_e;

  typedef struct {
    tag_t      tag;
    inj_kind_e kind;
    int        arg;
  } injection_t;

  typedef struct {
    logic [1:0]  chan;
    int          index;
    tag_t        tag;
    cpl_status_e status;
    int          corrected_bits;
    int          iterations;
    int          steps;
    offsets_t    offsets;
    int          epoch;
    cpl_flags_t  flags;
    logic [31:0] image;
    logic [7:0]  care;
  } cpl_expect_t;

  typedef struct {
    int         gap;
    tag_t       tag;
    req_t       req;
    logic [7:0] flags;
  } req_line_t;

  // a read of a job that the test makes fail, from fail.txt
  typedef struct {
    int        chan;
    int        index;
    int        read;
    inj_kind_e kind;
    int        arg;
    bit        done;
  } fail_plan_t;

  function automatic bit level_moves(int level, int ptype);
    logic [NUM_PTYPES-1:0] changed = GRAY[level] ^ GRAY[level-1];
    return changed[ptype];
  endfunction

  function automatic int level_count(int ptype);
    int count = 0;
    for (int level = 1; level < NUM_STATES; level++) begin
      if (level_moves(level, ptype)) count++;
    end
    return count;
  endfunction

  // array level of read level j of a page type, levels in ascending order
  function automatic int page_level(int ptype, int j);
    int count = 0;
    for (int level = 1; level < NUM_STATES; level++) begin
      if (level_moves(level, ptype)) begin
        if (count == j) return level;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int level_voltage(int level);
    return STATE_SPACING * level - STATE_SPACING / 2;
  endfunction

  // uniform in min to max
  function automatic longint random_between(int min, int max);
    return (max > min) ? longint'(min) + longint'($urandom_range(max - min)) : longint'(min);
  endfunction

  function automatic offset_t saturate(int value);
    if (value < OFFSET_MIN) return offset_t'(OFFSET_MIN);
    if (value > OFFSET_MAX) return offset_t'(OFFSET_MAX);
    return offset_t'(value);
  endfunction

  function automatic offsets_t strobe_offsets(offsets_t base, int strobe, int strobes, int step);
    offsets_t result;
    int delta;
    if (strobes <= 1) return base;
    delta = ((strobe % 2 == 0) ? 1 : -1) * (strobe / 2 + 1) * step;
    for (int j = 0; j < NUM_LEVELS; j++) result[j] = saturate(int'(base[j]) + delta);
    return result;
  endfunction

  // read voltages of every level of a page type at the given offsets
  function automatic void sense_thresholds(input int ptype, input offsets_t offsets,
                                           output int thresholds[PAGE_LEVELS_MAX],
                                           output int count);
    count = level_count(ptype);
    for (int j = 0; j < PAGE_LEVELS_MAX; j++) begin
      thresholds[j] = (j < count) ? level_voltage(page_level(ptype, j)) + int'(offsets[j]) : 0;
    end
  endfunction

  function automatic logic sense_bit(voltage_t voltage, int thresholds[PAGE_LEVELS_MAX], int count);
    int below = 0;
    for (int j = 0; j < count; j++) begin
      if (thresholds[j] <= int'(voltage)) below++;
    end
    return 1'b1 ^ below[0];
  endfunction

  function automatic wl_key_t wl_key(logic [DIE_W-1:0] die, logic [PLANE_W-1:0] plane,
                                     logic [BLOCK_W-1:0] block, logic [PAGE_W-1:0] page);
    return {die, plane, block, page[PAGE_W-1:2]};
  endfunction

  function automatic string status_name(logic [2:0] status);
    case (status)
      CPL_CLEAN: return "CLEAN";
      CPL_HARD: return "HARD";
      CPL_RETRY: return "RETRY";
      CPL_SOFT: return "SOFT";
      CPL_UNCORRECTABLE: return "UNCORRECTABLE";
      CPL_ERASED: return "ERASED";
      CPL_ABORTED: return "ABORTED";
      CPL_PARITY: return "PARITY";
      default: return "?";
    endcase
  endfunction

  // counter 16 of a die sits in a window of its own
  function automatic logic [APB_ADDR_W-1:0] stat_address(int die, int counter);
    if (counter == int'(UGR_STAT_PARITY))
      return UGR_WIN_STATS_PARITY + APB_ADDR_W'(die * UGR_WIN_STATS_PARITY_DIE_STRIDE);
    return UGR_WIN_STATS + APB_ADDR_W'(die * UGR_WIN_STATS_DIE_STRIDE +
                                       counter * UGR_WIN_STATS_COUNTER_STRIDE);
  endfunction

  function automatic string flags_text(cpl_flags_t flags);
    return $sformatf(
        "{calibrated %0d, parity_assist %0d, stripe_error %0d, xfer_error %0d, sense_error %0d}",
        flags.calibrated,
        flags.parity_assist,
        flags.stripe_error,
        flags.xfer_error,
        flags.sense_error
    );
  endfunction

  function automatic string offsets_text(offsets_t offsets);
    string text = "";
    for (int j = 0; j < NUM_LEVELS; j++) begin
      offset_t value = offsets[j];
      text = {text, (j > 0) ? " " : "", $sformatf("%0d", int'(value))};
    end
    return text;
  endfunction

  typedef enum int {
    UNIT_READ,
    UNIT_FLUSH,
    UNIT_STALE
  } unit_kind_e;

  // one read, flush or injected stale page owed by a sequencer model
  class ugr_tb_unit;
    unit_kind_e kind;
    rd_req_t    req;
    read_id_t   id;
    int         era;
    bit         detached;
    longint     accept_cycle;
    longint     ready_cycle;
    int         strobe_next;
    bit         cancel_seen;
    bit         zombie;
    bit         stray;
    inj_kind_e  inj;
    int         inj_arg;
  endclass

  // testbench-wide state shared by the models, the scoreboard and the tests
  longint cycle = 0;
  int errors = 0;
  int error_limit = 20;
  int era = 0;

  // reads seen at the sequencer ports, per tag, since the last block reset
  bit read_busy[NUM_TAGS] = '{default: 0};
  read_id_t read_busy_id[NUM_TAGS] = '{default: 0};
  int read_busy_chan[NUM_TAGS] = '{default: 0};
  bit gen_seen[NUM_TAGS] = '{default: 0};
  logic [GEN_W-1:0] gen_last[NUM_TAGS] = '{default: 0};
  int reads_done[NUM_TAGS] = '{default: 0};
  longint first_read_end[NUM_TAGS] = '{default: 0};
  longint read_issue_cycle[NUM_TAGS] = '{default: 0};
  int read_issue_chan[NUM_TAGS] = '{default: 0};
  int stale_injected = 0;
  int malformed_injected = 0;

  // configuration and progress seen by the models
  int page_cols = ROWS_DEFAULT + INFO_COLS;
  logic [AXI_ADDR_W-1:0] data_base = '0;
  logic [AXI_ADDR_W-1:0] meta_base = '0;
  bit traffic_go = 0;
  bit script_done = 0;
  int cpl_count = 0;

  // jobs, per tag and per request line
  localparam int LINE_WAITING = 0;
  localparam int LINE_LIVE = 1;
  localparam int LINE_DONE = 2;
  localparam int LINE_DROPPED = 3;

  bit tag_claimed[NUM_TAGS] = '{default: 0};
  bit tag_live[NUM_TAGS] = '{default: 0};
  int job_chan[NUM_TAGS] = '{default: 0};
  int job_index[NUM_TAGS] = '{default: 0};
  longint job_accept_cycle[NUM_TAGS] = '{default: 0};
  longint tag_done_cycle[NUM_TAGS] = '{default: 0};
  logic [NUM_TAGS-1:0] cpl_hold = '0;
  req_line_t req_lines[NUM_CHANS][$];
  int line_state[NUM_CHANS][$];
  int jobs_accepted = 0;
  int dups_accepted = 0;
  int in_flight = 0;
  int max_in_flight = 0;

  // dram contents by 32-byte word address
  logic [AXI_DATA_W-1:0] dram_mem[logic [AXI_ADDR_W-1:0]];

  // dram writes per tag since the job of the tag was accepted
  bit [IMAGE_WORDS-1:0] words_written[NUM_TAGS] = '{default: 0};
  int word_rewrites[NUM_TAGS] = '{default: 0};
  int bursts_open[NUM_TAGS] = '{default: 0};
  bit xfer_error_sent[NUM_TAGS] = '{default: 0};

  // reads of each job in issue order, and the last read end or write response of the job
  offsets_t job_reads[NUM_TAGS][$];
  longint job_read_cycles[NUM_TAGS][$];
  longint job_first_read[NUM_TAGS] = '{default: -1};
  longint job_last_event[NUM_TAGS] = '{default: 0};

  // How a job of an aborted channel may end, set by the test at the abort. A job that no
  // abort found in flight must end with its real result.
  localparam int ABORT_NOT_IN_FLIGHT = 0;
  localparam int ABORT_EITHER = 1;
  localparam int ABORT_MUST = 2;
  localparam int ABORT_PAST_VERDICT = 3;
  int abort_class[NUM_TAGS] = '{default: ABORT_NOT_IN_FLIGHT};

  // Epoch swaps seen by polling COMMIT_STATUS. The swap to an epoch happened within
  // [lo, hi], between the last poll that read busy (or the commit write) and the first that
  // did not.
  typedef struct {
    int     epoch;
    longint lo;
    longint hi;
  } swap_t;
  localparam longint SWAP_SLACK = 2;
  swap_t swaps[$];
  int epoch_known = 0;
  bit commit_open = 0;
  longint commit_lo = 0;

  function automatic void note_swap(longint lo, longint hi);
    swap_t swap;
    epoch_known++;
    swap.epoch = epoch_known;
    swap.lo = lo - SWAP_SLACK;
    swap.hi = hi + SWAP_SLACK;
    swaps.push_back(swap);
  endfunction

  // the swap to an epoch, or 0 when none has been seen
  function automatic bit find_swap(int epoch, output swap_t swap);
    foreach (swaps[i]) begin
      if (swaps[i].epoch == epoch) begin
        swap = swaps[i];
        return 1;
      end
    end
    return 0;
  endfunction

  // The swaps are counted on past 65,535 while the block reports epochs modulo 65,536, so a
  // reported epoch is taken as the count nearest to the swaps seen.
  function automatic int epoch_count_of(int epoch);
    return epoch_known + int'(signed'(EPOCH_W'(epoch - epoch_known)));
  endfunction

  // whether an epoch may have been active at some cycle of [first, last]
  function automatic bit epoch_possible(int epoch, longint first, longint last);
    swap_t  swap;
    longint start = -1;
    if (epoch > 0) begin
      if (!find_swap(epoch, swap)) return 0;
      start = swap.lo;
    end
    if (find_swap(epoch + 1, swap) && swap.hi < first) return 0;
    return start <= last;
  endfunction

  function automatic void clear_tag_writes(int tag);
    words_written[tag]   = '0;
    word_rewrites[tag]   = 0;
    xfer_error_sent[tag] = 0;
  endfunction

  // self-tests provoke errors on purpose and count them here instead
  bit errors_expected = 0;
  int errors_provoked = 0;

  function automatic void tb_error(string message);
    if (errors_expected) begin
      errors_provoked++;
      $display("note cycle %0d: provoked error: %s", cycle, message);
      return;
    end
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void tb_note(string message);
    $display("note cycle %0d: %s", cycle, message);
  endfunction

  // Reads the next line of whitespace-separated hexadecimal fields into fields. Blank lines are
  // skipped. Returns the field count, -1 at the end of the file and -2 for a word that is not
  // hexadecimal, so a caller that checks the count also rejects an unparsed line.
  function automatic int read_hex_row(int fd, output hex_field_t fields[$]);
    string text;
    string word;
    hex_field_t value;
    int start;
    fields.delete();
    while ($fgets(
        text, fd
    ) > 0) begin
      start = -1;
      for (int i = 0; i <= text.len(); i++) begin
        if (i < text.len() && !(text[i] inside {" ", "\t", "\n", "\r"})) begin
          if (start < 0) start = i;
          continue;
        end
        if (start < 0) continue;
        word = text.substr(start, i - 1);
        if ($sscanf(word, "%h", value) != 1 || $isunknown(value)) return -2;
        fields.push_back(value);
        start = -1;
      end
      if (fields.size() > 0) return fields.size();
    end
    return -1;
  endfunction

  // a block reset forgets every read; pages still owed belong to the old era
  function automatic void block_reset_seen();
    era++;
    swaps.delete();
    epoch_known = 0;
    commit_open = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      read_busy[t] = 0;
      gen_seen[t]  = 0;
    end
  endfunction

endpackage
