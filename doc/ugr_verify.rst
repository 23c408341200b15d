ugr_verify
==========

ugr_verify checks every drained decode before its data may leave the block. It takes one codeword
at a time from the drain streams of the two ugr_bf decode engines, of ugr_ms and of the ugr_xor
rebuild, two columns per cycle, recomputes the syndrome with its own column lists and rotators,
computes the CRC-32C of bytes 0 to 4,123, and copies the information columns into an output slot of
ugr_out. It then gives ugr_seq a verdict with the tag, the two check results, one success bit and
the output slot.
The rules of the checks are those of the chapter Algorithms, section Verification. Every pair of a
stripe member is passed on to ugr_xor as it is taken, and every pair of a decoder drain to ugr_cal.
The unit also keeps the per-die statistics of the chapter Interface, section Statistics.

Sources: ``ugr_verify`` (arbitration, slot claim, pipeline control, verdict queue),
``ugr_verify_syndrome``, ``ugr_verify_crc`` and ``ugr_verify_stats``. The verdict queue is an
instance of the flop FIFO ``ugr_fifo`` with two entries. The bound checkers are ``ugr_verify_chk``,
``ugr_verify_stats_chk`` and ``ugr_fifo_chk``, each armed by ``ugr_chk_arm``.

Codeword selection
------------------

The unit has four inputs: decode engines 0 and 1 of ugr_bf (inputs 0 and 1), ugr_ms (input 2) and
the rebuild stream of ugr_xor (input 3, ``xor_verify_dec_*``). Inputs 0 to 2 are the decoder
inputs. Between codewords the unit is idle, and it starts the next one in a cycle where an input may
start, an output slot is free and fewer than two verdicts are owed (started codewords whose verdict
has not been taken). Among the valid decoder inputs it picks the one with the oldest age, and the
lower input when two ages are equal. In the same cycle it claims the lowest free slot with a
one-cycle pulse on ``verify_out_alloc_*``. From the next cycle the ready of the picked input is high
and the others are low, and every pair is taken as it arrives, so a codeword of C columns takes
ceil(C / 2) + 1 cycles (74 at C = 145). The input after its ``last`` pair is released, and the next
codeword can be picked in the following cycle. The ugr_ms drain and the rebuild stream have the same
format and the same verdict rules as the ugr_bf drains.

A rebuild is picked instead of the decoder inputs when no decoder input is valid, or when its first
pair has been waiting for ``REBUILD_WAIT_MAX`` = 256 cycles. A 9-bit counter counts the cycles in
which the first pair of a rebuild is valid and not started, saturates at 256 and clears when the
rebuild starts or its input is not valid. The age of a rebuild plays no part in the choice.

At most one rebuild holds an output slot. The slot claimed for a rebuild is recorded, and no other
rebuild may start until ``out_verify_slot_free`` shows that slot free again, which ugr_out does
only after the verdict. ugr_out shows a claim from the cycle after it, so the record is
released in the cycle after the slot is seen free. A held rebuild does not stop the decoder inputs,
and its wait counter keeps running, so it starts as soon as the hold ends.

=========================  ========================================================================
Port                       Use
=========================  ========================================================================
``xor_verify_dec_valid``   first or next pair of a rebuild, ``stripe`` zero, ``converged`` set
``xor_verify_dec``         ``dec_pair_t`` in the format of the decoder drains
``verify_xor_dec_ready``   high while the rebuild is the active input
``verify_xor_pair_valid``  a pair of a drain with ``stripe.member`` set is taken in this cycle
``verify_xor_pair``        that pair (``dec_pair_t``), valid only with ``verify_xor_pair_valid``
``verify_cal_pair_valid``  a pair of a decoder input (0 to 2) is taken in this cycle
``verify_cal_pair``        that pair (``dec_pair_t``), valid only with ``verify_cal_pair_valid``
=========================  ========================================================================

Stripe members
--------------

The decoders carry ``pair_stripe_t`` in every pair of a drain. When ``stripe.member`` is set, the
pair goes out on ``verify_xor_pair_*`` in the cycle it is taken, with every field as it came in,
whether the codeword later passes or fails. The output comes from the input multiplexer without a
register, so ugr_xor sees each pair in the cycle it is taken. A member
drain whose decode did not converge is verified like any other, and its verdict has ``success``
clear.

Calibration pairs
-----------------

Every pair taken from a decoder input goes out on ``verify_cal_pair_*`` in the same cycle and from
the same multiplexer as the member pairs, whatever its stripe flags and whether the codeword later
passes or fails. Pairs of the rebuild input are not passed, since a rebuild is never a soft load.
ugr_cal keeps only the pairs of the tag it has sampled and reads the verdict of that tag itself.

Verdict
-------

Every pair of a drain carries the decoder's ``converged`` bit for its codeword. ugr_bf drains only
converged decodes and sets it on every pair, ugr_ms copies the converged bit of the result, and a
rebuild of ugr_xor counts as converged. The bit of the last pair is registered in stage 1 and held
with the tag and output slot of the verdict, and the success bit is formed as the verdict is pushed.
ugr_seq and ugr_xor read only ``success``, so the outcome of a codeword is decided here once.

===============  ==================================================================================
Field            Meaning
===============  ==================================================================================
``tag``          job tag of the codeword
``syndrome_ok``  the recomputed syndrome is zero
``crc_ok``       the CRC-32C of bytes 0 to 4,123 equals the stored CRC
``success``      the drain converged, ``syndrome_ok`` and ``crc_ok``
``out_slot``     output slot holding the information columns
===============  ==================================================================================

Pipeline
--------

=====  =========================================================================================
Stage  Work
=====  =========================================================================================
0      pair taken, column-list request for {slot, pair} on ``verify_code_*``
1      pair registered, pairs 0 to 64 written to the output slot, CRC data terms started
2      column lists returned, every listed circulant rotates its column into check order,
       CRC state updated
3      rotated columns added (XOR) into their syndrome rows, the first pair of a codeword
       replaces the rows instead
4      after the last pair, each syndrome row reduced to a nonzero flag
5      verdict pushed into the queue, presented to ugr_seq from the next cycle
=====  =========================================================================================

A verdict is therefore presented 6 cycles after the last pair is taken when the queue is empty. The
queue holds two verdicts, and the start rule above keeps it from overflowing, so a stalled
``seq_verify_verdict_ready`` holds up at most one more codeword. Verdicts leave in the order the
codewords were taken.

Output slot writes
------------------

Pairs 0 to 63 are written with both columns valid and pair 64 with column 128 only
(``cols_valid`` = 01). Parity pairs are not written. The data is written as it arrives, whatever the
verdict, so ugr_seq decides from the verdict whether the slot is sent or freed.

Syndrome
--------

Column c of a pair enters row r of a circulant with shift s as the column rotated down by s (lane i
takes lane (i + s) mod 256). Each of the ten circulants of a pair has its own 256-bit rotator, and the
rotated columns and one-hot row selects are registered before the accumulation. A circulant counts
only when its list entry is valid and the stream marks its column valid. The twenty 256-bit
syndrome rows are flops. Rows that no circulant touches stay zero, so R needs no further use.

CRC
---

The CRC is computed 512 bits per cycle. For a block b of 512 bits the new state is M(state) XOR D(b),
where M is the effect of 512 zero bits on the state and D is the CRC of the block from a zero state.
Both are GF(2) matrices computed at elaboration from the polynomial, so the logic is fixed XOR
trees. D is split into four 128-bit partial terms in stage 1, which are combined with M(state) in
stage 2, so only a 32-bit update closes a loop. The first pair uses M of the all-ones initial value,
a constant. Pair 64 holds only 28 bytes of the CRC range (bytes 4,096 to 4,123), so its bytes are
placed at the end of the block, where leading zeros leave D unchanged, and the state is advanced by
the matrix of 224 zero bits instead of 512. One cycle later the complemented state is compared with
lanes 224 to 255 of column 128, the stored CRC.

A bound PARITY page of an even member count arrives with ``stripe.crc_zero_page`` set. Its stored
CRC is the XOR of an even number of data CRCs, which equals the CRC of its own bytes XOR
``CRC_ZERO_PAGE`` (0xC382593F, the CRC-32C of 4,124 zero bytes). The flag is registered with the
pair in stage 1, and the constant is XORed into the stored value as it is captured, so the compare
itself is unchanged.

Statistics
----------

The 8 x 17 counters of 32 bits are flops with a write enable per die, not a RAM behind the wrappers.
The update pipeline and a register read each need a read port in the same cycle, the array of
4,352 bits is close to what the wrappers keep in flops anyway, and the reset must clear every
counter without a walk, so the unit needs no post-reset initialization. Counter 16 counts status
PARITY (``UGR_STAT_PARITY``), and a PARITY completion adds only to it and to CODEWORDS. The
counter index of ``stat_req_t`` is 5 bits wide, and an index of 17 or more reads zero.

An event on ``seq_verify_stat_*`` and a request on ``regs_verify_stat_*`` are registered (stage 1).
In stage 1 the event reads the 17 counters of its die, and in stage 2 the new values are computed and
written back. A request to clear a die is registered in the same way and writes zeros in stage 2.
The stage-1 read takes the value that the pipeline is about to write, so back-to-back updates of one
die are never lost.

======================================  ==============================================================
Case in stage 1                         Counters the event starts from
======================================  ==============================================================
clear of the same die in stage 1        zero (the clear arrived in the event's cycle and goes first)
update of the same die in stage 2       the values stage 2 writes
clear of the same die in stage 2        zero
otherwise                               the stored counters
======================================  ==============================================================

An update and a clear of different dies in stage 2 are both written. When both are for the same
die, the update is written, because it was computed from zero. A read request reads the counters
of its die in stage 1 with the same bypass from stage 2, selects the counter and registers it, so
``verify_regs_stat_rdata`` holds it ``STAT_RD_LATENCY`` = 2 cycles after the request and until the
next read. A read includes every update and clear presented before its own cycle and not an update
presented in the same cycle. ``code_slot_cfg`` is used only by the checker.

Checker
-------

``ugr_verify_chk`` asserts held input pairs and verdicts, at most one input taken per cycle, pairs
in order from 0 on one input with ``last`` exactly at pair ceil(C / 2) - 1 of the slot, list
requests that match the taken pair, the oldest waiting codeword first among the decoder inputs, a
claim of a free slot in a cycle before the first pair and never during a codeword, writes only to
the claimed slot and only for pairs 0 to 64, one verdict per codeword with the tags in order, a
success bit equal to the converged bit of the drain's last pair and both check results, no more
queued verdicts than owed ones, and a known status on every statistics event. For the rebuild input
it keeps its own wait count and slot record and asserts a zero ``stripe`` on the stream, a rebuild
started only with no decoder input valid or after 256 cycles of waiting, an overdue rebuild started
at the next claim unless a rebuild holds a slot, and no rebuild started while another holds its
slot. It also asserts that ``verify_xor_pair_valid`` is high exactly when a member pair is taken,
that ``verify_cal_pair_valid`` is high exactly when a pair of a decoder input is taken, and that
both forwarded pairs equal the taken one. ``ugr_verify_stats_chk`` keeps its own count of
completions per die, with clears in arrival order, and asserts that CODEWORDS equals it two cycles
later, so no update is lost. While CODEWORDS is below saturation it also asserts that the status
counters, PARITY included, add up to CODEWORDS and the histogram bins to the decoded statuses, and
it asserts that CORR_MAX never exceeds CORR_SUM.

Verification
------------

The unit testbench ``dv/verify`` (``tb_verify``) feeds 84 codewords on all four inputs, models the
column-list port and the output slots, and releases each slot some time after its verdict. The first
40 codewords come on random inputs with random gaps and random verdict backpressure. The last 20 (five
rebuilds and five codewords on each decoder input) are sent back to back once the first 40 have their
verdicts, so the decoder inputs keep first pairs waiting for far longer than 256 cycles, every
rebuild but the first waits for the slot of the one before, and each then starts overdue. The codes
have random information circulants and one circulant of shift 0 per parity column, so the testbench
can encode. Codewords are good, have a bad stored CRC but a zero syndrome, or carry a flipped bit in
the information, parity, CRC field or last CRC byte. Expected results come from a bit-serial
syndrome and a bit-serial CRC-32C in the testbench, which is first checked against the standard
check value 0xE3069283 of the string "123456789", and some codewords start with that string. Every
verdict is compared, and every information column of the output slot is compared with the codeword.

Decoder codewords carry random stripe flags, and about a third have ``crc_zero_page`` set. Their
stored CRC is the CRC of their bytes XOR the testbench's own CRC of 4,124 zero bytes, except one in
four that keep the plain CRC and must fail. Decoder codewords of index 3 modulo 7 drain with
``converged`` clear, and so does the first decoder codeword that passes both checks, while rebuilds
drain converged. Every verdict's ``success`` is compared with the converged bit and the two expected
check results, and the test fails unless a drain that did not converge passed both checks. At every
slot claim the testbench works out which input must start from its own wait count and slot record,
and otherwise from the oldest waiting decoder input, and checks that the codeword taken next comes
from it and that no claim is made with nothing allowed to start. It checks in every cycle that a
pair is forwarded to ugr_xor exactly when a member pair is taken, and to ugr_cal exactly when a
pair of a decoder input is taken, with every field equal. The test fails unless a rebuild started
with the decoders idle, one started ahead of a waiting decoder, one waited for the slot of another, a
member pair and a decoder pair were forwarded, and zero-page codewords passed and failed.

A last group of 24 codewords is sent once the first 60 have their verdicts. Four rebuilds are queued
on the rebuild input together, the way ugr_xor holds them, while hard codewords arrive on the
decoder inputs in pairs, one pair every 436 cycles (the rated rate of one codeword per 217.5 cycles).
A hard slot is released 129 to 199 cycles after its verdict, the time of its write beats. A rebuild
slot is released no earlier than 258 cycles after its verdict, in a cycle where one decoder
codeword streams and another waits, so the next rebuild is overdue by then and meets a waiting hard
codeword. The testbench records which stream takes each claimed slot and checks in every cycle that
at most one slot held by a rebuild is not yet released. It checks that every hard first pair of the
group starts within 256 cycles of being offered, which holds when each hard codeword waits for at
most the other codeword of its pair and one rebuild, and that all four rebuilds get their verdicts.
The group fails unless a rebuild of it started ahead of a waiting hard codeword and one waited for
the slot of another. Copies of the RTL altered by hand with the assertions compiled out failed
every seed: without the hold, on the count of slots held by rebuilds, and with a rebuild that
always wins, on the order of starts.

Copies of the RTL altered by hand, outside ``make mutants``, each failed seed 1. With the
assertions compiled out (``--no-assert``), the testbench alone failed a rebuild that is never
overdue, a rebuild that ignores the slot of another, and a forward of every taken pair. With the
assertions in, a copy without the zero-page term failed on its verdicts, and one that does not count
PARITY failed ``ugr_verify_stats_status_sum``.

The statistics are checked against a reference in the testbench that applies, at each clock edge, a
read before the edge, then a clear, then the update of that cycle. Random events of all eight
statuses, often back to back on one die, are mixed with random reads and clears, some of them of the
die being updated in the same cycle, and every read is compared two cycles after its request.
Corrected-bit counts of 65,535 are then sent to one die until CORR_SUM saturates, every counter of
every die is read back after each phase, and a reset is applied in the middle of event traffic with
a read in its first cycle after it.

=====================================  =========================================================
make target                            Result
=====================================  =========================================================
``test-bench-verify``, seeds 1 to 3    pass, 84 verdicts, 10,836 slot columns and 84 starts
                                       compared each, 19, 16 and 23 rebuilds (13 or 14 of them
                                       overdue), 2,778 to 3,633 cycles of a rebuild held, about
                                       2,370 to 2,660 member pairs forwarded, 17 to 21 zero-page
                                       codewords, 10 to 13 verdicts of drains that did not converge
                                       (1 to 3 of them passing both checks, with ``success``
                                       clear), about 80,300 statistics events, 1,200 clears and
                                       5,300 reads compared each. In the queued group the four
                                       rebuilds were served, three started ahead of a waiting hard
                                       codeword, and the longest hard first-pair wait was 126,
                                       143 and 149 cycles
``lint`` (Verilator -Wall, slang)      clean with the unit's checkers
``dv/scripts/elab.sh`` on the unit     no latch, loop, undriven or multiply driven net
``synth UNIT=ugr_verify`` on commit    160,088 cells, +658 ps setup and +72 ps hold slack at the
91ecf50                                slow corner
=====================================  =========================================================

The worst path of that synthesis runs from the age of a ugr_bf drain input through the selection to
``verify_out_alloc_valid``, a path between ports that the constraints give half the period. The
member forward follows at +806 ps, from a valid input to ``verify_xor_pair_valid``. Before the
rebuild input the unit gave +672 ps.

No property of this unit has a formal proof, and no gate-level run has been made of it. The proofs
below were made on the RTL before the rebuild input and have not been repeated. The
explicit flop enables added after commit 8dacb1e are proved equivalent to that commit (chapter
Formal verification, section Equivalence after a split). The verdict queue on ``ugr_fifo`` is
proved equivalent to commit 3e0a2b2 by ``dv/formal/equiv.sh verify`` on the flattened unit, in 146
of 146 partitions.
