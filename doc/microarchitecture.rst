Microarchitecture
=================

Ugra-LDPC is built from the thirteen units below, which pass packed structs from ``ugr_pkg`` over
valid/ready or valid-only interfaces. ``ugr_top`` also holds the reset synchronizer
``ugr_reset_sync``. Every unit-to-unit interface follows the rules below. The port lists are in
the unit sources, ``ugr_top`` connects them by name, and the internals of each unit are described in
its own chapter.

Units
-----

==============  ==========================================================================
Unit            Role
==============  ==========================================================================
ugr_regs        APB4 registers, RETRY and LLR tables (shadow and three slots), commit and
                epochs, live counts per slot, interrupts, error counters
ugr_intake      request ports, 64-entry tag table, admission with plane reservation,
                channel enable, quiesce, abort and flush
ugr_seq         job contexts, escalation, age order, read issue and cancel, decoder
                dispatch, completion records
ugr_track       read-level history and valley estimator
ugr_sbuf        sense buffer, segment free list, line assembly, strobe merge
ugr_llr         hard read path with bit counts and erased detection, region to LLR mapping
ugr_code        CODE shadow, compile into slots, column and layer lists
ugr_bf          bit-flipping decoder: one load engine and two decode engines
ugr_ms          layered offset min-sum decoder
ugr_verify      syndrome recheck, CRC-32C, output slot fill
ugr_out         AXI4 write manager and per-channel completion queues
ugr_xor         stripe slots, accumulators, member checks, exact-rebuild stream
ugr_cal         online LLR calibration: sampling, region memory, histogram, row fit
==============  ==========================================================================

Conventions
-----------

A valid/ready interface transfers when both are high at a rising edge. valid, once high, stays high
with its payload stable until the transfer. A valid-only interface transfers whenever valid is high,
and the receiver must take it in that cycle. Every interface below is valid/ready unless it says
valid-only.

Ages are 7-bit admission numbers that increase by one per admission. Job a is older than job b when
``(b - a) mod 128`` is between 1 and 63. At most 64 jobs are live, so the comparison is exact.

After reset, ``top_init_done`` rises when ugr_regs, ugr_code, ugr_sbuf, ugr_track and ugr_cal have
finished their post-reset walks. Units that face a top-level port accept no transfer on it before then.

Admission
---------

``intake_seq_admit_*`` (valid-only, at most one per cycle) carries a ``job_t``. A normal admission also
pulses ``intake_regs_admit_valid`` with the captured slot in the cycle the epoch is captured, which
ugr_regs counts as a live job of that slot two cycles later, and ``intake_sbuf_reserve_valid`` with
``segs = ceil(C / 8)`` for the C of the active slot. ``sbuf_intake_free_segs`` is a register that
already reflects a reservation in the cycle after it. ugr_intake admits a normal job at most once every
three cycles, which keeps its decision path short and is far above the hard-path rate of one job per
218 cycles. A job that was aborted before admission is passed with ``aborted`` set, without a
reservation and without a live count, and ugr_seq completes it ABORTED with the epoch active at that
time.

``intake_abort_vec`` holds one bit per tag. A bit is set by an abort of the tag's channel while the tag
is in flight and cleared when the tag is freed. ``intake_seq_flush`` is a one-cycle pulse per channel
when firmware asks for a flush.

Reads and sense pages
---------------------

ugr_seq places at most one read per cycle into the four ``rd`` port registers and, when it places a
read, pulses ``seq_sbuf_read_*`` (valid-only) with the read id, the channel, the strobe count and the
number of columns C. The pulse comes no later than the ``rd`` handshake, so ugr_sbuf knows every read
before its first beat can arrive.

``sbuf_seq_plane_ready`` (a level, one bit per tag) is set once the segment map of the tag's
reservation has been filled, and is cleared in the cycle after ``seq_sbuf_release`` for the tag.
ugr_seq issues a read only for a tag whose bit is set, so every page lands on a filled map and the
sense ports never wait for a fill, whatever the tR. The bit is clear at every reservation.

ugr_sbuf reports the end of every read with ``sbuf_seq_read_end_*`` (valid-only, at most one per
channel per cycle). The end of a read is the end (tlast) of the page with strobe index N - 1, or a
cancel marker. The result is READ_OK when every page had the expected strobe index and exactly C x 4
beats, READ_CANCELLED for a marker, and READ_MALFORMED otherwise. READ_OK is reported only after the
last line of the read has been written, so a decoder read issued after the event returns the new data.
Beats of a page whose tag has its abort bit set are discarded, and the read still ends as above.

A page whose read id does not match the tag's outstanding read, or whose tag has no read outstanding,
is accepted and discarded, and ``sbuf_regs_stale`` pulses once for that page.

``seq_sbuf_flush`` (valid-only pulse per channel) makes ugr_sbuf forget every outstanding read of the
channel without a read-end event and discard every beat of the channel up to and including the next
flush marker. ``sbuf_seq_flush_done`` pulses when that marker arrives. ugr_seq treats the channel's
reads as ended at the flush, sends a FLUSH request on the channel's ``rd`` port, and issues no read on
the channel until ``flush_done``. ugr_seq does this on its own for every channel when
``top_init_done`` first rises.

``seq_sbuf_release_*`` (valid-only) frees every segment and soft slot of a tag. ugr_sbuf frees them
once the tag's queued line writes have drained. ugr_seq releases a tag when it sends the job's
completion command, after its last read has ended and its last decode has finished.

Hard plane reads
----------------

The ugr_bf load engine requests column pairs of a tag's plane with ``bf_sbuf_rd_*`` in order from pair
0 with ``first`` set to the last pair with ``last`` set, and ``cols_valid`` marking the columns below C.
ugr_sbuf returns the lines on ``sbuf_llr_rd_*`` (valid-only) in request order after a variable delay,
and ugr_llr passes them to ``llr_bf_pair_*`` (valid-only) after a fixed delay. ugr_llr counts the ones
of the valid columns and, after the last pair and before the next page's first pair, gives
``llr_bf_count_*`` (valid-only) with the ones count and the erased flag (zero count at or below
``regs_llr_erased_thresh``).

Decoders
--------

``seq_bf_req_*`` starts a hard decode of the tag's plane with the code of ``slot``. ``erase_check`` is
set in stage H. ``bf_seq_result_*`` returns one ``dec_result_t`` per request, in any order across
requests. A result that is converged and neither erased nor aborted is followed by a drain of the
decoded codeword on the engine's ``bf_verify_dec_*`` stream, pair 0 to the last pair, with ``last`` on
the last pair. ugr_seq then waits for the verifier's verdict for that tag.

ugr_bf drops a job whose abort bit is set at its next pass boundary and reports it aborted, with zero
iterations. The corrected bits of an aborted result count the bits changed so far, and ugr_seq ignores
them. An erased result has converged clear and still carries the load syndrome weight and the ones
count. A drain starts only after its result has been taken, and a clean codeword, which needs no
decode engine, drains on whichever stream is idle.

Column lists
------------

Each consumer has its own read port into ugr_code. A request (valid-only) with a slot and a pair
index returns the lists of columns 2 x pair and 2 x pair + 1 exactly ``CODE_LIST_LATENCY`` cycles
later. A column's list holds its circulants in increasing row order from entry 0 up, followed by
invalid (all-zero) entries. Entries of columns at or beyond C are invalid. ``code_slot_cfg`` holds
the settings of each slot. It changes only for the slot being compiled, which never has a live job.

``regs_code_shadow_*`` carries decoded shadow reads and writes from ugr_regs. A read returns
``code_regs_shadow_rdata`` with ``rvalid`` one cycle after the request transfer for a settings
register and two cycles after it for a matrix entry, and only one access is outstanding at a time. A
compile request that arrives during a shadow access waits until the access ends.
``regs_code_compile_valid`` (valid-only pulse) starts a compile into a slot, and
``code_regs_compile_done`` (valid-only pulse) ends it within 8,000 cycles with an error cause,
CODE_ERR_NONE on success.

Verification and output
-----------------------

ugr_verify takes one codeword at a time from the decode streams. Between codewords it picks, among
streams whose first pair is waiting, the one with the oldest age. Before taking the first pair it
claims a free output slot (``verify_out_alloc_*``, valid-only, from the slots marked in
``out_verify_slot_free``), writes the information columns into it with ``verify_out_wr_*``
(valid-only), and then gives ``verify_seq_verdict_*`` with the slot. The claim comes in the cycle
before the first pair is taken, the verdict six cycles after the last pair, and at most two verdicts
are owed at a time. Every ``dec_pair_t`` of a drain carries the decoder's ``converged`` bit, and a
rebuild stream has it set. The verdict (``verdict_t``) carries the two check results and one
``success`` bit, set when the drain converged and both checks passed, and ugr_seq and ugr_xor decide
from ``success`` alone.

``seq_out_cmd_*`` hands a finished job to ugr_out. With ``write_data`` set, ugr_out writes the slot to
DRAM, frees the slot once the read of its last column has been issued, and queues the completion on
the job's channel after the job's last write response. With ``slot_valid`` set and ``write_data``
clear, the slot is freed at once. Without data the completion is queued at once. When a completion is
queued for an admitted job, ``out_regs_live_dec_*`` (valid-only) names the job's epoch slot. At the
completion handshake, ``out_intake_tag_free`` (valid-only, one bit per tag) frees the tag in the same
cycle, so a request with that tag accepted from the next cycle on starts a new job.

Tables and events
-----------------

``seq_regs_retry_*`` (valid-only) reads row ``row`` of the RETRY table of a slot and page type, and
``regs_seq_retry_offsets`` holds the offsets ``RETRY_RD_LATENCY`` cycles later. The row counts, soft
settings and timeouts are static outputs of ugr_regs. The error and status inputs of ugr_regs are
one-cycle pulses per event, one bit per channel where they are vectors, except
``seq_regs_chan_synced``, ``intake_regs_chan_state`` and ``track_regs_clear_busy``, which are levels.

Level tracking
--------------

``seq_track_lookup_*`` carries a ``hist_lookup_t`` for a job's stage H, and
``track_seq_lookup_rsp_*`` (valid-only) returns one ``hist_rsp_t`` per lookup, in lookup order.
``seq_track_update_*`` carries a ``hist_update_t`` after a RETRY or SOFT verdict. ugr_track accepts
at most one lookup or update per cycle, an update before a lookup offered in the same cycle, and
applies them in acceptance order (chapter Algorithms, section Read-level history).

``seq_track_observe_*`` (valid-only) gives one ``est_observe_t`` per observation of the valley
estimator, with ``first`` set on the job's first observation (the stage-H one unless that read
failed), which discards what the tag held before. ``seq_track_est_*`` asks for the estimate of a tag
with its epoch slot and page type, and ``track_seq_est_rsp_*`` (valid-only) returns one
``est_rsp_t`` per request, in request order. ugr_seq never offers the request of a tag in the cycle
of an observation of that tag, and ugr_track counts every observation given before the cycle in
which it accepts the request. An accepted lookup also empties the observations held for its tag, so
a job that gives none is estimated at zero offsets. ugr_track reads ``regs_track_group_shift``,
``regs_track_est_cfg`` and the C of ``code_slot_cfg``. A clear (``regs_track_clear``, valid-only
pulse) walks the 1,024 sets while ``track_regs_clear_busy`` is high. Lookups during the walk miss
and updates are dropped. The post-reset walk is the same clear and ends with ``track_init_done``.

Soft slots and strobe merge
---------------------------

ugr_sbuf shows the free soft slots in ``sbuf_seq_slot_free`` (a level, one bit per slot). ugr_seq
grants a free slot to the oldest job waiting for one with ``seq_sbuf_slot_claim_*`` (valid-only, a
``soft_claim_t``), and the bit is clear from the next cycle. A read whose ``sbuf_read_t.to_soft`` is
set is a strobe read. Page k of it is merged into the d words of ``soft_slot`` against the h lines
of the tag's plane, and its read-end event comes after the last merge write. ``ms_sbuf_slot_release_*``
(valid-only) frees a slot once the ugr_ms load has read its last column, and ``seq_sbuf_release``
frees the slot of a tag together with its segments at any terminal transition. Free and held slots
always add up to four.

Soft load and the LLR table
---------------------------

ugr_ms reads a column of a soft job with ``ms_sbuf_soft_rd_*`` (a ``soft_rd_req_t``), columns 0 to
C - 1 in order with ``last`` on column C - 1. ugr_sbuf returns the h line and the d word of the column
on ``sbuf_llr_soft_rsp_*`` (valid-only, a ``soft_rd_rsp_t``) in request order after a variable delay.
Bits 2l + 1 and 2l of ``diff`` are the d of lane l. Soft reads share the general banks with the hard
plane reads of ugr_bf, and ugr_sbuf serves at most one request of each kind per cycle.

Before the first soft read of a load, ugr_ms sends ``ms_llr_table_*`` (valid-only, an
``llr_rd_req_t`` with the job's slot, page type and bucket), at least ``LLR_RD_LATENCY + 1`` cycles
ahead. ugr_llr forwards it on ``llr_regs_table_*`` (valid-only) and holds the row that returns until
the next request. It maps every lane's region {h, d} through that row and passes the column to
``llr_ms_col_*`` (valid-only, a ``soft_col_t``) after a fixed delay.

Min-sum decoder
---------------

``seq_ms_req_*`` starts a soft decode with an ``ms_req_t``. ``ms_seq_result_*`` returns one
``dec_result_t`` per request, in request order, with ``clean``, ``erased``, ``syndrome_weight`` and
``ones`` zero. A result that is converged and not aborted is followed by a drain on
``ms_verify_dec_*``, two columns per cycle as the ugr_bf drains are, and ugr_seq then waits for the
verdict. ugr_ms reads its layer list with ``ms_code_layer_*`` (valid-only, a ``code_layer_req_t``),
which returns ``code_ms_layer`` (a ``layer_slot_t``) exactly ``CODE_LIST_LATENCY`` cycles later. A
slot's list has ``code_slot_cfg.ms_slots`` entries, the layers in order 0 to R - 1, each with
``layer_first`` on its first entry and ``layer_last`` on its last. A block row without circulants
has no entry. ``circ[0]`` of an entry holds an even column and ``circ[1]`` an odd one, either may be
invalid, and at least one is valid. ugr_ms drops a job whose abort bit is set at its next layer
boundary.

Statistics
----------

In the cycle after the handshake of every completion command, ugr_seq pulses ``seq_verify_stat_*``
(valid-only, a ``stat_event_t``) with the job's die and reported fields. ugr_regs reads or clears
the counters of a die with ``regs_verify_stat_*`` (valid-only, a ``stat_req_t``), and
``verify_regs_stat_rdata`` holds the counter ``STAT_RD_LATENCY`` cycles later.

Stripe slots
------------

ugr_xor holds the four stripe slots and shows them in ``xor_slot_status`` (a ``stripe_status_vec_t``
level). A change made by an event is visible in the cycle after the event.

ugr_regs decides STRIPE_OPEN and STRIPE_CLOSE from ``xor_slot_status`` in the access cycle and sends
``regs_xor_open_*`` (valid-only, a ``stripe_open_t``) and ``regs_xor_close`` (valid-only, one bit per
slot). A close and an open of one slot never come in the same cycle.

At the acceptance of a request with a role, ugr_intake decides binding and target recording from
``xor_slot_status``, covering its own binds of the cycle before, and pulses ``intake_xor_bind_*``
(valid-only, a ``stripe_bind_t``) for a bound job. A TARGET is bound only when it is recorded, and its
bind records it. ugr_intake passes over a recorded target in admission until its slot's state is ready,
broken or free. A target refused at acceptance, or whose slot is broken or free when it leaves the
wait, is passed to ugr_seq with ``job_t.stripe_refused`` set and no reservation or live count, as a
job aborted before admission is. A target whose slot is ready with no failed member is admitted with
``job_t.rebuild`` set and no plane reservation.

ugr_seq sets ``stripe.member`` in every decode request of a member, and ``stripe.crc_zero_page`` for
a PARITY job that is bound with an even N, which ugr_seq reads from ``xor_slot_status`` and
``xor_seq_bound`` (one bit per tag, a level). The decoders carry ``stripe`` into every
``dec_pair_t`` of the drain. The final decode of a member that does not converge is always the
stage-S decode of ugr_ms, so only ``ms_req_t`` has ``drain_always``, which ugr_seq sets on the
stage-S request of a member and with which ugr_ms drains the result whether or not it converged.
ugr_verify forwards every pair of a drain with ``stripe.member`` set on ``verify_xor_pair_*``
(valid-only, a ``dec_pair_t``) in the cycle it takes the pair, and ugr_xor checks the member at pair
0 and answers on ``xor_seq_check_*`` (valid-only, a ``stripe_check_t``) no later than the member's
verdict. ugr_xor counts the member when ugr_seq takes its verdict on ``verify_seq_verdict``, as
failed when the verdict's ``success`` is clear.

When ugr_seq sends the completion command of a job with a role, it pulses ``seq_xor_end_*``
(valid-only, a ``stripe_end_t``), with ``break_slot`` set for a member that ends ERASED or without a final
decode. ugr_xor ignores it for a tag that is not bound, and otherwise breaks an open slot when asked,
lowers the live count and frees the slot when the tag is its target.

For an admitted target ugr_seq compares the C of its epoch with ``xor_slot_status.cols``. A rebuild is
requested on ``seq_xor_rebuild_*`` (valid/ready, a ``rebuild_req_t``), and ugr_xor streams the
accumulator on ``xor_verify_dec_*`` (valid/ready, a ``dec_pair_t`` with ``stripe`` zero) in the format
of the decoder drains. ugr_verify takes that stream as its fourth input.

A parity-assisted decode has ``assist`` set in its ``ms_req_t``, with the stripe slot and
``prior = min(m, 4) - 1``, and ugr_ms copies it into its ``ms_llr_table_*`` request. ugr_llr forwards
it to ugr_regs, which returns A on ``regs_llr_prior`` with the table row, and reads the accumulator
column of every soft column with ``llr_xor_rd_*`` (valid-only, a ``xor_rd_req_t``). The column returns on
``xor_llr_rd_data`` exactly ``XOR_RD_LATENCY`` cycles later.

``seq_regs_stripe_error`` (valid-only) pulses with every completion command whose completion carries
stripe_error.

Online calibration
------------------

ugr_cal observes the soft decodes without holding any of them back. It watches the handshakes and
valid-only outputs of other units and has no ready of its own on them.

=========================  ==========  ==========================================================
Signal                     Peer        Use
=========================  ==========  ==========================================================
``seq_ms_req_*``           ugr_seq     the load handshake with ``ms_seq_req_ready``, which
                                       samples the job, with P and step from
                                       ``regs_seq_soft_cfg``
``llr_cal_col_*``          ugr_llr     tag, column, h line and d word of every soft column, in
                                       the cycle of the matching ``llr_ms_col``
``verify_cal_pair_*``      ugr_verify  every pair taken from a decoder input, in the cycle it is
                                       taken
``verify_seq_verdict_*``   ugr_verify  the verdict of the sampled tag, read at its valid
``seq_out_cmd_*``          ugr_seq     a completion command that ends a sample with no drain
``cal_seq_calibrated_*``   ugr_seq     tag of an added sample, in the cycle after its verdict
``regs_cal_*``             ugr_regs    live settings, CAL_APPLY, CAL_CLEAR and CAL_SAMPLES
                                       writes, bin reads, the shadow P and step
``cal_regs_*``             ugr_regs    status, records, bin read data and fitted rows for the
                                       LLR shadow
=========================  ==========  ==========================================================

A sample holds the regions of its tag's columns in the region memory (two ``ugr_ram_sp`` of 75 and
74 words of 768 bits, split by column parity) from its load until the last pair of its drain. The
counts of the drain wait for the verdict in flops and are then added to the histogram, one
``ugr_ram_1r1w`` of 32 rows of 512 bits, by a read-modify-write of the row. ugr_regs accepts every
fitted row on ``cal_regs_llr_wr_*`` and keeps APB writes to the LLR shadow and the commit copy away
from an apply by its refusals. A bin read of the CAL_BIN window is valid/ready, and its data comes
with ``cal_regs_bin_rvalid`` two cycles after the read is taken. The post-reset clear of the 32 rows
ends with ``cal_init_done``.
