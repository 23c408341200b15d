ugr_verify
==========

ugr_verify checks every converged decode before its data may leave the block. It takes one decoded
codeword at a time from the drain streams of ugr_bf, two columns per cycle, recomputes the syndrome
with its own column lists and rotators, computes the CRC-32C of bytes 0 to 4,123, and copies the
information columns into an output slot of ugr_out. It then gives ugr_seq a verdict with the tag, the
two check results and the output slot. The rules of the checks are those of the chapter Algorithms,
section Verification.

Sources: ``ugr_verify`` (arbitration, slot claim, pipeline control, verdict queue),
``ugr_verify_syndrome`` and ``ugr_verify_crc``. The bound checker is ``ugr_verify_chk``.

Codeword selection
------------------

Between codewords the unit is idle, and it starts the next one in a cycle where at least one input
shows a valid pair, an output slot is free and fewer than two verdicts are owed (started codewords
whose verdict has not been taken). Among the valid inputs it picks the one with the oldest age, and
the lower input when two ages are equal. In the same cycle it claims the lowest free slot with a
one-cycle pulse on ``verify_out_alloc_*``. From the next cycle ``verify_bf_dec_ready`` is high for the
picked input only, and every pair is taken as it arrives, so a codeword of C columns takes
ceil(C / 2) + 1 cycles (74 at C = 145). The input after its ``last`` pair is released, and the next
codeword can be picked in the following cycle.

The inputs are kept in arrays so that the ugr_ms drain can be added as a third input with the same
age rule.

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

Checker
-------

``ugr_verify_chk`` asserts held input pairs and verdicts, at most one input taken per cycle, pairs in
order from 0 on one input with ``last`` exactly at pair ceil(C / 2) - 1 of the slot, list requests
that match the taken pair, the oldest waiting codeword first, a claim of a free slot in a cycle before
the first pair and never during a codeword, writes only to the claimed slot and only for pairs 0 to
64, and one verdict per codeword with the tags in order.

Not built
---------

The ugr_ms input and the per-die statistics (codewords, corrected bits, iterations and status counts)
are not built. ``code_slot_cfg`` is used only by the checker until the statistics need it.

Verification
------------

The unit testbench ``dv/verify`` (``tb_verify``) feeds 60 codewords on both inputs with random gaps
and random verdict backpressure, models the column-list port and the output slots, and releases each
slot some time after its verdict. Its codes have random information circulants and one circulant of
shift 0 per parity column, so it can encode in the testbench. Codewords are good, have a bad stored
CRC but a zero syndrome, or carry a flipped bit in the information, parity, CRC field or last CRC
byte. Expected results come from a bit-serial syndrome and a bit-serial CRC-32C in the testbench,
which is first checked against the standard check value 0xE3069283 of the string "123456789", and
some codewords start with that string. Every verdict is compared, and every information column of
the output slot is compared with the codeword.

=============================  =========================================================
Run                            Result
=============================  =========================================================
tb_verify, seeds 1 to 3        pass, 60 verdicts and 7,740 slot columns each
Verilator -Wall, slang         clean with the unit's checker
Yosys elaboration              no latch, loop, undriven or multiply driven net
=============================  =========================================================

No formal proof and no gate-level run has been made of this unit.
