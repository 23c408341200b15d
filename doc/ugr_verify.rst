ugr_verify
==========

ugr_verify checks every converged decode before its data may leave the block. It takes one decoded
codeword at a time from the drain streams of the two ugr_bf decode engines and of ugr_ms, two
columns per cycle, recomputes the syndrome with its own column lists and rotators, computes the
CRC-32C of bytes 0 to 4,123, and copies the information columns into an output slot of ugr_out. It
then gives ugr_seq a verdict with the tag, the two check results and the output slot. The rules of
the checks are those of the chapter Algorithms, section Verification. The unit also keeps the
per-die statistics of the chapter Interface, section Statistics.

Sources: ``ugr_verify`` (arbitration, slot claim, pipeline control, verdict queue),
``ugr_verify_syndrome``, ``ugr_verify_crc`` and ``ugr_verify_stats``. The verdict queue is an
instance of the flop FIFO ``ugr_fifo`` with two entries. The bound checkers are ``ugr_verify_chk``,
``ugr_verify_stats_chk`` and ``ugr_fifo_chk``, each armed by ``ugr_chk_arm``.

Codeword selection
------------------

The unit has three inputs: decode engines 0 and 1 of ugr_bf (inputs 0 and 1) and ugr_ms (input 2).
Between codewords the unit is idle, and it starts the next one in a cycle where at least one input
shows a valid pair, an output slot is free and fewer than two verdicts are owed (started codewords
whose verdict has not been taken). Among the valid inputs it picks the one with the oldest age, and
the lower input when two ages are equal. In the same cycle it claims the lowest free slot with a
one-cycle pulse on ``verify_out_alloc_*``. From the next cycle the ready of the picked input
(``verify_bf_dec_ready`` or ``verify_ms_dec_ready``) is high and the others are low, and every pair is
taken as it arrives, so a codeword of C columns takes ceil(C / 2) + 1 cycles (74 at C = 145). The
input after its ``last`` pair is released, and the next codeword can be picked in the following
cycle. The ugr_ms drain has the same format and the same verdict rules as the ugr_bf drains.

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

Statistics
----------

The 8 x 16 counters of 32 bits are flops with a write enable per die, not a RAM behind the wrappers.
The update pipeline and a register read each need a read port in the same cycle, the array is no
larger than the 4,096 bits that the wrappers keep in flops anyway, and the reset must clear every
counter without a walk, so the unit needs no post-reset initialization.

An event on ``seq_verify_stat_*`` and a request on ``regs_verify_stat_*`` are registered (stage 1).
In stage 1 the event reads the 16 counters of its die, and in stage 2 the new values are computed and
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
requests that match the taken pair, the oldest waiting codeword first among all three inputs, a
claim of a free slot in a cycle before the first pair and never during a codeword, writes only to
the claimed slot and only for pairs 0 to 64, one verdict per codeword with the tags in order, no
more queued verdicts than owed ones, and a known status on every statistics event.
``ugr_verify_stats_chk`` keeps its own count of completions per die, with clears in arrival order,
and asserts that CODEWORDS equals it two cycles later, so no update is lost. While CODEWORDS is
below saturation it also asserts that the status counters add up to CODEWORDS and the histogram bins
to the decoded statuses, and it asserts that CORR_MAX never exceeds CORR_SUM.

Verification
------------

The unit testbench ``dv/verify`` (``tb_verify``) feeds 60 codewords on all three inputs with random gaps
and random verdict backpressure, models the column-list port and the output slots, and releases each
slot some time after its verdict. Its codes have random information circulants and one circulant of
shift 0 per parity column, so it can encode in the testbench. Codewords are good, have a bad stored
CRC but a zero syndrome, or carry a flipped bit in the information, parity, CRC field or last CRC
byte. Expected results come from a bit-serial syndrome and a bit-serial CRC-32C in the testbench,
which is first checked against the standard check value 0xE3069283 of the string "123456789", and
some codewords start with that string. Every verdict is compared, and every information column of
the output slot is compared with the codeword. At every slot claim the testbench works out the
oldest waiting input itself and checks that the codeword then taken comes from it.

The statistics are checked against a reference in the testbench that applies, at each clock edge, a
read before the edge, then a clear, then the update of that cycle. Random events, often back to back
on one die, are mixed with random reads and clears, some of them of the die being updated in the
same cycle, and every read is compared two cycles after its request. Corrected-bit counts of 65,535
are then sent to one die until CORR_SUM saturates, every counter of every die is read back after each
phase, and a reset is applied in the middle of event traffic with a read in its first cycle after
it.

=====================================  =========================================================
make target                            Result
=====================================  =========================================================
``test-bench-verify``, seeds 1 to 3    pass, 60 verdicts, 7,740 slot columns and 60 starts in age
                                       order each, about 80,300 statistics events, 1,200 clears
                                       and 5,300 reads compared each
``lint`` (Verilator -Wall, slang)      clean with the unit's checkers
``elab`` (Yosys)                       no latch, loop, undriven or multiply driven net
=====================================  =========================================================

No property of this unit has a formal proof, and no gate-level run has been made of it. The
explicit flop enables added after commit 8dacb1e are proved equivalent to that commit (chapter
Formal verification, section Equivalence after a split). The verdict queue on ``ugr_fifo`` is
proved equivalent to commit 3e0a2b2 by ``dv/formal/equiv.sh verify`` on the flattened unit, in 146
of 146 partitions.
