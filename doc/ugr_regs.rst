ugr_regs
========

``ugr_regs`` is the APB4 subordinate of the block. It holds the plain registers, the RETRY and LLR
tables (a shadow and three slots each), the parity priors of LLR_PRIOR, the commit sequence with the
epoch counter and the live-job counts per slot, the interrupt status and the error counters. The
CODE window and the CODE settings registers are passed on to ``ugr_code``, the statistics windows to
``ugr_verify``, the history clear to ``ugr_track``, the stripe slot opens and closes to
``ugr_xor`` and the calibration settings, commands and bin reads to ``ugr_cal``. The unit is split
into seven modules.

================  ===============================================================================
Module            Contents
================  ===============================================================================
ugr_regs          plain registers, channel command pulses, history clear pulse, configuration
                  outputs
ugr_regs_apb      APB transfer control, address decode, refusals, read multiplexer, register
                  write strobes, requests to ``ugr_code``, ``ugr_verify`` and the table shadows
ugr_regs_events   interrupt status and enables, error counters, cancel-timeout status, channel
                  idle cause
ugr_regs_stripe   STRIPE_OPEN refusal, open and close pulses to ``ugr_xor``, STRIPE_OPEN and
                  STRIPE_STATUS read data
ugr_regs_tables   table RAMs, per-page-type settings and parity priors, post-reset walk, copy
                  engine, slot read ports for ``ugr_seq`` and ``ugr_llr``
ugr_regs_epoch    commit state machine, slot roles, epoch number, live counts per slot, DRAIN
                  count and RETIRED flag
ugr_regs_cal      CAL_CTRL, CAL_SCALE and CAL_MIN, apply, clear and sample-count clear pulses to
                  ``ugr_cal``, pending apply and clear, their refusals, read data of the
                  calibration registers
================  ===============================================================================

``ugr_regs_apb`` holds the registered address of a transfer. It reads the plain registers and the
state of the other modules through its read multiplexer and returns one write strobe per register to
``ugr_regs``. The decode, the read multiplexer and the register writes take every address, field
position and field width from the register map of ``ugr_pkg``, which ``sw/ugr_regs.h`` is checked
against by ``sw/test_ugr_regs.py``. The order of the error counters is the enumeration
``err_counter_e`` of the package, and ``NUM_ERR_COUNTERS`` is their count.

APB transfers
-------------

The address is decoded in the first cycle of a transfer that sees ``top_init_done`` high, normally
the setup cycle, and registered. Everything else happens in the access cycle. Refusals are decided
there, writes take effect at the edge that completes the access, and plain registers are read from
their current state. A read that follows a write or a command therefore returns the state that the write
has set.

===========================================  ====================================================
Access                                       Wait states
===========================================  ====================================================
plain register, read or write                0
stripe registers, read or write              0
RETRY_CFG, LLR_CFG and LLR_PRIOR             0
RETRY and LLR windows, write                 0
RETRY window, read                           3, plus one for every cycle of a ``ugr_seq`` table
                                             read meanwhile, and up to the end of the copy
                                             while a commit copies
LLR window, read                             3, up to 32 more while a commit copies, and one
                                             more for every calibration row write meanwhile
CODE window and CODE settings registers      1 for the request, then until ``ugr_code`` takes
                                             it (write) or returns the data (read)
statistics window, read                      ``STAT_RD_LATENCY`` + 2
statistics window, write                     0
calibration registers, read or write         0
CAL_BIN window, read                         1 for the request, then until ``ugr_cal`` takes it
                                             and returns the data, 3 at least
any refused access                           0
access before ``top_init_done``              held with ``apb_pready`` low
===========================================  ====================================================

A transfer is refused with ``apb_pslverr`` when its address is unmapped, when it writes a read-only
register (STRIPE_STATUS included), when it writes a shadow (RETRY, RETRY_CFG, LLR, LLR_CFG,
LLR_PRIOR, CODE window or CODE settings) while COMMIT_STATUS.copying is set, when it writes 1 to
COMMIT while COMMIT_STATUS.busy is set, when it writes RETRY_CFG with more than 32 rows or LLR_CFG
with zero strobe pairs, when a STRIPE_OPEN write is refused (section Stripe slots), or when a
calibration rule of section Online calibration refuses it. A refused read returns zero. A write of 0
to COMMIT completes without error and has no effect.

These outputs depend on inputs of the same cycle, with no flop between them.

=================================  ==================================================================
Output                             Inputs of the same cycle
=================================  ==================================================================
``apb_pready``, ``apb_pslverr``    ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_pwdata``,
                                   ``xor_slot_status``, ``intake_regs_stripe_held``,
                                   ``cal_regs_status`` (busy and clear_busy)
``apb_prdata``                     ``top_init_done``, ``intake_regs_chan_state``,
                                   ``seq_regs_chan_synced``, ``track_regs_clear_busy``,
                                   ``xor_slot_status``, ``cal_regs_status``, ``cal_regs_record``
                                   (STATUS, CHAN_STATUS, HIST_CFG, STRIPE_OPEN, STRIPE_STATUS,
                                   CAL_STATUS, CAL_SAMPLES and CAL_RECORD are read in the access
                                   cycle)
``regs_xor_*``                     ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_pwdata``,
                                   ``xor_slot_status``, ``intake_regs_stripe_held``
=================================  ==================================================================

The refusal of a write depends on ``apb_pwdata`` (the range checks of RETRY_CFG and LLR_CFG, the
request bit of COMMIT and N of STRIPE_OPEN), so ``apb_pslverr`` and ``apb_pready`` follow the write
data in the access cycle. The path from ``apb_pwdata`` through the refusal to ``regs_xor_close`` is
the longest of the unit. ``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE, both flops, so it has no
path from an input and changes one cycle after the event or write that sets or clears a cause.

A read of the statistics window (0x2000 to 0x21FC) sends ``regs_verify_stat_valid`` with
``stat_req_t`` {clear 0, die, counter} in the cycle after the first access cycle and takes
``verify_regs_stat_rdata`` ``STAT_RD_LATENCY`` cycles later. A read of the PARITY window (0x2200 to
0x221C) does the same with counter 16 and the die in address bits [4:2]. A write to either window
sends the request with clear set and the counter field zero, which clears the 17 counters of the
die. A write of 1 to
HIST_CFG bit 8 pulses ``regs_track_clear`` in the next cycle, and HIST_CFG bit 9 reads
``track_regs_clear_busy``. Neither request is refused, and a clear during a clear is passed on.

Tables
------

The two table RAMs are addressed by {bank, entry}. Banks 0 to 2 are the slots of the same number.
Bank 3 holds the RETRY shadow in the RETRY RAM and is unused in the LLR RAM, whose 128 entries map
to one macro where 96 would be built from flops.

================  ===================  ================  ====================================
Storage           Wrapper              Size              Contents
================  ===================  ================  ====================================
RETRY RAM         ugr_ram_1r1w         512 x 32          {bank, ptype, row}, offset of level k
                                                         in byte k, four fakeregfile_128x64
LLR shadow        ugr_ram_sp, 2        32 x 20 each      {ptype, bucket}, regions 0 to 3 and 4
                                                         to 7, 5 bits each, flops
LLR RAM           ugr_ram_1r1w         128 x 40          {bank, ptype, bucket}, region r in
                                                         bits 5r + 4 to 5r, one
                                                         fakeregfile_128x64
settings          flops                4 page types      rows, estimator gains and limit, strobe
                                                         pairs and step, the four parity priors,
                                                         shadow and three slots
================  ===================  ================  ====================================

The read port of the RETRY RAM serves, in this order, ``ugr_seq``, the commit copy and APB. The
write port takes the post-reset walk, the copy or an APB shadow write, which never meet because
shadow writes are refused while a commit copies. The LLR RAM is read only by ``ugr_llr``. The LLR
shadow serves, in this order, the walk, the copy, a calibration row write and APB. A row write and a
copy never meet because of the refusals of section Online calibration, and an APB read of the LLR
window waits for its grant while row writes take the port.

After reset a walk of 512 cycles writes zero into every entry of both RAMs and of the LLR shadow,
and ``regs_init_done`` rises when it ends. The shadow settings reset to zero rows, zero estimator
values, P = 1, step 0 and zero priors.

A RETRY read for ``ugr_seq`` presented in cycle t returns ``regs_seq_retry_offsets`` in cycle t + 2
(``RETRY_RD_LATENCY``), and an LLR read for ``ugr_llr`` returns ``regs_llr_table_row`` in cycle t + 2
(``LLR_RD_LATENCY``). The same LLR read returns ``regs_llr_prior`` in cycle t + 2, the prior
A[prior + 1] of the slot and page type, where prior is ``llr_rd_req_t.assist.prior``. It is
returned whether or not ``assist.valid`` is set, and only ``ugr_llr`` acts on that flag. These
outputs hold their value until the next read. The slot settings (``regs_seq_retry_rows``,
``regs_seq_soft_cfg``, ``regs_track_est_cfg`` and the slot priors) are flops that change only in
the cycle a commit starts its copy into that slot.

Commit and epochs
-----------------

The three slots take the roles active, draining and staging. After reset slot 0 is active with no
valid epoch, slot 1 is draining and slot 2 is staging, so the first commit makes slot 2 active with
epoch 1.

=====  ===========================================================================================
Cycle  Commit step (request accepted at the edge ending cycle 0)
=====  ===========================================================================================
1      COMMIT_STATUS.busy and copying are set. ``regs_code_compile_valid`` pulses with the staging
       slot, and the settings are copied into the staging slot at the end of the cycle.
2      shadow read of entry 0, then one RETRY entry per cycle, with the 32 LLR rows in the
       first 32 cycles. A cycle with a ``ugr_seq`` table read holds the copy for one cycle.
3      first slot write
130    last slot write, later by one cycle for every held cycle
end    copying clears in the second cycle after the later of the last slot write and the
       ``code_regs_compile_done`` pulse. With a compile error the commit ends there with
       COMMIT_STATUS.error and cause, and COMMIT_ERROR is raised. Otherwise COMMIT_STATUS.waiting
       is set.
swap   in the first cycle in which waiting is set and the draining slot counts no live job, the
       staging slot becomes active, the active slot draining and the draining slot staging, the
       epoch increments, busy and waiting clear and COMMIT_DONE is raised
=====  ===========================================================================================

When ``ugr_code`` skips the compile (chapter ugr_code, section Compile skip), the copy alone sets
the end of the copying phase. The next commit clears COMMIT_STATUS.error and cause. ``intake_regs_admit_*`` and
``out_regs_live_dec_*`` are registered before they change the live counts, so a count shows an event
two cycles after its pulse, and a swap follows the last decrement of the draining epoch by at least
two cycles. An admission and a decrement in the same cycle on the same slot leave its count
unchanged.

DRAIN.live is the count of the draining slot plus an admission into that slot whose registered event
has not reached the count yet. Only an admission in the swap cycle is in that position, because it
captures the epoch that the swap turns into the draining one. RETIRED uses the same figure, so no
read shows an epoch retired while one of its jobs is live.

Each ``ugr_seq`` table read during a commit copy holds the copy for one cycle. ``ugr_seq`` reads the
table once per retry read that it issues, and a tag has at most one read outstanding, so the copy
stays far inside the 8,000 cycles that the interface allows a commit copy.

Stripe slots
------------

The slot state is kept by ``ugr_xor`` and seen here only through ``xor_slot_status``. A STRIPE_OPEN or
STRIPE_STATUS read returns the fields of the slot addressed (bits [3:2] of the offset) in the access
cycle. A STRIPE_OPEN write is refused when the slot state is not free, its live count is not zero, its
binding bit is set (a bind to the slot in the access cycle), its bit of ``intake_regs_stripe_held`` is
set, or N (bits [4:0]) is zero. ``ugr_intake`` sets that bit, from a flop, in the cycle after any port
presents a request with a role, the slot and the generation that the slot's next open gives. The
refusal therefore takes one more flop, selected by the slot in parallel with the slot status. The count
field cannot hold more than 31, the largest N. An accepted write pulses ``regs_xor_open_valid`` with
{slot, N} in its access cycle, and a STRIPE_CLOSE write puts bits [3:0] on ``regs_xor_close`` in its
access cycle, even when the mask is zero or names a free slot. ``ugr_xor`` applies both at the edge
that ends the access, so a request accepted in the access cycle still sees the slot as it was. A write
to STRIPE_CLOSE is never refused and reads return zero.

``seq_regs_stripe_error`` pulses once per completion command with stripe_error. Each pulse adds
one to ERR_STRIPE and raises STRIPE_ERROR (IRQ_STATUS bit 9).

Online calibration
------------------

``ugr_regs_cal`` holds the live calibration settings and passes the commands of firmware to
``ugr_cal``, which holds the histogram, the P and step records and the status.

==============================  ====  =====================  ===========================================
Port                            Dir   Type                   Meaning
==============================  ====  =====================  ===========================================
``regs_cal_cfg``                out   ``cal_cfg_t``          enable, K, W (``age``), S and CAL_MIN, live
                                                             flops
``regs_cal_apply_valid``        out   logic                  one-cycle pulse in the cycle after an
                                                             accepted nonzero CAL_APPLY write
``regs_cal_apply_mask``         out   [3:0]                  page-type mask of that write, held
``regs_cal_clear_valid``        out   logic                  the same for CAL_CLEAR
``regs_cal_clear_mask``         out   [3:0]                  page-type mask of that write, held
``regs_cal_samples_clear``      out   logic                  one-cycle pulse in the cycle after a
                                                             CAL_SAMPLES write
``regs_cal_shadow_soft_cfg``    out   ``soft_cfg_t`` [4]     P and step of the LLR_CFG shadow per page
                                                             type
``cal_regs_status``             in    ``cal_status_t``       busy, clear_busy, the counts of the last
                                                             apply and the sample counts
``cal_regs_record``             in    ``cal_record_t`` [4]   P and step record per page type
``regs_cal_bin_rd_valid``       out   logic                  bin read request, held until ready
``regs_cal_bin_rd``             out   ``cal_bin_rd_t``       page type, bucket and bin of the address
``cal_regs_bin_rd_ready``       in    logic                  request taken
``cal_regs_bin_rvalid``         in    logic                  bin data valid, at least one cycle after
                                                             ready
``cal_regs_bin_rdata``          in    [31:0]                 bin data
``cal_regs_llr_wr_valid``       in    logic                  fitted row write, always taken
``cal_regs_llr_wr``             in    ``cal_llr_wr_t``       page type, bucket and the 8 entries of the
                                                             row
==============================  ====  =====================  ===========================================

``ugr_cal`` acts on the pulses at the edge that ends their cycle, so the access after the write already
sees their effect, and it raises busy or clear_busy for at least one cycle after each request pulse.
Between the accepted write and the rise of the busy bit of ``ugr_cal``, a pending flop stands in for it,
so CAL_STATUS.busy and clear_busy read 1 from the access after the write, whatever the delay of
``ugr_cal``. The pending flop clears in the cycle after the busy bit of ``ugr_cal`` is first seen high.
``ugr_cal`` writes fitted rows only while its busy bit is high.

The apply, the APB writes to the LLR shadow and the commit copy exclude each other by refusals decided
in the access cycle on the running apply (pending or busy), the running clear and COMMIT_STATUS.copying.

======================================  ==========================================================
Write                                   Refused while
======================================  ==========================================================
CAL_APPLY, nonzero mask                 an apply runs, a clear runs or a commit copies
CAL_CLEAR, nonzero mask                 an apply runs or a clear runs
COMMIT, request bit set                 a commit is busy or an apply runs
LLR window, LLR_CFG, LLR_PRIOR          a commit copies or an apply runs
CAL_CTRL                                W below 16 (CAL_AGE_MIN)
CAL_MIN                                 a count of zero
CAL_STATUS, CAL_RECORD, CAL_BIN window  always (read only)
======================================  ==========================================================

A CAL_APPLY accepted while a commit waits for its draining epoch runs at once, because the copy of that
commit has ended. A write of 0 to CAL_APPLY or CAL_CLEAR sends no pulse and is never refused. CAL_APPLY
and CAL_CLEAR read zero.

A read of the CAL_BIN window (0x3000 to 0x37FC) raises ``regs_cal_bin_rd_valid`` in the cycle after the
first access cycle and holds it, with the row (address bits [10:6]) and bin (bits [5:2]) of the address,
until ``cal_regs_bin_rd_ready``. It then waits for ``cal_regs_bin_rvalid``, registers
``cal_regs_bin_rdata`` and completes in the next cycle.

Interrupts, counters and channels
---------------------------------

An interrupt event in the cycle of a W1C clear of its bit leaves the bit set. The error counters
add every event bit of a cycle (for example three channels with a stale page add three), saturate at
0xFFFF, and a write clears a counter while keeping the events of its own cycle. SENSE_ERROR is raised
by ``sbuf_regs_malformed`` and ``seq_regs_sense_timeout``. CHAN_IDLE is raised when the quiescing and
idle bits of a channel become set together, and also in the cycle after a quiesce or abort pulse
when the channel then reads quiescing and idle, so a quiesce or abort of a channel that is already
quiescing and idle raises it too. FLUSH_DONE is raised by ``seq_regs_flush_done``.

Writes to CHAN_ENABLE, CHAN_QUIESCE, CHAN_ABORT and CHAN_FLUSH produce one-cycle pulses on
``regs_intake_chan_cmd`` in the cycle after the write. The cancel-timeout bit of CHAN_STATUS is set by
``seq_regs_cancel_timeout`` and cleared by the flush pulse of its channel. A timeout in the cycle of
the flush pulse keeps it set. The other CHAN_STATUS bits are read from ``ugr_intake`` and ``ugr_seq``.

DATA_BASE and META_BASE read back as written. Their low 12 and 5 bits are driven as zero on
``regs_out_data_base`` and ``regs_out_meta_base``.

Checker
-------

``ugr_regs_chk`` is bound to ``ugr_regs``. It checks the APB manager rules on the inputs (access after
setup, stable address and data while waiting), ``apb_pready`` only in an access and never before
``top_init_done``, a held ``ugr_code`` request, no shadow write during a copy, distinct slot roles, no
live job in the staging slot, live counts within 0 to 64 without underflow, admissions only into the
active slot, swaps only while waiting, at most one swap per commit request, an epoch that steps by
exactly one at a swap and is stable otherwise, DRAIN and RETIRED against the live jobs at the ports,
single-cycle clear and statistics requests, stripe opens and closes only in the access cycle of an
accepted write, opens only of a free slot with no live job and a nonzero N, no open while the slot's
bit of ``intake_regs_stripe_held`` is set, a slot generation at an open equal to that of the cycle
before (the cycle in which ``ugr_intake`` compared it), and an LLR row and prior that change only
``LLR_RD_LATENCY`` cycles after a read. For the calibration it checks that no commit copies and no APB
write reaches the LLR shadow while an apply runs, that a fitted row write never meets a copy or the
post-reset walk and comes only while ``ugr_cal`` is busy, that a COMMIT request during an apply is
refused, that an apply request follows a write made with no apply running and no copy, that the
request pulses last one cycle and that a bin read request holds until taken. It is armed by
``ugr_chk_arm``, so the checks are off while ``rst_n`` is low and until the first clock edge, because
a synchronized reset that starts low never falls and leaves the unit with its random initial state
until that edge.

Verification
------------

The unit testbench ``dv/regs`` (``ugr_regs_tb``) drives APB and a behavioural ``ugr_code`` with random
ready, read delays and compile times, and keeps its own model of the register map and the shadows. It
checks the reset values, the read/write masks and configuration outputs, zero wait states, every
refusal listed above, shadow read-back, the CODE request decode, the commit sequence with refusals
while copying and a compile that outlasts the copy, the slot contents through the ``ugr_seq`` and
``ugr_llr`` read ports, the slot rotation over 12 commits under random admissions and completions, the
swap rule (no swap while a job of the draining epoch is live), DRAIN and RETIRED, a compile error, the
counters with several events per cycle and saturation, the interrupts, the channel commands and status,
the history clear pulse and busy bit against a behavioural ``ugr_track``, every counter of both
statistics windows and a die clear through each window against a behavioural ``ugr_verify`` that drives
random data outside the latency cycle, and a reset in the middle of a commit followed by an access in
the first cycle. LLR_PRIOR is written with random values, read back, refused and read without wait
states during a copy, and checked after every commit through ``regs_llr_prior``, which must hold its
old value one cycle after the read and show A[prior + 1] of the slot the next cycle. A behavioural
``ugr_xor`` keeps the slot state, applies the open and close pulses and checks that each falls in the
access cycle of its write. Against it the testbench checks the reset values, the open of every slot
with N from 1 to 31 and the bits above N ignored, the generation read back and its wrap after 16
openings, refusals of an open, ready or broken slot, of a free slot with live jobs or a bind in the
access cycle and of N = 0, close masks, writes to STRIPE_STATUS refused, random slot states read back
in the field positions of the interface chapter, and an open during a commit copy. A behavioural
``ugr_intake`` registers the requests presented at the ports and sets a slot's held bit when one of
them names the slot's next generation. Against it the testbench refuses an open when a MEMBER, PARITY
or TARGET request of the next generation was presented in the cycle before the access cycle, alone or
also two cycles before or in the access cycle, and accepts it when the request was presented two cycles
before only or in the access cycle only, when it names the present or a later generation, when its role
is NONE or when it names another slot. A target and a member of opening 0 held through 15 openings of
their slot refuse the 16th, which leaves the slot free at generation 15, and once both are gone the
open returns 0. ERR_STRIPE and STRIPE_ERROR are checked with pulses in consecutive and separate cycles.
With a behavioural ``ugr_intake`` channel state it checks that a quiesce or abort raises CHAN_IDLE when
the channel is idle, already quiescing or not, and not while it is busy, and that the cause follows
when a busy quiescing channel becomes idle. One directed sequence admits a job in the swap cycle and
reads RETIRED in the swap cycle and in each of the three cycles after it, and DRAIN in each of those
three cycles, in seven rounds of two commits each.

A behavioural ``ugr_cal`` raises busy and clear_busy one to four cycles after the request pulses,
writes random fitted rows into the LLR shadow during an apply, keeps the sample counts and records
set by the testbench and returns histogram bins one to six cycles after a random ready, with random
data in every other cycle. Against it the testbench checks the reset values of every calibration
register and of ``regs_cal_cfg``, the fields and reserved bits of CAL_CTRL, CAL_SCALE and CAL_MIN and
their outputs, W below 16 and a zero CAL_MIN refused, writes to CAL_STATUS, CAL_RECORD and the CAL_BIN
window refused, CAL_STATUS, CAL_SAMPLES and CAL_RECORD in the field positions of the interface chapter,
the clear of both sample counts by a CAL_SAMPLES write, ``regs_cal_shadow_soft_cfg`` against LLR_CFG,
44 bin reads with their wait states (3 to 40) and request fields, and zero masks that send nothing. In
four applies it checks busy in the first access after the write, with a busy delay of one and of four
cycles, the refusal of CAL_APPLY, CAL_CLEAR, COMMIT and writes to the LLR window, LLR_CFG and LLR_PRIOR,
RETRY and CAL_SCALE writes accepted, LLR window reads of the other page types meanwhile, and the
fitted rows read back over the LLR window. Two clears check clear_busy in the first access, a second
clear and an apply refused, an LLR write accepted and the cleared records. An apply is refused and a
clear accepted during a commit copy, and an apply is accepted while a commit waits for its draining
epoch, after which the slot of that commit is checked. The calibration registers are checked again
after the reset in mid-commit.

The testbench ``ugr_regs_code_tb`` (``dv/regs/regs_code.f``) joins ``ugr_regs`` and ``ugr_code`` as
``ugr_top`` does, with no job in flight, and times commits from the edge that takes the COMMIT write
to the first edge with COMMIT_STATUS.busy low. Whether a commit compiles is predicted from the skip
rule of the interface chapter. The run covers the first commits after reset, a CODE_MS write of the
value held, a CODE window write, two refused commits with a min-sum limit of 0 and writes outside the
CODE shadow.

========================  =====  =============================================================
make target               Seeds  Result
========================  =====  =============================================================
``test-bench-regs``       1 2 3  pass, run again after the merge of the stripe refusal and the
                                 calibration registers
``test-bench-regs_code``  1 2 3  pass, 2,677 cycles for a commit that compiles the default
                                 code and 132 for one that skips the compile
``synth UNIT=ugr_regs``   none   15,474 cells, setup slack +499 ps and hold slack +70 ps at
                                 the slow corner, worst path ``apb_pwdata`` to
                                 ``regs_xor_open_valid`` between the port delays, run before
                                 the calibration registers were added
``gate UNIT=ugr_regs``    1      pass on the netlist of that synthesis, 30 of 30 outputs equal
                                 to the RTL run over all 51,372 cycles and the window from the
                                 reset in mid-commit, run before the calibration registers
                                 were added
========================  =====  =============================================================

The unit runs in every top-level test, and the Formal verification chapter gives the SymbiYosys
proofs of its epoch handover.
