Interface
=========

Ugra-LDPC serves four NAND channels. A channel controller submits read jobs on its request port and
receives one completion per job on its completion port. For each job the block reads sense pages
through the channel sequencer of that channel, decodes them, writes the corrected data to DRAM over
an AXI4 write manager, and only then returns the completion. Firmware configures the block over
APB4. The types named below are packed structs and enums of ``ugr_pkg``, and field order is the
declaration order, first field in the most significant bits.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset, ``rst_n``. APB runs on
``clk``. The deassertion of ``rst_n`` is synchronized inside the block with two flops, so the block
leaves reset at the second rising edge of ``clk`` at which ``rst_n`` is high.

A reset clears every job, tag, epoch, table slot, counter and register, and abandons every transfer in
progress on every port. After reset the block runs a post-reset initialization that ends at most 4,096
cycles after the first rising edge of ``clk`` at which ``rst_n`` is high. It loads the default code
into the CODE shadow, clears the RETRY and LLR shadows, fills the segment free list, clears the
read-level history and clears the calibration histogram and records. While ``rst_n`` is low and until
initialization ends, no port accepts a transfer: ``req_ready``, ``sense_tready``, ``rd_cancel_valid``,
``rd_valid``, ``cpl_valid``, ``axi_awvalid``, ``axi_wvalid`` and ``axi_bready`` are low, and an APB
access is held with ``apb_pready`` low until initialization ends. No register is exempt, so a read of
STATUS always returns init_done = 1.

When initialization ends, the block sends one FLUSH request on each ``rd`` port and issues no read on a
channel until that channel's flush marker has returned, so that no page from before the reset can be
taken as data. Each of these markers sets the channel's synced bit and raises FLUSH_DONE, as the marker
of a firmware flush does. The DRAM subordinate and the channel sequencers are expected to be reset with
the block or to drop what they owe it.

Ports
-----

All ports are synchronous to ``clk``. Vectors marked [4] have one element per channel, channel 0 in
the least significant position.

======================  =====  =====================  ==============================================
Port                    Dir    Type                   Description
======================  =====  =====================  ==============================================
clk                     in     logic                  clock, 450 MHz target
rst_n                   in     logic                  asynchronous reset, active low
apb_paddr               in     [15:0]                 APB4 address (byte address, bits 1:0 ignored)
apb_psel                in     logic                  APB4 select
apb_penable             in     logic                  APB4 enable
apb_pwrite              in     logic                  APB4 write
apb_pwdata              in     [31:0]                 APB4 write data
apb_pstrb               in     [3:0]                  APB4 byte strobes, ignored (whole words)
apb_pprot               in     [2:0]                  APB4 protection, ignored
apb_pready              out    logic                  APB4 ready
apb_prdata              out    [31:0]                 APB4 read data, zero on a refused read
apb_pslverr             out    logic                  APB4 error
irq                     out    logic                  level interrupt
req_valid               in     [4]                    request valid
req_ready               out    [4]                    request ready
req_data                in     req_t [4]              request
cpl_valid               out    [4]                    completion valid
cpl_ready               in     [4]                    completion ready
cpl_data                out    cpl_t [4]              completion
rd_valid                out    [4]                    read request valid
rd_ready                in     [4]                    read request ready
rd_data                 out    rd_req_t [4]           read request
rd_cancel_valid         out    [4]                    cancel valid
rd_cancel_ready         in     [4]                    cancel ready
rd_cancel_id            out    read_id_t [4]          read to cancel
sense_tvalid            in     [4]                    AXI4-Stream valid
sense_tready            out    [4]                    AXI4-Stream ready
sense_tdata             in     [4][63:0]              AXI4-Stream data
sense_tid               in     read_id_t [4]          read id of the page
sense_tuser             in     sense_user_t [4]       marker kind and strobe index
sense_tlast             in     [4]                    last beat of a page or marker
axi_awid                out    [3:0]                  AXI4 write address id
axi_awaddr              out    [39:0]                 AXI4 write address
axi_awlen               out    [7:0]                  AXI4 burst length
axi_awsize              out    [2:0]                  AXI4 burst size
axi_awburst             out    [1:0]                  AXI4 burst type
axi_awlock              out    logic                  AXI4 lock
axi_awcache             out    [3:0]                  AXI4 cache attributes
axi_awprot              out    [2:0]                  AXI4 protection
axi_awqos               out    [3:0]                  AXI4 quality of service
axi_awvalid             out    logic                  AXI4 write address valid
axi_awready             in     logic                  AXI4 write address ready
axi_wdata               out    [255:0]                AXI4 write data
axi_wstrb               out    [31:0]                 AXI4 write strobes
axi_wlast               out    logic                  AXI4 last beat of a burst
axi_wvalid              out    logic                  AXI4 write data valid
axi_wready              in     logic                  AXI4 write data ready
axi_bid                 in     [3:0]                  AXI4 write response id, not checked
axi_bresp               in     [1:0]                  AXI4 write response
axi_bvalid              in     logic                  AXI4 write response valid
axi_bready              out    logic                  AXI4 write response ready
======================  =====  =====================  ==============================================

The write manager has no AWREGION and no user signals. Every valid/ready pair follows the AXI rule. A
transfer takes place at a rising edge where both are high, valid never waits for ready, and payload and
valid hold until the transfer. Ready may depend on valid.

Requests
--------

``req_t`` holds, from the most significant field: tag (6 bits), die (3), plane (2), block (12), page
(12), ptype (2), bucket (3) and stripe (8). Bucket (0 to 7) selects the LLR entry of the job's page
type that the soft decode uses, and it has no other effect. ``stripe_t`` holds role (2 bits, NONE = 0,
MEMBER = 1, PARITY = 2, TARGET = 3), slot (2) and generation (4), and section Stripes gives its rules.
A request with role NONE ignores slot and generation. Tags form one namespace shared by the four channels. A tag
is in flight from the acceptance of its request until the handshake of its completion.

A request is accepted when its channel is enabled. At most one request is accepted per cycle, chosen
round-robin over the ports that have one. The port taken is the first such port after the one
accepted last, in rising channel order with channel 0 following channel 3. After reset the search
starts at channel 1, as if channel 0 had been accepted last. A request whose tag is already in
flight is accepted and dropped. It counts in ``ERR_DUP_TAG`` and raises the DUP_TAG interrupt, and
the job already using the tag is not touched. A tag is still in flight in the cycle of its
completion handshake and becomes free at the end of that cycle. A request with that tag accepted in
the same cycle is therefore dropped as a duplicate, and one accepted from the next cycle on starts a
new job. A request on a disabled or quiescing channel waits with ``req_ready`` low. Up to 64 jobs
are in flight whatever the state of the sense buffer. With 64 jobs in flight every tag is taken, so
any further request is accepted and dropped as a duplicate. ``req_ready`` of an enabled channel
never waits for a free tag or for buffer space.

Completions
-----------

``cpl_t`` holds, from the most significant field: tag (6 bits), status (3), corrected_bits (16),
iterations (8), steps (6), final_offsets (four signed bytes, level 3 in the most significant byte),
epoch (16) and flags {calibrated, parity_assist, stripe_error, xfer_error, sense_error}.

==============  =====  ===================================================================
Status          Value  Meaning
==============  =====  ===================================================================
CLEAN           0      stage H read had a zero syndrome
HARD            1      stage H read corrected by the bit-flipping decoder
RETRY           2      corrected after a retry row or the tracked level
SOFT            3      corrected by the soft decoder
UNCORRECTABLE   4      every stage failed, or a decode converged to a miscorrection
ERASED          5      the stage H page was erased
ABORTED         6      the job's channel was aborted
PARITY          7      a stripe target rebuilt exactly from its members (section Stripes)
==============  =====  ===================================================================

The fields are defined in the Escalation section of the Algorithms chapter. An ERASED job reports the
offsets of its stage-H read and zero steps, iterations and corrected bits. An ABORTED job reports zero
iterations and corrected bits, the steps of the reads issued so far and the offsets of its last read
issued, which are zero when it issued none. xfer_error can be set only for a job with data. sense_error
is set by a sense timeout of the job and by any other failed read that ends in or before the access
cycle of the CHAN_ABORT write that aborts the job, and it stays set when the job is then aborted. A
read ends in the cycle in which its end beat is taken (the ``tlast`` beat of its last page, or its
cancel marker) or in which a flush acts on it (section Channels). A READ that is presented on ``rd``
and not yet taken when the flush acts also ends in that cycle. A read whose end beat is taken a few
cycles before a flush acts may end in either cycle (section Channels). calibrated is set exactly when the job
was sampled by the online calibration and its counts were added to the histogram (section Online LLR
calibration). A job with status CLEAN, HARD, RETRY, SOFT or PARITY has written its data before its
completion is presented. Jobs with other statuses write nothing. Completions leave each channel's port
in the order the jobs finished, which is free with respect to submission order and tags, and a stalled
completion port holds back only its own channel. The completion records are held per tag and the queue
of each channel has room for all 64 tags, so every job in flight can have its completion queued
whatever the state of the ports, and a queue never fills. A channel whose port is stalled goes on
accepting, reading, decoding and writing its later jobs, whose completions queue behind the waiting
one. A job stops being live when its completion is queued, so a stalled port does not delay a commit.
The tags of the queued jobs stay in flight until their handshakes, so a request that reuses one of them
on any channel is dropped as a duplicate.

``epoch`` is the epoch captured at admission. A job aborted before admission reports the epoch active
when its completion record is built, a few cycles before the completion is queued, so a scoreboard
accepts for it any epoch active from the abort to the presentation of the completion. The completion
has no bit that tells an epoch number from the absence of an epoch. Epoch 0 is reported by a job
aborted before the first commit and also by the jobs of the epoch 0 that follows 65,535, so a
scoreboard tells the two apart by counting commits.

Reads
-----

``rd_req_t`` (91 bits) holds, from the most significant field: cmd (1 bit, READ = 0, FLUSH = 1), id
{generation 2 bits, tag 6 bits}, die (3), plane (2), block (12), page (12), ptype (2), cols (8), four
signed offsets (8 bits each, level 3 in the most significant byte), strobes (3) and step (8,
unsigned). Die, plane, block, page and ptype are copied from the job's request. cols is the number of
block columns C of the code of the job's epoch, which sets the page length. strobes is 1 on the reads
of stages H, R and T and 2P on the strobe read of stage S, whose step is the strobe step. P and the
step are those of LLR_CFG for the job's epoch and page type, and step is zero when strobes is 1. The
block keeps at most one read outstanding per tag. The generation of a tag is 1 on its first READ after
reset and advances by one, modulo 4, with every READ of the tag, across its jobs and channels. The
offsets of each stage and the strobe rule are given in the Escalation and Read rules sections of the
Algorithms chapter.

Each channel holds at most one READ that the sequencer has not taken. The block grants reads oldest job
first, by admission order, among the jobs that are ready for one, with at most one grant per cycle over
the four channels. Whether a job is ready depends on its decodes, history lookup and soft slot, which
the ports do not show, so a testbench takes the order of READs among jobs as free.

The sequencer returns each page as C x 4 beats of 64 bits on the channel's ``sense`` port, contiguous,
with ``tlast`` on the last beat. Beat k holds codeword bits 64k to 64k + 63, bit 64k in ``tdata[0]``.
Every beat carries ``tid`` equal to the read id and ``tuser`` = {kind SENSE_PAGE, strobe index}.
``sense_user_t`` holds kind (2 bits, SENSE_PAGE = 0, SENSE_CANCEL = 1, SENSE_FLUSH = 2) above the
strobe index (3 bits). A marker beat carries zero in ``tdata`` and in the strobe index, and a flush
marker carries ``tid`` zero. Pages of different reads of one channel may return in any order, but
the strobes of one read return in index order.

A cancel on ``rd_cancel_*`` names a read id. Every accepted READ ends exactly once, either with its
last page or with a cancel marker. A cancel marker is one beat with ``tlast`` high, ``tuser.kind`` =
SENSE_CANCEL and ``tid`` equal to the read id. A page already started is finished before the marker.
A cancel of a read that has already ended is ignored by the sequencer.

The block presents a cancel only for a READ that the sequencer has taken, no earlier than the second
cycle after that handshake, and at most once for each READ, so a sense timeout followed by an abort
sends one cancel. Each channel presents one cancel at a time, and a cancel stays presented until the
sequencer takes it, also after its read has ended by its last page or a flush and after its job has
completed. While a channel presents a cancel, it presents no READ with the same read id, and such a
READ waits until the cancel has been taken. A READ with that id on another channel does not wait.
The sequencer must take every cancel that it is presented, also across its own reset, because the
READ that waits for it is held until then.

A FLUSH request carries zero in every other field. The sequencer answers it with a flush marker (one
beat, ``tlast`` high, ``tuser.kind`` = SENSE_FLUSH) after every page and marker of every READ it
accepted before the FLUSH, and sends nothing of those reads after the marker. The block sends a FLUSH
after initialization and whenever firmware flushes a synced channel, and issues no READ on the channel
until the marker has returned.

The block handles bad input as follows.

=====================================================  =============================================
Event                                                  Outcome
=====================================================  =============================================
page whose read id is not outstanding (stale or        beats accepted and discarded, ERR_STALE,
unknown generation)                                    STALE_PAGE interrupt
page of wrong length or unexpected strobe index        page discarded, the read fails when it ends,
                                                       ERR_MALFORMED, SENSE_ERROR interrupt
read outstanding longer than the sense timeout         cancel sent, the read fails when it ends,
                                                       ERR_SENSE_TIMEOUT, SENSE_ERROR interrupt
no end of a cancelled read within the cancel timeout   ERR_CANCEL_TIMEOUT, CANCEL_TIMEOUT interrupt
                                                       and channel status bit, and the job of the
                                                       read waits for its end or a flush
beats arriving on a channel between a flush and its    discarded, with no count and no interrupt
flush marker
cancel or flush marker with ``tlast`` low              the marker acts on its first beat, and the
                                                       beats that follow, up to and including the
                                                       next ``tlast``, are discarded with no count
``tuser.kind`` = 3                                     taken as SENSE_PAGE
``tid`` or ``tuser`` changing within a page            ignored, the page belongs to the read and
                                                       strobe index of its first beat
``tdata`` or strobe index not zero in a marker         ignored
=====================================================  =============================================

After every page, including a page of wrong length, the next expected index is that page's index
plus one, modulo 8, so one skipped strobe costs one malformed page. A page longer than C x 4 beats
is discarded up to its ``tlast`` beat and counts once in ERR_MALFORMED, at that beat. A cancel
marker for a read that is not outstanding counts in ERR_STALE and raises STALE_PAGE, as a stale page
does. A flush marker with no flush pending is dropped with no count, no interrupt and no FLUSH_DONE.

The page with strobe index N - 1, the last of the read, ends the read whatever its length and whether or
not its index was expected. The read then fails unless every page of it was well formed and had the
expected index. A page with another index does not end the read, so a read whose page N - 1 does not
come waits, with the sense timeout at 0, until firmware flushes the channel.

A cancel can cross the last page of its read. When the read ends with its last page, or by a flush,
before the sequencer takes the cancel, no cancel marker is owed, no cancel timeout runs and nothing is
counted. A read that ended with its last page still counts as cancelled. After a sense timeout it
fails as if it had ended with a marker, and after an abort its job completes ABORTED.

A failed read sets the job's sense_error flag as section Completions states, and escalation continues
as the Algorithms chapter states. A timeout value T (in units of 1,024 cycles, 0 disables) fires
between T x 1,024 and (T + 1) x 1,024 cycles after the sequencer took the read request or the cancel,
and its interrupt is raised within that window. The cancel of a sense timeout is presented within the
window too, unless the channel presents other cancels first. A new value written to SENSE_TIMEOUT or
CANCEL_TIMEOUT applies to reads issued and cancels sent after the write. Whether a read or cancel
already under way is timed with the old or the new value is free.

Whether a sense timeout that falls due close to the end of its read fires is free. When it fires, the
read fails, counts once in ERR_SENSE_TIMEOUT and raises SENSE_ERROR, even if its last page arrived
first, and a cancel is sent only if the read had not ended by then. An abort stops the sense timeouts
of the reads of its jobs from the cycle after the access cycle of the CHAN_ABORT write, so a read
taken less than T x 1,024 cycles before that access cycle never times out.

A cancel timeout fires at most once for a read and concerns that read alone. Its job waits until the
read ends, either by a late page or marker, which ends it as a cancelled read, or by a flush of the
channel. The channel meanwhile goes on issuing reads for its other jobs, and its cancel_error bit stays
set until a flush clears it.

DRAM writes
-----------

For a job with data, the block writes user data bytes 0 to 4,095 of tag t to ``DATA_BASE + t x 4096``
in eight bursts of 16 beats and metadata bytes 4,096 to 4,127 to ``META_BASE + t x 32`` in one beat.
Byte b of the codeword, numbered as in the Code conventions section of the Algorithms chapter, is
written to ``DATA_BASE + t x 4096 + b``, or for the metadata to ``META_BASE + t x 32 + b - 4096``.
Every write uses AWID 0, AWSIZE 5 (32 bytes), AWBURST INCR, AWLOCK 0, AWCACHE 0011, AWPROT 000, AWQOS
0 and full strobes. Beat k of a burst holds 32 bytes with the lowest byte in ``axi_wdata[7:0]``. The
writes of one job are issued in address order, the eight data bursts and then the metadata beat, and
the writes of different jobs do not interleave. The data beats of a burst follow the handshake of its
address. At most 16 write addresses are outstanding without a response. The order of writes among jobs
is free. Addresses are computed modulo 2^40, so a base near the top of the space wraps to address 0,
and no base value is refused.

The completion is presented after the last write response of the job. A response other than OKAY sets
the xfer_error flag of the job's completion, counts in ``ERR_XFER`` and raises the XFER_ERROR interrupt,
and the status is kept. Each such response counts once, so a job with several failed bursts adds as many
to ``ERR_XFER`` and still has exactly one completion. An EXOKAY response is not OKAY. Responses are
matched to writes in the order of their addresses, and ``axi_bid`` is not checked. A write counts as
outstanding from the cycle in which its address is presented. A response that arrives while no write is
outstanding is accepted and ignored, whatever its code, with no count and no interrupt. The low 12 bits
of DATA_BASE and the low 5 bits of META_BASE are taken as zero, and they read back as written. The base
registers are read when each write address is issued, so firmware changes them only while no job has
data to write.

Registers
---------

Registers are 32 bits wide at word addresses. An access to an unmapped address, a write to a read-only
register, a shadow write (RETRY_CFG, LLR_CFG, LLR_PRIOR and the CODE registers included) while a
commit is copying, a commit request while one is pending and a write of an out-of-range value listed
below end with ``apb_pslverr`` and have no effect. A write of 0 to COMMIT has no effect and no error.
The online calibration adds these refusals, decided on the registers as read in the access cycle: a
nonzero CAL_APPLY while CAL_STATUS.busy, CAL_STATUS.clear_busy or COMMIT_STATUS.copying reads 1, a
nonzero CAL_CLEAR while CAL_STATUS.busy or CAL_STATUS.clear_busy reads 1, and a commit request or a
write to the LLR window, LLR_CFG or LLR_PRIOR while CAL_STATUS.busy reads 1. A write of 0 to CAL_APPLY
or CAL_CLEAR has no effect and no error. Reads of write-only registers return zero. Bits that no field
names read as zero and ignore writes. RETIRED [16] and HIST_CFG [9] also ignore writes, and a write
that sets them is accepted without error. The ERR registers (type WC) are counters that a read leaves
unchanged and a write of any value clears, and they saturate at 0xFFFF. ERR_STALE and ERR_MALFORMED
add the events of all four channels that fall in one cycle, and the other counters see at most one
event per cycle. An interrupt cause raised in the same cycle as a write that clears it stays set, and
a counter cleared in the cycle of an event keeps that event.

Every access is decided in the first cycle of its access phase, which for an access without wait states
is the cycle in which ``apb_pready`` is high. A plain register read returns the state of that cycle,
before any update made at the rising edge that ends it, and a write is stored at that edge. A refusal is
decided on the state that a read in the same cycle would return, so a shadow write is refused when
COMMIT_STATUS.copying is 1 in that cycle and accepted from the first cycle in which it reads 0. Values
that change together change at the same edge, so two reads never show them out of step. At a swap these
are EPOCH, DRAIN, COMMIT_STATUS and the COMMIT_DONE bit of IRQ_STATUS. The statistics window is sampled
later, as its section states.

The plain registers (those of the table below other than the CODE registers), RETRY_CFG, LLR_CFG,
LLR_PRIOR, writes to the RETRY, LLR and statistics windows and refused accesses complete without wait
states. A read of the CAL_BIN window takes wait states until the histogram returns the bin, at most 40
cycles, and the exact count is not given. The other accesses insert wait states (access cycles with
``apb_pready`` low) as follows. A read of the RETRY or LLR window takes 3, and a RETRY read one more
for every cycle in which the block reads the RETRY table of a slot meanwhile, for which no bound is
given. A write to a CODE register (0x1600 to 0x160C) or to the CODE window takes 2, a read of a CODE
register 3 and a read of the CODE window 4. A read of the statistics window takes 4. During a commit
copy, a read of the RETRY or CODE window or of a CODE register is also held until the copy of its
table has ended, which is no later than the cycle in which COMMIT_STATUS.copying clears. A read of the
LLR window is held only in the cycles in which the copy reads the LLR shadow, so it can complete
before the LLR copy has ended, and it returns the shadow either way. In the same way, it is held one
cycle for each fitted row that an apply writes meanwhile. Reads of RETRY_CFG, LLR_CFG and LLR_PRIOR
are not held.

==========  ===================  ====  ==========  ================================================
Offset      Name                 Type  Reset       Fields
==========  ===================  ====  ==========  ================================================
0x0000      ID                   RO    0x55475231  block identifier
0x0004      STATUS               RO    0           [0] init_done, [1] epoch_valid, equal to
                                                   EPOCH.valid in every cycle
0x0010      COMMIT               WO    0           [0] request, write 1 to start a commit
0x0014      COMMIT_STATUS        RO    0           [0] busy, [1] copying, [2] waiting for the
                                                   draining epoch to retire, [3] error of the last
                                                   commit, [6:4] cause
0x0018      EPOCH                RO    0           [15:0] active epoch, [17:16] active slot,
                                                   [18] valid, set by the first commit and
                                                   cleared only by reset
0x001C      DRAIN                RO    0           [15:0] draining epoch, [16] valid, set while
                                                   the live count is not zero, [30:24] live jobs
                                                   of the draining epoch
0x0020      RETIRED              RW    0           write [15:0] an epoch, then read [15:0] that
                                                   epoch and [16] retired, evaluated at every read
0x0030      CHAN_ENABLE          WO    0           [3:0] write 1 to enable a channel
0x0034      CHAN_QUIESCE         WO    0           [3:0] write 1 to quiesce a channel
0x0038      CHAN_ABORT           WO    0           [3:0] write 1 to abort a channel
0x003C      CHAN_FLUSH           WO    0           [3:0] write 1 to flush a channel
0x0040      CHAN_STATUS          RO    0x08080808  byte per channel: [0] enabled, [1] quiescing,
                                                   [2] aborting, [3] idle, [4] synced,
                                                   [5] cancel_error (cancel timeout)
0x0050      IRQ_STATUS           W1C   0           interrupt causes, below
0x0054      IRQ_ENABLE           RW    0           interrupt enables, same bits
0x0060      DATA_BASE_LO         RW    0           DATA_BASE bits 31:0
0x0064      DATA_BASE_HI         RW    0           [7:0] DATA_BASE bits 39:32
0x0068      META_BASE_LO         RW    0           META_BASE bits 31:0
0x006C      META_BASE_HI         RW    0           [7:0] META_BASE bits 39:32
0x0070      SENSE_TIMEOUT        RW    0           [15:0] units of 1,024 cycles, 0 disables
0x0074      CANCEL_TIMEOUT       RW    0           [15:0] units of 1,024 cycles, 0 disables
0x0078      ERASED_THRESH        RW    0x100       [15:0] erased when the zero count of the
                                                   stage-H page is at or below
0x007C      HIST_CFG             RW    0           [3:0] group shift (log2 of the blocks per
                                                   block group), [8] clear, write 1 to clear
                                                   the history (reads 0), [9] clear_busy,
                                                   clear in progress (RO)
0x0080      ERR_DUP_TAG          WC    0           [15:0] dropped duplicate requests
0x0084      ERR_STALE            WC    0           [15:0] stale pages
0x0088      ERR_MALFORMED        WC    0           [15:0] malformed pages
0x008C      ERR_SENSE_TIMEOUT    WC    0           [15:0] sense timeouts
0x0090      ERR_CANCEL_TIMEOUT   WC    0           [15:0] cancel timeouts
0x0094      ERR_XFER             WC    0           [15:0] write responses other than OKAY
0x0098      ERR_STRIPE           WC    0           [15:0] completions with stripe_error
0x00A0      STRIPE_OPEN          RW    0           one per slot s at 0x00A0 + s x 4, write
                                                   [4:0] N to open the slot, read [3:0] the
                                                   generation of its present opening
0x00B0      STRIPE_STATUS        RO    0           one per slot s at 0x00B0 + s x 4, below
0x00C0      STRIPE_CLOSE         WO    0           [3:0] write 1 to close a slot
0x00D0      CAL_CTRL             RW    0x00180000  [0] enable, [15:8] K, loads skipped between
                                                   samples, [20:16] W, aging limit 2^W (16 to
                                                   31, smaller values refused)
0x00D4      CAL_SCALE            RW    0x37        [7:0] S, table steps per unit of log2 with
                                                   6 fraction bits
0x00D8      CAL_MIN              RW    1           [23:0] least n0 + n1 of a region that can
                                                   occur (0 refused)
0x00DC      CAL_APPLY            WO    0           [3:0] page-type mask, write to start an apply
0x00E0      CAL_CLEAR            WO    0           [3:0] page-type mask, write to clear the rows
                                                   and the record of each
0x00E4      CAL_STATUS           RO    0           [0] busy, apply running, [1] clear_busy,
                                                   [13:8] rows written, [21:16] rows skipped
                                                   and [27:24] page types skipped by the last
                                                   apply
0x00E8      CAL_SAMPLES          WC    0           [15:0] samples added, [31:16] samples dropped,
                                                   a write of any value clears both
0x00F0      CAL_RECORD           RO    0           one per page type p at 0x00F0 + p x 4,
                                                   [1:0] P, [15:8] step, [16] valid
0x1600      CODE_DIM             RW    0x10        [4:0] R, block rows (C = R + 129)
0x1604      CODE_BF              RW    0x10A       [5:0] iteration limit, [9:8] weight W
0x1608      CODE_BF_THRESH       RW    0x6DB6E5    T[k] in bits [3k+2:3k], k = 0 to 7
0x160C      CODE_MS              RW    0x10A       [5:0] iteration limit, [10:8] offset,
                                                   [16] fixed-iteration mode
==========  ===================  ====  ==========  ================================================

The Reset column gives the value while ``rst_n`` is low. Every access waits for the end of
initialization, and the synced bits and FLUSH_DONE change as the initial flush markers return (section
Clock and reset).

The CODE registers are part of the CODE shadow. Their reset values are the package defaults, which
are a limit of 10 with W = 1 and thresholds 5, 4, 3, 3, 3, 3, 3, 3 for the bit-flipping decoder, and
a limit of 10 with offset 1 for the min-sum decoder.

=====  ===============  ==========================================================================
Bit    Interrupt        Cause
=====  ===============  ==========================================================================
0      COMMIT_DONE      a commit swapped its epoch in
1      COMMIT_ERROR     a commit was refused by the code checks
2      DUP_TAG          a request with a tag in flight was dropped
3      SENSE_ERROR      a malformed page or a sense timeout
4      CANCEL_TIMEOUT   a cancelled read did not end within the cancel timeout
5      XFER_ERROR       a write response other than OKAY
6      CHAN_IDLE        a quiesced or aborted channel is idle
7      FLUSH_DONE       a channel's flush marker returned
8      STALE_PAGE       a stale page was discarded
9      STRIPE_ERROR     a completion carried stripe_error
=====  ===============  ==========================================================================

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

Table windows
-------------

Firmware writes the shadow copy of each table. Shadow writes take effect only at the next commit.
Reads return the shadow. The CAL_BIN window is no shadow. It reads the calibration histogram, which
only the calibration writes.

==========================================  ============================================================
Address                                     Contents
==========================================  ============================================================
0x1000 + ptype x 0x80 + row x 4             RETRY row (row 0 to 31), offset of level k in byte k,
                                            signed DAC steps
0x1200 + ptype x 4                          RETRY_CFG, [5:0] rows (0 to 32, larger values refused),
                                            [11:8] estimator ones gain, [15:12] estimator syndrome
                                            gain, [23:16] estimator limit
0x1400 + ptype x 0x40 + bucket x 8 + h x 4  LLR entry of bucket 0 to 7, regions 4h to 4h + 3 in bytes
                                            0 to 3 (h = 0 or 1), bits [4:0] of each byte as a signed
                                            LLR, bits [7:5] read as zero
0x1500 + ptype x 4                          LLR_CFG, [1:0] strobe pairs P (1 to 3, others refused),
                                            [15:8] strobe step in unsigned DAC steps
0x1510 + ptype x 4                          LLR_PRIOR, parity prior magnitude A[k] in bits
                                            [4k - 1:4k - 4] for k = 1 to 4 (unsigned)
0x2000 + die x 0x40 + counter x 4           per-die statistics of die 0 to 7, counters 0 to 15
                                            below. A read leaves the counters unchanged, and a
                                            write of any value completes without error and
                                            clears all 17 counters of the die
0x2200 + die x 4                            counter 16 (PARITY) of die 0 to 7, read and cleared
                                            in the same way
0x3000 + row x 0x40 + bin x 4               CAL_BIN, histogram bin 0 to 15 of row ptype x 8 +
                                            bucket (section Online LLR calibration), 32 bits,
                                            read only
0x8000 + row x 0x400 + col x 4              CODE entry for block row 0 to 19 and block column 0 to
                                            148, [7:0] shift and [8] valid (other rows and columns
                                            are unmapped)
==========================================  ============================================================

The RETRY, LLR and CODE shadows reset to the values that the post-reset initialization loads, which
are RETRY rows, row counts, estimator gains, estimator limits, LLR entries and parity priors of zero,
P = 1 with step 0, and the default code. The default code is the R = 16 base matrix of the Code section of the
Reference model chapter. Its circulants lie in block rows 0 to 15 and block columns 0 to 144, five to a
column, and every other CODE entry reads as zero.

Statistics
----------

ugr_verify keeps 17 counters per die, each 32 bits and saturating at 0xFFFFFFFF. Every completion of a
job of the die counts, whatever its status. Completions are counted one at a time, at most one per
cycle, and each before it is presented on its port, so a read whose access phase begins after the first
cycle in which a completion is presented includes it. A read samples the counter in its third access
cycle. The corrected-bit and iteration counters (1 to 8) take the completion's reported
``corrected_bits`` and ``iterations`` and count only completions with status CLEAN, HARD, RETRY, SOFT or
UNCORRECTABLE, so an ERASED, ABORTED or PARITY completion adds only to CODEWORDS and to its status
counter. The die of a completion is the die of its request, whatever its channel.

=======  ================  =======================================================================
Counter  Name              Contents
=======  ================  =======================================================================
0        CODEWORDS         completions
1        CORR_SUM          sum of corrected bits
2        CORR_MAX          largest corrected bits
3        ITER_SUM          sum of iterations
4        ITER_HIST0        completions with 0 iterations
5        ITER_HIST1        1 to 3 iterations
6        ITER_HIST2        4 to 7 iterations
7        ITER_HIST3        8 to 15 iterations
8        ITER_HIST4        16 or more iterations
9        CLEAN             completions with status CLEAN
10       HARD              status HARD
11       RETRY             status RETRY
12       SOFT              status SOFT
13       UNCORRECTABLE     status UNCORRECTABLE
14       ERASED            status ERASED
15       ABORTED           status ABORTED
16       PARITY            status PARITY
=======  ================  =======================================================================

Commit and epochs
-----------------

A write of 1 to COMMIT starts a commit at the end of its APB access phase. From the next access on,
COMMIT_STATUS shows this commit, busy while it runs and its result once it has ended, and never the
error or cause of an earlier one. The RETRY and LLR shadows are copied, and the CODE shadow is
compiled, into the staging slot. COMMIT_STATUS.copying is set meanwhile, for at most 8,000 cycles, and
shadow writes are refused. When the code or its settings break a limit the commit ends with
COMMIT_STATUS.error set, the cause below and the COMMIT_ERROR interrupt. EPOCH, DRAIN and the slots
are then unchanged, no COMMIT_DONE is raised, and the next commit compiles into the same staging slot.
Otherwise the commit waits until the draining epoch has retired, then in one cycle the staging slot
becomes active, the active slot becomes draining and the retired slot becomes the next staging slot,
the epoch number increments, busy clears and COMMIT_DONE is raised. Firmware polls COMMIT_STATUS.busy,
or waits for the interrupt, to know that its commit has taken effect.

Shadow reads are served during the copy, possibly with wait states, and return the shadow. Once the
copy has ended the shadows are free again, even while the commit waits for the draining epoch. Shadow
writes made then are accepted, read back at once and go into the next commit, never into the one that
is waiting. Error and cause are cleared when a commit starts, and a commit that ends in error also
clears busy. A COMMIT write is refused when busy reads 1 in its access cycle, which includes the cycle
of the swap, and accepted from the first cycle in which busy reads 0. Writes to registers outside the
shadows are accepted during the whole commit.

=====  =====================  ============================================================
Cause  Name                   Rule broken
=====  =====================  ============================================================
0      CODE_ERR_NONE          none, the last commit succeeded or none has run
1      CODE_ERR_ROWS          R outside 16 to 20
2      CODE_ERR_COL_WEIGHT    a block column with more than 5 circulants
3      CODE_ERR_LAYER_WEIGHT  a block row with more than 48 circulants
4      CODE_ERR_CIRCS         more than 768 circulants
5      CODE_ERR_THRESH        a threshold T[k] not greater than W
6      CODE_ERR_MS_LIMIT      a min-sum iteration limit of 0 in CODE_MS
=====  =====================  ============================================================

When several rules are broken, the cause reported is the first in the order 1, 4, 2, 3, 5, 6 (a code
over 768 circulants is reported as such even though it also has a column over weight 5). The compile
reads only the shadow entries inside the R x C of CODE_DIM and ignores the rest. A bit-flipping
iteration limit of 0 is accepted, and the decoder then runs no pass, so only a codeword with a zero
load syndrome succeeds. A min-sum limit of 0 is refused with cause 6, so the min-sum decoder runs 1 to
63 iterations, and a decode that runs the whole limit reports the limit as its iteration count.

A commit skips the compile when no write to the CODE shadow (CODE_DIM, CODE_BF, CODE_BF_THRESH, CODE_MS
and the CODE window) has been accepted since the last compile that ended without error, and its
staging slot already holds the result of that compile. It then copies only the RETRY and LLR shadows,
so COMMIT_STATUS.copying clears sooner, and it ends as a compiled commit would. Every slot holds that
result once three commits in a row have compiled the same shadow or skipped the compile. A write to a
CODE shadow register counts as a change even when it writes the value already held. After reset no
slot holds a compile, so the first three commits always compile.

After reset the epoch is 0, EPOCH.valid is 0 and no job is admitted until the first commit has
completed, which makes epoch 1 active. Epoch numbers count modulo 65,536, and EPOCH.valid stays 1 from
the first commit to the next reset, also when the number wraps from 65,535 to 0. After reset slot 0 is
active, slot 1 draining and slot 2 staging, so the active slot in EPOCH reads 0 after reset and 2, 1,
0, 2, 1 and so on after successive commits.

A job is admitted once an epoch is valid and the sense buffer has room for a page of the active code.
Jobs are admitted one at a time in the order in which they were accepted over all four channels, at
most one every three cycles and no earlier than the third cycle after acceptance. No upper bound is
given, because admission waits for buffer space. A job captures the epoch active in its admission
cycle, so the captured epochs follow the acceptance order and never go back to an earlier epoch, and
each is an epoch active from the job's acceptance to the handshake of its first READ.

Stripe targets are the exception. A recorded target is admitted when it leaves its wait (section
Stripes), outside the acceptance order, so its epoch can be earlier or later than those of jobs
accepted before or after it, and never earlier than an epoch captured before its admission. A target
admitted for a rebuild needs no buffer space and can be admitted in the cycle before or after another
job. It issues no READ, so its epoch is one active from its acceptance to its admission.

Every read, LLR lookup and decode of a job uses the slot of its epoch. That slot holds the RETRY rows,
the row count and estimator settings of RETRY_CFG, the LLR entries, the strobe pairs and step of
LLR_CFG, the parity priors of LLR_PRIOR, the CODE entries and the settings of CODE_DIM (and with it cols and the page length),
CODE_BF, CODE_BF_THRESH and CODE_MS. The other settings are live and are read when they are used.
ERASED_THRESH is compared with the zero count of the stage-H page, taken over all its C x 256 bits,
when that count is complete during the load of its decode. A new threshold therefore applies to the
pages whose count completes after the write, and a page loading at the time of the write may use
either value. HIST_CFG and the history are read at each lookup and update, the timeouts as the Reads
section states and the bases at each write address.

A job is live from admission until its completion is queued on its channel, which for a job with data
is the cycle of the handshake of its metadata write response. An epoch is retired when it is not
active and none of its jobs is live. RETIRED reads 1 for a written epoch e when e is not the active
epoch, e is not a draining epoch with live jobs, and ``(active - e) mod 65536`` is between 1 and
32,767. RETIRED is evaluated at every read from the number last written, so it reads 1 once the
epoch has retired, whenever the number was written. DRAIN shows the epoch that the last swap made
draining and its count of live jobs, and [16] is set while that count is not zero. After the first
commit DRAIN shows epoch 0 with no live job, because no job runs before the first commit, and once
the draining epoch has retired DRAIN keeps its number with [16] and the count at zero until the next
swap.

From the second cycle after a job's completion is queued, DRAIN and RETIRED count the job as no
longer live. When it was the last live job of the draining epoch and a commit is waiting, the swap
takes place in that cycle, so EPOCH, DRAIN, COMMIT_STATUS and IRQ_STATUS show it from the third
cycle. A completion is presented no earlier than the third cycle after it is queued, so a read whose
access phase ends in or after the first cycle in which that completion is presented already shows
the retirement and the swap.

Channels
--------

Each channel is disabled after reset. CHAN_ENABLE enables a channel, clears quiescing and aborting, and
returns it to service. CHAN_QUIESCE stops acceptance on the channel and lets its jobs finish. The
channel reports idle when none of its jobs is in flight. CHAN_IDLE is raised when a quiescing channel
becomes idle, and also by every quiesce or abort that acts on an idle channel, whether or not the
channel was already quiescing, so firmware can wait for the interrupt after any quiesce or abort.
CHAN_ABORT quiesces the channel and makes every job of the channel in flight at that time complete
ABORTED unless it is already past its final decode verdict, which is a converged decode or an erased
page. Where the abort finds a job decides how it ends.

=====================================================  =============================================
Job at the abort                                       Outcome
=====================================================  =============================================
accepted and not yet admitted                          ABORTED at once, no read issued
between reads, waiting for the read port, a soft       ABORTED without a further read
slot or a decoder
read granted inside the block and not yet presented    the request is dropped and never presented,
                                                       ABORTED, unless it is first presented in the
                                                       cycle after the access cycle, in which case
                                                       it is handled as in the next row
read request presented on ``rd`` and not yet taken     the request is still transferred, as the
                                                       handshake rule requires, then cancelled
read outstanding                                       cancel sent, ABORTED once the read has ended
                                                       by its last page or its cancel marker, and
                                                       the rest of a page already half landed is
                                                       not written, though still checked for
                                                       length, and does not count as stale
decoding                                               decode dropped at its next pass or layer
                                                       boundary, ABORTED
decode converged or verdict reached, DRAM writes       real status, data written as usual
under way or completion queued
last stage failed, waiting to complete                 UNCORRECTABLE
=====================================================  =============================================

At the ports these cases come down to four rules, taken at the access cycle of the abort write. A job
of the channel that has had no READ taken on ``rd`` by then completes ABORTED. A job whose completion or
first write address has been presented by then keeps its real status. Every other job in flight at the
abort may complete either ABORTED or with its real status, so a scoreboard accepts both. No READ of a
job in flight at the abort is first presented on ``rd`` later than the cycle after the access cycle,
and a READ presented by then is transferred and then cancelled.

The byte of a channel in CHAN_STATUS changes as follows.

=====================================================  =============================================
Event                                                  Outcome
=====================================================  =============================================
reset                                                  idle set, every other bit clear
CHAN_ENABLE                                            enabled set, quiescing and aborting cleared
CHAN_QUIESCE                                           enabled cleared, quiescing set, aborting
                                                       unchanged
CHAN_ABORT                                             enabled cleared, quiescing and aborting set
request accepted                                       idle cleared from the next cycle until the
                                                       cycle after the completion handshake of the
                                                       channel's last job in flight, or for one
                                                       cycle when the request is a duplicate
flush acting on a synced channel                       synced cleared until its marker returns
flush write                                            cancel_error cleared
cancel timeout                                         cancel_error set
=====================================================  =============================================

Quiescing and aborting stay set after the channel is idle, until CHAN_ENABLE. A quiesce or abort of a
disabled channel sets its bits in the same way and, since the channel is idle, raises CHAN_IDLE.
A CHAN_IDLE raised by a quiesce or abort of an idle channel shows in IRQ_STATUS from the third cycle
after the write's access cycle, so an access right after the write may not see it yet.
A write to CHAN_ENABLE, CHAN_QUIESCE or CHAN_ABORT is taken at the end of its APB access phase and
acts in the next cycle, so the next access sees its effect. A request accepted in the access cycle or
earlier belongs to the channel's jobs in flight at the quiesce or abort, so after a quiesce it
finishes normally and after an abort it completes ABORTED. From the next cycle on a quiesced or
aborted channel accepts nothing until CHAN_ENABLE. After an enable, waiting requests are accepted from
the second cycle after its access cycle. A quiesce of an aborting channel leaves it
aborting, and an abort of a quiescing channel aborts its jobs in flight. An enable of an enabled
channel has no effect. An enable can come before an aborted channel is idle. The jobs in flight at the
abort then still complete ABORTED, while the jobs accepted after the enable run normally beside them.
A channel becoming idle raises CHAN_IDLE only while it is still quiescing, so it is raised when the
last completion handshake of the channel comes in or before the access cycle of the enable, and not
when it comes later. A write naming several channels acts on each of them as if
written alone.

CHAN_FLUSH declares every read of the channel ended, failing each one, stops the cancel timers of the
channel and sends a FLUSH request. A write to CHAN_FLUSH is taken at the end of its APB access phase
and acts on the reads in the second cycle after it. A READ presented on ``rd`` and not yet taken at
that time is still transferred, as the handshake rule requires, ahead of the FLUSH request, and it
fails like the others. A read whose last page or marker arrives a few cycles before the flush acts may
end either way. The pages of the failed reads, and the rest of a page half landed, arrive before the
marker and are discarded. Each failed read sets the sense_error flag of its job (section Completions)
and escalation continues as for any failed read, but a read failed by a flush counts in no error
counter and raises no interrupt. CHAN_STATUS.synced is clear from the flush until its marker returns,
and FLUSH_DONE is raised then. Because synced clears at the end of the cycle in which the flush acts, a
read of CHAN_STATUS in the access right after the write can still show it set. A flush that arrives
while synced is clear, including one written before the marker of the initial flush has returned, is
ignored except that the write clears cancel_error. It sends no FLUSH request and raises no FLUSH_DONE
of its own, and the channel becomes synced when the marker already owed returns. Nothing is lost,
because no read is issued on a channel while its marker is owed. The owed marker sets synced two cycles
after its beat is taken, so a write whose access cycle comes in or after the cycle in which that beat
is taken sends a new FLUSH and raises a FLUSH_DONE of its own later, and an earlier write is ignored.
After a cancel timeout, firmware resets the channel sequencer and then flushes the channel, which also
clears the channel's cancel_error status bit. Every flush write clears the bit in the cycle after its
access cycle, also when the flush is ignored. A cancel timeout counted in ERR_CANCEL_TIMEOUT in that
cycle or in either of the next two sets it again, because the cancel timers stop only when the flush
acts. A sequencer must answer every FLUSH it has taken, also across its own reset, because a channel
whose marker is lost stays unsynced until the block is reset. Nothing in any of these sequences stalls
another channel's acceptance, admission, reads, decodes, writes or completions.

Read-level history
------------------

A job looks up the history entry of its key (die, block group and page type) before its stage-H read,
and a job that reaches its RETRY or SOFT verdict updates the entry as the Algorithms chapter states. A
write of 1 to HIST_CFG.clear invalidates every entry, with HIST_CFG.clear_busy set until the clear has
ended. A lookup taken from the second cycle after the access cycle of the clear write never returns an
entry written before it, whether or not the clear has ended, so such a job reads stage H at offsets of
zero. A lookup taken in the access cycle or in the cycle after it comes before the clear and can still
return an old entry. Whether an update that meets
the clear is kept or dropped is free. A write of 1 to clear while a clear is in progress has no further
effect on the entries, but the group shift of that write applies as for any HIST_CFG write. A change of
the group shift applies to lookups and updates after the write and does not clear the entries, so
firmware clears the history with the same write. Since block is 12 bits wide, a group shift of 12 to 15
puts every block of a die and page type in group 0. Updates are sent one at a time in the order of the
jobs' completion commands, which is the order of their DRAM writes. When two jobs of one key reach RETRY
or SOFT verdicts close together, the entry therefore ends with the offsets of the job whose writes were
issued later.

Stripes
-------

Firmware protects pages across dies with stripes. A stripe is N data pages on different dies (N from 1
to 31, on any of the four channels) and a parity page whose every bit, CRC field included, is the XOR
of the same bit of the N data codewords. The XOR of any N members of a stripe is therefore the
remaining one. The block keeps four stripe slots, each with an accumulator of C columns. A data page
that firmware wants to recover (the target) is rebuilt from the other N - 1 data pages and the parity
page (the members), or, when some members fail, decoded with the accumulated XOR as a prior.

A slot is free, open, ready or broken. A write of N to STRIPE_OPEN of a free slot opens it. The open
clears the slot's counts, die mask and target, advances its 4-bit generation by one (modulo 16, from 0
after reset, so the first opening is 1) and shows the new generation in STRIPE_OPEN and STRIPE_STATUS
from the next access on. The write is refused with PSLVERR, and has no effect, when the slot is not
free, when its live count is not zero, when a request bound to the slot was accepted in the cycle
before the access cycle, or when N is 0. It is also refused with PSLVERR, and has no effect, when in
the cycle before its access cycle any request port presented a request (req_valid high, whether or
not the port is enabled and whether or not the request is accepted in that cycle) whose stripe role
is MEMBER, PARITY or TARGET, whose stripe slot is the slot written and whose stripe generation equals
the generation that the open would give the slot (its present generation plus one, modulo 16). A
request waiting at a port keeps its fields until it is accepted, so such a request blocks exactly the
one opening that would alias with its own, and firmware can open the slot up to 15 times while it
waits. A request first presented in the access cycle or later, and requests still held in a channel
controller, are firmware's responsibility. Firmware must not present a request of an opening that is
16 or more openings old. Bits above the N field are ignored. A write of 1 to a slot's bit of
STRIPE_CLOSE frees the slot, whatever its state, and has no effect on a free slot.

Firmware puts the slot and its generation in every request of the stripe: role MEMBER for a data page,
PARITY for the parity page, TARGET for the data page to recover. The slot's expected count N is the
number of members, the parity page included, and is the number of data pages of the stripe. A request
with a role is bound to its slot when, in the cycle of its acceptance, the slot is not free, the
request's generation equals the slot's and, for a TARGET, the slot has no target. Each bound job counts
in the slot's live count from the second cycle after its acceptance until its completion command is
sent, which is no later than its completion being queued. The open refusals above therefore keep every
bound job in the slot's present opening. A job with a role that is not bound is stale. A stale job is
never accumulated, counted or served. A request accepted in the access cycle of the STRIPE_OPEN write
or earlier sees the slot as it was before the open.

================  ==============  ===========================================================
Field             Bits            Meaning
================  ==============  ===========================================================
state             [1:0]           0 free, 1 open, 2 ready, 3 broken
target            [2]             a target is recorded for the present opening
generation        [7:4]           generation of the present opening
expected          [12:8]          N of the present opening
accumulated       [17:13]         members counted, at their verdicts
failed            [22:18]         counted members whose verdict was not a success
live              [29:23]         bound jobs not yet completed
================  ==============  ===========================================================

The table gives STRIPE_STATUS. Counts, mask, target and state are those of the present opening and
keep their values after the slot is freed, until the next open clears them. Reset frees every slot and
sets every generation to 0.

Members
~~~~~~~

A MEMBER or PARITY job escalates as any job and writes its data when it succeeds. Its final decode (the
decode of stage S, or an earlier decode that converged) drains through the verifier whether or not it
converged, and a drain that did not converge writes nothing. The first pair of a member's drain is its
point of no return. There the member is checked against its slot, and an accepted member reserves a
count and sets its die (channel x 8 + die) in the slot's 32-bit die mask. Every pair of an accepted
member is XORed into the accumulator, except that the first member accepted in an opening is written
instead. At the member's verdict the accumulated count rises by one, and the failed count too unless the
verdict is a success (converged, syndrome zero and CRC correct). The slot becomes ready when the
accumulated count reaches N. A member whose drain has begun is never aborted. It completes with the
status its verdict gives (UNCORRECTABLE when its final decode did not converge or its verdict failed),
so an ABORTED member was never counted, and firmware resubmits exactly those.

=====================================================  =============================================
Member                                                 Slot and completion
=====================================================  =============================================
bound, slot open, fewer than N reserved, die not in    accepted, XORed in, counted at its verdict
the mask, C equal to that of the first accepted
member (or the first one)
ABORTED (only before its drain)                        untouched, no stripe_error
ERASED, or no final decode because its last read       broken when the member is bound and the slot
failed                                                 open, stripe_error
C differs from that of the first accepted member       broken when the slot is open, not accumulated,
                                                       stripe_error
stale, slot not open (free, ready or broken), N        not accumulated, slot untouched,
already reserved, or its die already in the mask       stripe_error
=====================================================  =============================================

A PARITY job's CRC is checked against its own bytes 0 to 4,123 as for any page when N is odd. When it is
bound and N is even, the stored CRC is compared with that CRC XOR 0xC382593F, the CRC-32C of 4,124 zero
bytes, because the CRC field of the parity page is the XOR of N data CRCs. A stale PARITY job is
checked as a plain page. stripe_error never changes a member's status.

Targets
~~~~~~~

A TARGET request is accepted as any request, and a bound target is recorded as the slot's target. A
second target of the same opening and a stale target (including one for a free slot) are not bound and
complete UNCORRECTABLE with stripe_error without admission. A recorded target waits, without an epoch,
a plane or a live count of an epoch, until its slot is ready, broken or free, and a commit never waits
for it. An abort of its channel meanwhile completes it ABORTED as a job that was never admitted. When
it leaves the wait:

=====================================================  =============================================
Slot when the target leaves its wait                   Outcome
=====================================================  =============================================
broken or free (closed)                                UNCORRECTABLE with stripe_error, without
                                                       admission and without a read
ready, no failed member                                admitted without a plane and without a read.
                                                       The accumulator is verified as its decoded
                                                       codeword and written, and the job completes
                                                       PARITY, or UNCORRECTABLE when the syndrome or
                                                       CRC check fails
ready, m failed members                                admitted as any job, stages H, R and T as
                                                       usual, and stage S parity-assisted
=====================================================  =============================================

An admitted target whose C (that of its epoch) differs from the slot's completes UNCORRECTABLE with
stripe_error and issues no read. An abort of an admitted rebuild target before its rebuild request is
presented to ugr_xor completes it ABORTED. Once the request is presented, the rebuild is verified and
the job completes PARITY or UNCORRECTABLE, as a member does once its drain has begun. A PARITY
completion reports zero corrected bits, iterations, steps and offsets. In a parity-assisted stage S,
every channel LLR of the load gets +A where the accumulator bit is 0 and -A where it is 1, saturated to
-16 to 15, where A = A[min(m, 4)] of LLR_PRIOR of the target's epoch and page type. The completion of a
job whose stage S was parity-assisted carries parity_assist, whatever its status. Every other field
follows the Escalation section of the Algorithms chapter. The accumulator is data, not a table, so
members and target may belong to different epochs.

A slot is freed when its target completes, whatever its status (ABORTED included), or when firmware
closes it. A close after the target's admission does not change the target's decode. A target depends
on members of other channels. A quiesce of the target's channel waits for the target, which waits for
its members, and firmware ends that wait by closing the slot. An abort or quiesce of a member's channel
delays a target on another channel but changes no other job there.

Every completion with stripe_error counts in ERR_STRIPE and raises the STRIPE_ERROR interrupt, in the
cycle its completion command is sent.

An exact rebuild is verified after the decoded codewords that are ready, unless it has waited 256
cycles, and at most one rebuild holds an output slot at a time. A single rebuild completes within 1,500
cycles of the last member's verdict, and adds 129 beats to the AXI write channel.

Online LLR calibration
----------------------

The block can measure the channel from its own successful soft decodes and fit LLR rows to it. It
counts the bits of sampled codewords in a histogram, by page type, bucket, sense region and decoded
value. On a CAL_APPLY command it fits an LLR row to the counts of each histogram row and writes it
into the LLR shadow, from where the next commit takes it as it takes any shadow write. A fitted table
therefore reaches jobs only through the epoch rules, and no job sees a table change in its lifetime.

The histogram has 32 rows, row ptype x 8 + bucket for each page type and bucket, of 16 bins of 32
bits. Bin b x 8 + r counts the bits of region r that decoded to b. The region r = 4h + d of a bit is
the index of its LLR table entry (section Soft regions of the Algorithms chapter), and b is the bit of
the job's final decode, the codeword that the verifier checks. Lanes of the odd column past C are not
counted.

Sampling and counting
~~~~~~~~~~~~~~~~~~~~~

A load is the start of the load of a soft job into the min-sum decoder. A load is sampled when
CAL_CTRL.enable is 1 in its cycle, no earlier sample still holds the region memory and the skip
counter is at least K (CAL_CTRL). The skip counter (8 bits, saturating) counts the loads that are not
sampled while enable is 1, and it is cleared by reset and by every sample. With K = 0 every load that
finds the region memory free is sampled. Loads while enable is 0 are not counted, so enabling or
disabling calibration takes effect at the next load, and a sample in flight finishes either way. Under
continuous soft traffic about every other decode is sampled.

A sample records the tag, page type, bucket and epoch of its job, and the strobe pair count P and
step of LLR_CFG of that epoch. During the load the region of every bit of the codeword is stored, and
during the drain of the final decode every bit is counted in the bin of its region and decoded value.
The region memory is free again in the cycle after the last pair of the drain, and the counts of the
sample wait for its verdict, which comes long before the drain of the next sample.

=====================================================  =============================================
Sampled job                                            Outcome
=====================================================  =============================================
verdict a success (converged, syndrome zero, CRC       counts added to the row of its page type and
correct)                                               bucket after the rule of the next section,
                                                       CAL_SAMPLES.added + 1, completion carries
                                                       calibrated
any other verdict                                      counts dropped, CAL_SAMPLES.dropped + 1
completion without a verdict, status other than        sample ends when the job's completion
ABORTED (the decode did not converge)                  command is sent, nothing added,
                                                       CAL_SAMPLES.dropped + 1
completion without a verdict, status ABORTED           sample ends when the job's completion
                                                       command is sent, nothing added, neither
                                                       count moves
abort of its channel after its drain has begun         no effect, the job completes SOFT and
                                                       calibrated when its verdict is a success
=====================================================  =============================================

A load is sampled only after its soft read has succeeded, so a sampled job that completes without a
verdict and is not ABORTED is one whose decode did not converge and was not drained.
CAL_SAMPLES.dropped therefore counts the samples whose decode did not succeed, at a verdict whose
success bit is 0 or at a completion without a verdict that is not ABORTED, together with the samples
refused by the record rule of the next section. A sampled job that completes ABORTED moves neither
count.

An addition is one read-modify-write of the row. When the sum of the 16 bins of the row is then at
least 2^W (W from CAL_CTRL, 16 to 31), every bin of the row is halved, rounding down, and the halved
row is stored. A row therefore weighs recent codewords more than old ones, and no bin overflows. The
counts of CAL_SAMPLES saturate at 0xFFFF.

P and step record
~~~~~~~~~~~~~~~~~

Each page type has a record {valid, P, step} of the strobe settings under which its rows were
counted, read in CAL_RECORD. Reset and a CAL_CLEAR of the page type clear it. At a successful verdict
the sample's values are compared with the record of its page type.

=====================================================  =============================================
Record of the sample's page type                       Action
=====================================================  =============================================
not valid                                              sample's P and step recorded, counts added
equal to the sample's P and step                       counts added
different, and the sample's epoch is active in the     the 8 rows of the page type cleared, sample's
verdict cycle                                          P and step recorded, counts added
different, and the sample's epoch is not active        sample dropped, CAL_SAMPLES.dropped + 1, no
                                                       calibrated flag
=====================================================  =============================================

Fit
~~~

A write of a nonzero page-type mask to CAL_APPLY starts an apply. CAL_SCALE (S) and CAL_MIN are
latched when it starts, so one apply uses one setting. The page types of the mask are taken in
ascending order. A page type with no record, or whose recorded P or step differs from its LLR_CFG
shadow, is skipped whole and its bit is set in CAL_STATUS.ptypes_skipped. The 8 rows of every other
page type are fitted in bucket order.

For a row, N0 is the sum of the 8 bins with b = 0 and N1 the sum of those with b = 1. Region r, with
d = r mod 4, has n0 = bin r and n1 = bin 8 + r. Its entry is given by the first row of the table that
applies.

=====================================================  =============================================
Region r                                               Entry
=====================================================  =============================================
d > P                                                  0
n0 + n1 < CAL_MIN                                      none, the whole row is skipped and left as it
                                                       is in the shadow, rows_skipped + 1
n1 = 0                                                 +15
n0 = 0                                                 -15
otherwise                                              clamp((S x D + 2^13) >>> 14, -15, 15)
=====================================================  =============================================

Here D = (L(n0) - L(N0)) - (L(n1) - L(N1)) is signed and the shift is arithmetic, so the product is
rounded half up. L(n), for n from 1 to 2^32 - 1, has 8 fraction bits: with k the position of the
leading one of n (0 to 31) and f the six bits below it (f = ((n << 6) >> k) mod 64, with zeros below
bit 0), L(n) = 256 k + T[f], where T[f] = round(256 x log2(1 + f / 64)). S is unsigned with 6 fraction
bits, so S x D has 14 fraction bits, and the default S = 55 is 1.25 table steps per nat. A row that is
not skipped is written whole into the LLR shadow row of its page type and bucket, and rows_written
counts it. One region is fitted per cycle, and an apply of all four page types ends within 400
cycles.

CAL_STATUS.busy reads 1 from the access after the CAL_APPLY write until the last row has been
written, and the shadow rows read after busy reads 0 are the fitted ones. rows_written, rows_skipped
and ptypes_skipped are those of the last apply. An apply, an APB write to the LLR shadow and a commit
copy exclude each other by the refusals of section Registers, and a commit that waits for its draining
epoch does not block an apply.

Clear and port order
~~~~~~~~~~~~~~~~~~~~

A write of a nonzero mask to CAL_CLEAR clears the 8 rows and the record of each page type of the mask,
one row per cycle. CAL_STATUS.clear_busy reads 1 from the access after the write until the last row
is cleared, 32 cycles and a few more at most. The post-reset initialization clears every row and
record in the same way.

The histogram serves one operation per cycle: the read-modify-write of an addition, a row read of an
apply, a row clear or an APB read of a bin. An addition and a CAL_CLEAR or CAL_APPLY of the same row
are served in the order in which they reach the histogram. The counts of a sample whose completion
was presented before the access cycle of a CAL_CLEAR or CAL_APPLY write are therefore in the rows that
the clear clears or the apply reads. For a sample whose verdict falls while the clear or apply runs,
either order is allowed. A read of the CAL_BIN window waits for its turn at the histogram, so it takes
wait states (section Registers).

Requests that meet
------------------

=====================================================  =============================================
Case                                                   Outcome
=====================================================  =============================================
commit swap and an admission in the same cycle         the admission captures the epoch active before
                                                       the swap and counts as a live job of it
shadow write during the commit copy                    refused with PSLVERR, the shadow is unchanged
shadow write in the cycle in which copying clears      refused while copying reads 1 in its access
                                                       cycle, and from the next cycle accepted and
                                                       taken by the next commit
second commit while one is busy                        refused with PSLVERR
commit refused by the code checks while jobs run       EPOCH, DRAIN, the slots and every live job are
                                                       untouched, and the shadows are free again
request with a tag in flight on any channel            dropped with DUP_TAG, the live job untouched
requests on several ports in one cycle                 one accepted, round-robin, and the others wait
abort and a decode verdict in the same cycle           a job whose decode has converged is past its
                                                       verdict and completes with its real status
abort and a READ granted inside the block              the READ is never presented unless it is
                                                       first presented in the cycle after the
                                                       abort's access cycle, and is then
                                                       transferred and cancelled
quiesce or abort of a channel that is already          CHAN_IDLE raised again
quiescing and idle
late page of an old read of a reused tag               discarded as stale (generation mismatch), and
                                                       after reset or a flush discarded before the
                                                       flush marker
last live job of the draining epoch completing while   the commit swaps in the second cycle after
a commit waits                                         that completion is queued, never earlier, and
                                                       before the completion is presented
abort and enable of one channel in quick succession    jobs in flight at the abort still complete
                                                       ABORTED, new requests are accepted from the
                                                       second cycle after the enable's access cycle
                                                       and run normally, and CHAN_IDLE is raised
                                                       only if the last completion handshake comes
                                                       in or before that access cycle
enable and the last completion handshake of a          CHAN_IDLE raised when the handshake comes in
quiescing channel                                      or before the enable's access cycle, and not
                                                       when it comes later
COMMIT write in the cycle of the swap                  refused with PSLVERR, because busy still
                                                       reads 1, and accepted from the next cycle
flush and a READ presented on ``rd`` but not yet       the READ is transferred ahead of the FLUSH
taken                                                  request and fails with the channel's other
                                                       reads
read of a statistics counter and a completion of its   the read includes the completion when its
die                                                    access phase begins after the completion is
                                                       presented, and may or may not include it
                                                       when it begins earlier
clear of a die's statistics and a completion of that   the clear takes effect first, so the counters
die counted in the same cycle                          then hold that completion alone
stage-H lookup of a history key while another job of   the order of the lookup and the update is
that key reaches its RETRY or SOFT verdict             free, so the lookup returns the offsets from
                                                       before or after the update
two jobs of one history key reaching RETRY or SOFT     the updates apply in the order of the jobs'
verdicts close together                                DRAM writes, and the later one stays
request reusing a tag in the cycle of that tag's       dropped with DUP_TAG, the completing job
completion handshake                                   completes once
request while 64 jobs are in flight                    accepted and dropped with DUP_TAG
requests with one tag on two ports in one cycle        the first accepted starts the job, the other
                                                       is accepted later and dropped with DUP_TAG
quiesce or abort write and a request accepted on that  the request is one of the channel's jobs in
channel in the same cycle                              flight at the quiesce or abort
shadow write while a commit waits for the draining     accepted, read back at once, taken by the
epoch                                                  next commit and not by the waiting one
history clear and a stage-H lookup taken from the      the lookup misses, even before the clear ends
second cycle after the write's access cycle
history clear and an update                            the update is kept or dropped, the order is
                                                       free
cancel and the last page of its read                   the read ends with the page, no marker is
                                                       owed and the read counts as cancelled
sense timeout due close to the last page of its read   free, and a timeout that fires fails the read
                                                       and counts once
flush of a channel whose flush marker is still owed    ignored apart from clearing cancel_error, no
                                                       FLUSH request is sent, and the channel is
                                                       synced when the owed marker returns
flush write and the return of the owed marker          a write whose access cycle comes in or after
                                                       the cycle in which the marker's beat is taken
                                                       sends a new FLUSH, and an earlier one is
                                                       ignored
flush write and a cancel timeout of that channel       a timeout counted in the cycle of the clear
                                                       or in either of the next two cycles leaves
                                                       cancel_error set
STRIPE_OPEN and the acceptance of a request of that    the request sees the slot before the open, so
slot in its access cycle                               it is stale
STRIPE_OPEN and a request of that slot for the         the write is refused with PSLVERR when the
generation that the open would give                    request was presented in the cycle before the
                                                       access cycle, at an enabled port or not,
                                                       accepted or not. A request first presented
                                                       in the access cycle does not refuse it
STRIPE_CLOSE and the acceptance of a bound request in  the request is bound, so the slot cannot
the same cycle                                         reopen before it completes
STRIPE_CLOSE while a target waits                      the target completes UNCORRECTABLE with
                                                       stripe_error
abort of a member's channel and the start of its       a member whose final decode result has been
drain                                                  taken drains, is checked and completes with
                                                       its status
two targets of one opening accepted in consecutive     the first is recorded, the second completes
cycles                                                 UNCORRECTABLE with stripe_error
commit while a target waits                            the commit does not wait for the target
COMMIT and CAL_APPLY writes close together             the first accepted runs, and the other is
                                                       refused while the commit copies or the apply
                                                       runs
CAL_APPLY while a commit waits for its draining epoch  accepted, and the waiting commit keeps the
                                                       table that it copied
abort and the sense timeout of the same read           the timeout fires only if it falls due in or
                                                       before the abort's access cycle (section
                                                       Reads)
abort and the end of a failed read                     sense_error is set only if the read ends in
                                                       or before the abort's access cycle (section
                                                       Completions)
flush, then abort of a job whose READ was presented    the READ is transferred and fails, no cancel
on ``rd`` and not yet taken at the flush               is sent for it, and the job completes
                                                       ABORTED with sense_error
cancel waiting on ``rd_cancel`` and a READ of the      the READ waits until the cancel has been
same channel that would carry its read id              taken (section Reads)
=====================================================  =============================================
