ugr_bf
======

ugr_bf is the hard bit-flipping decoder. It has one load engine, two decode engines and two drain
streams, all working on a pool of four codeword buffers. A codeword stays in one buffer from its load
to the end of its drain, and the units that work on it take turns at owning that buffer. The load
engine fills a buffer with the read page and its syndrome. Either decode engine then takes the oldest
loaded codeword. A drain stream sends the decoded word to ugr_verify. Each engine reads its column
lists through its own port of ugr_code. The algorithm is the one in the chapter Algorithms, section
Bit-flipping decode, including the flip delay D = ``BF_FLIP_DELAY`` = 4.

Sources: ``ugr_bf`` (pool, dispatch, results), ``ugr_bf_load``, ``ugr_bf_dec``, ``ugr_bf_drain``
(the decoded word of a drained pair), ``ugr_drain`` (the drain stream and its output FIFO
``ugr_drain_fifo``, shared with ugr_ms), ``ugr_bf_buf`` (the RAMs of one buffer) and the packages
``ugr_bf_pkg`` and ``ugr_line_pkg`` (line rotation and ones counts, shared with ugr_ms). The queue of
loaded codewords and the drain FIFO are instances of the flop FIFO ``ugr_fifo``. The bound checkers
are ``ugr_bf_chk``, ``ugr_drain_fifo_chk`` and ``ugr_fifo_chk``.

Codeword buffers
----------------

Each buffer holds two RAMs per column parity, even columns in one half and odd columns in the other,
so that a column pair is one address. The read page y and the load syndrome share a single-port RAM
because they are never accessed at the same time. The decision RAM holds x XOR y and its number of
ones for each column. A decode engine reads it and writes it back in the same cycle, so it is 1R1W.

============  ============  =====  ======  =================================================
RAM           Wrapper       Width  Depth   Contents
============  ============  =====  ======  =================================================
page          ugr_ram_sp    256    85      y of pair p at address p, syndrome row 2i (even
                                           half) and 2i + 1 (odd half) at address 75 + i
decision      ugr_ram_1r1w  265    75      x XOR y of pair p and its ones count (9 bits)
============  ============  =====  ======  =================================================

A buffer moves through the states below. Only its owner drives its RAM ports, and the pool multiplexes
the read data of each buffer to the engine or stream that owns it.

==============  ==========================  ================================================
State           Owner                       Leaves when
==============  ==========================  ================================================
FREE            none                        a request is accepted into it
LOAD            load engine                 the load outcome is known
WAIT            none, queued in load order  an idle decode engine takes it
DEC             one decode engine           the engine reports its outcome
RESULT          none                        its result is taken on ``bf_seq_result``
DRAIN_WAIT      none                        a drain stream takes it
DRAIN           one drain stream            its last pair is taken by ugr_verify
==============  ==========================  ================================================

A request is accepted when the load engine is idle and a buffer is free, into the lowest free buffer.
A result without a drain frees the buffer when it is taken. That is a result that is erased or
aborted, or one that did not converge.

Load engine
-----------

The load engine requests pairs 0 to ceil(C / 2) - 1 of the tag's plane from ugr_sbuf, one per cycle
while ``sbuf_bf_rd_ready`` is high. Each pair that returns from ugr_llr is written to the page RAM at
once, with the column beyond C forced to zero, and the decision RAM of that pair is cleared. In the
same cycle the load engine asks for the pair's column lists. Two cycles later every circulant of the
pair rotates its column into check order, and one cycle after that the rotated columns are added
(XOR) into the row of the load syndrome that each circulant names.

After the last pair, the syndrome is written to the page RAM two rows per cycle. The accumulator
shifts down as it is written, so it is clear for the next page. The load syndrome weight is counted
from the same rows. The load is complete when the weight is known and ``llr_bf_count`` has given the
ones count and the erased flag.

===========================================  =====================================================
Outcome                                      Result
===========================================  =====================================================
``erase_check`` set and the page is erased   erased, not converged, no drain
zero load syndrome                           clean and converged, 0 iterations, drained on either
                                             stream
otherwise                                    queued for a decode engine
===========================================  =====================================================

Every result carries the load syndrome weight and the ones count of the page.

Decode engine
-------------

An engine first reads the ten syndrome row pairs of its buffer into its syndrome register (10
cycles). It then issues one slot per cycle with no gaps, pair 0 to ceil(C / 2) - 1 in each pass. A slot
requests its column lists at issue and reads the decision RAM one cycle later, so both arrive two
cycles after issue. The slot pipeline is given below, with stage n holding the slot issued n cycles
earlier.

=====  ===========================================================================================
Stage  Work
=====  ===========================================================================================
0      issue: pass, pair, threshold of the pass, list request
1      decision RAM read
2      register the lists as one-hot rows and shifts, and the decisions
3      select each circulant's syndrome row, rotate by shift bits 7 to 5
4      rotate by shift bits 4 to 0, count unsatisfied checks per lane (0 to 5)
5      add W where x differs from y, compare with the threshold, flip, rotate the flips back by
       shift bits 7 to 5
6      rotate back by shift bits 4 to 0, add (XOR) each circulant's flips into its row of the
       syndrome register, check the stop rule, count the ones of each new x XOR y in groups of 16
7      sum the groups
8      write the decisions and counts back, update the corrected-bit total
=====  ===========================================================================================

Stage 3 reads the syndrome register and stage 6 writes it. A flip decided in slot t therefore reaches
the read of slot t + 4 and not that of slot t + 3, which is the flip delay D = 4 of the algorithm. The
decisions of a pair are read again only one pass later, and a pass is at least 73 cycles, so the
write-back at stage 8 never races a read.

The stop rule is evaluated at stage 6 for every slot. The zero flag of the syndrome register is
taken as the slot reads it at stage 3, and a flag for each of the three slots before it says whether
that slot flipped any bit. The first slot t that sees a zero syndrome with no such flip ends the
decode with ``ceil(t / P)`` iterations, where P = ceil(C / 2) is the number of slots of a pass.
Slots issued after t, until the stop reaches the issue stage, are harmless, because a slot that sees
a zero syndrome cannot flip (every threshold is above W).

Before a slot that starts a pass, the engine stops issuing when the pass count has reached the
iteration limit L, or otherwise when the abort bit of the tag is set. It then sends a stop token
down the pipeline in place of the slot. The token first gets the same stop-rule check as a slot, so a
decode that converges before the limit or the abort still reports converged. A limit token that fails
the check waits for the pipeline to empty and reports converged when the final syndrome is zero, with
L iterations. An abort token that fails it reports aborted, with zero iterations and the corrected bits
counted so far, which ugr_seq does not pass on.
The abort bit is sampled one cycle before the pass boundary.

The corrected-bit count is the sum over the columns of the ones of x XOR y. Each column's count is
stored beside its decisions, and every slot adds its new counts and subtracts the old ones.

Drain streams and results
-------------------------

A drained codeword is sent as x = y XOR (x XOR y), two columns per cycle, pair 0 to the last pair. The
stream reads one pair ahead into a two-entry FIFO, so it sustains one pair per cycle and holds its
payload while ``verify_bf_dec_ready`` is low. A decoded codeword uses the stream of its engine, and a
clean codeword the first idle stream. The drain starts only after the result of that codeword has
been taken, so ugr_seq always sees the result before the first pair.

Only a converged result is drained. The final decode of a stripe member that does not converge is
always the min-sum decode of stage S, so ugr_bf never drains a decode that ended at the iteration
limit. The ``stripe`` field of the request (``pair_stripe_t``) is kept with the buffer and placed in
every ``dec_pair_t`` of its drain, and it is zero for a request without one. ugr_bf_drain registers
it when its stream starts and overrides the zero that ``ugr_drain`` gives, so the shared drain
stream and its FIFO are unchanged. ugr_bf_drain also sets ``converged`` in every pair, in place of
the zero of ``ugr_drain``.

Results leave one at a time from the buffers in the RESULT state, in rotating order. A decode engine
hands its outcome to its buffer and is idle again at once, so a stalled result or drain never holds
up an engine, and a codeword at the iteration limit holds up only its own engine.

Timing
------

The stage plan keeps each stage near 20 gate levels at 450 MHz. The row select (20 to 1 under a
registered one-hot select) and the rotators (three and five levels of 2 to 1 multiplexers) are split
between stages 3 and 4, and stage 4 ends with the five-input count. The weight add and the threshold
compare share stage 5 with three rotator levels, and stage 6 holds the other five levels, the row
scatter (at most ten sources) and the syndrome XOR. The zero flag of the 5,120-bit syndrome register
is registered before use. The popcounts for the corrected bits and the load syndrome weight are
split over two stages and summed by balanced adder trees. After synthesis the unit meets 450 MHz at
the slow corner with +967 ps of setup slack (``make synth UNIT=ugr_bf``, flat, on the RTL of commit
e1f0ec0), and a hierarchical run on older RTL
(``make synth UNIT=ugr_bf SYNTH_HIERARCHICAL=1 ABC_AREA=1``) gave +941 ps.
The Timing chapter gives the figures and the worst paths.

==================================  ============================================================
Figure                              Cycles
==================================  ============================================================
load, after the first request       ceil(C / 2) at full sbuf rate, plus the sbuf latency, plus 16
dispatch and syndrome fetch         11
decode stopping before slot t       t + 16
result                              2 once ugr_seq is ready
drain                               ceil(C / 2) + 2 at full ready
decode at the iteration limit L     L x ceil(C / 2) + 10
==================================  ============================================================

``make test-bench-tb_bf`` measures 45 to 52 cycles from the page count of ugr_llr to the result,
beyond the stop slot, with ugr_seq ready 60 % of the time.

Verification
------------

The checker ``ugr_bf_chk`` is bound into every instance. It checks the valid/ready rules of every
port, that each accepted request gets one result before its tag is used again, that a drain comes
only after a result that was converged and neither erased nor aborted, and exactly once, that
every drained pair has ``converged`` set and carries the ``stripe`` flags of its request, that
drained pairs are in order with ``last`` on the last pair, that pairs and counts from ugr_llr arrive
only for the codeword being loaded and in order, that every engine and stream owns exactly the
buffer it works on, and that no decode runs longer than 63 passes of the largest code. The checker
``ugr_drain_fifo_chk`` is bound into the output FIFO of every drain, in ugr_bf and ugr_ms. It checks
that a landing read always finds a free entry, that the room signal reserves one and that the head
is held while ready is low. ``ugr_fifo_chk`` checks the count and overflow of every ``ugr_fifo``.
Every assertion is named with the prefix of its checker (for example ``ugr_bf_drain_order``), and
every checker is armed by ``ugr_chk_arm`` from the first clock edge with reset released.

The testbench ``tb_bf`` (in ``dv/bf``) drives ugr_bf with models of ugr_code, ugr_sbuf with ugr_llr,
ugr_seq and ugr_verify, and compares every result field and every drained word with the reference
model's bit-flipping decoder. Its job list is written by ``dv/bf/gen_bf.py`` from the model, with the
default code, the R = 20 code and a third slot with other thresholds, weight and limit. The list
holds a clean page, an erased page, decodes at the iteration limit, an abort before the decode and
one during it, mid-pass stops whose result time is checked against the stop slot, a page on which the
stop must wait for a flip decided three slots earlier, and random pages at raw error rates from 0.05 %
to 0.5 % issued back to back. A last group of jobs is cut by a reset while they load, decode and drain,
and is then issued again from the first cycle after the reset. ugr_sbuf and ugr_llr return pairs
after random delays, with garbage in the column beyond C, and the result and drain sides apply random
ready.

Six directed jobs carry stripe flags: two member decodes at the limit, a converging member page, a
clean page with ``crc_zero_page`` set, an erased member page and a member aborted during the decode.
About 40 % of the random pages have random stripe flags too. Their pages come from a generator of
their own, so the other jobs keep the pages they had. Every drained pair must carry the flags of its
request and have ``converged`` set, and a member at the limit must not drain. The test fails unless
both engines were busy while a drain was stalled, a mid-pass stop was timed, a decode ran to the
limit and a member decode ran to the limit.

Run it with ``make test-bench-tb_bf`` (seeds 1 to 3), or within ``make test``. Seeds 1 to 3 pass in
the last run of ``.ci/run`` that the README gives. Copies of the RTL altered by hand, outside ``make
mutants``, each failed the test. They had a stop rule that looks back two slots, the stop check one
stage early, stops only at pass boundaries, an abort seen only before the first pass, a wrong
corrected-bit sum, a drain without the decisions, or a drain of a decode that did not converge.
A later copy, built with the assertions compiled out (``--no-assert``), also failed seed 1 by
draining zero stripe flags.

On the RTL before the stripe flags, the shared drain stream and the FIFOs built on ``ugr_fifo`` were
proved equivalent to commit 3e0a2b2 with eqy (``dv/formal/equiv.sh drain_bf bf``). Both proofs
close, ugr_bf_drain in 21 partitions and ugr_bf in 80, with the submodules of ugr_bf as black boxes.
