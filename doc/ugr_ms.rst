ugr_ms
======

ugr_ms is the layered offset min-sum decoder of the soft path. It keeps the posteriors of a codeword
in one of two posterior sets, so that the next codeword loads, or the last one drains, while the
layer pipeline decodes the current one. The layer pipeline takes one entry of the layer list per
cycle, which is two circulants (an even and an odd column) across 256 lanes. The arithmetic is the
one in the chapter Algorithms, section Min-sum decode, and the interface rules are those of the
chapter Microarchitecture, sections Soft load and the LLR table and Min-sum decoder.

Sources: ``ugr_ms`` (set pool, results, port multiplexing), ``ugr_ms_load``, ``ugr_ms_dec`` (decode
control) with ``ugr_ms_issue``, ``ugr_ms_phase1``, ``ugr_ms_qfifo`` and ``ugr_ms_phase2``,
``ugr_ms_drain`` (the decisions of a drained pair) with the drain stream ``ugr_drain`` and its output
FIFO ``ugr_drain_fifo`` that the ugr_bf drains also use, ``ugr_ms_post`` (the RAMs of one set) and
the packages ``ugr_ms_pkg`` and ``ugr_line_pkg``. The queue of sets waiting for the drain is a
``ugr_fifo``. The bound checkers are ``ugr_ms_chk``, ``ugr_ms_issue_chk``, ``ugr_ms_phase1_chk``,
``ugr_ms_phase2_chk``, ``ugr_ms_qfifo_chk``, ``ugr_drain_fifo_chk`` and ``ugr_fifo_chk`` (the last two
are described in the chapter ugr_bf, section Verification).

Ports
-----

=================================  ====  ==========================================================
Port                               Dir   Use
=================================  ====  ==========================================================
``seq_ms_req_*``                   in    soft decode request (``ms_req_t``), valid/ready
``ms_seq_result_*``                out   one ``dec_result_t`` per request, in request order
``intake_abort_vec``               in    abort bit per tag
``code_slot_cfg``                  in    C, R, ``ms_slots``, offset, limit and fixed flag per slot
``ms_code_layer_*``                out   layer list read, valid-only, ``CODE_LIST_LATENCY`` cycles
``code_ms_layer``                  in    the ``layer_slot_t`` of that read
``ms_llr_table_*``                 out   LLR table row and assist of the job, valid-only
``ms_sbuf_soft_rd_*``              out   soft column read (``soft_rd_req_t``), valid/ready
``llr_ms_col_*``                   in    mapped column (``soft_col_t``), valid-only
``ms_sbuf_slot_release_*``         out   soft slot of a finished load, valid-only
``ms_verify_dec_*``                out   decoded pairs (``dec_pair_t``), valid/ready
=================================  ====  ==========================================================

Posterior sets
--------------

A set holds two 1R1W RAMs, even columns in one and odd columns in the other, so that the two
circulants of a list entry read and write different RAMs. Each word holds one column, that is the
hard bit h of the stage-T page and the 6-bit posterior of every lane. Beside the RAMs, each set
keeps for every column the shift of the circulant that last wrote it (the frame, 8 bits in flops).

A set moves through the states below, and only its owner drives its ports.

==============  ==========================  ================================================
State           Owner                       Leaves when
==============  ==========================  ================================================
FREE            none                        a request is accepted into it
LOAD            load engine                 the corrected-bit count of the load is known
READY           none                        the decode engine is idle and takes it
DEC             decode engine               the decode reports its outcome
RESULT          none                        its result is taken on ``ms_seq_result``
WAIT            none, queued in result      the drain stream takes it
                order
DRAIN           drain stream                its last pair is taken by ugr_verify
==============  ==========================  ================================================

Requests, decodes, results and drains all take the sets in turn, which keeps results in request
order. A request is accepted when the load engine is idle and the next set is free. A result that is
aborted, or not converged with ``drain_always`` clear in its request, frees its set when it is taken.

Load
----

The load engine sends the job's ``llr_rd_req_t`` on ``ms_llr_table``, with ``assist`` copied from
the ``ms_req_t`` of the job so that ugr_llr can apply the prior of a parity-assisted decode, and,
three cycles later (``LLR_RD_LATENCY`` + 1), starts the soft reads of columns 0 to C - 1, one per
cycle while ``sbuf_ms_soft_rd_ready`` is high. Each column that arrives on ``llr_ms_col`` is
registered and written in the next cycle with its posteriors clamped to -15 to 15 and its hard bits,
and its frame is set to 0. The release of the soft slot is given in the cycle after the last column
arrives. The load also counts the lanes whose channel decision differs from h, which is where the
corrected-bit count of the decode starts, and it completes three cycles after its last column
arrives. The next table request is sent only after the last column of the load before it has
arrived, so ugr_llr never maps a column with the wrong row.

Layer pipeline
--------------

The decode engine reads the layer list of the job's slot from entry 0, with a list request per cycle
while fewer than six entries are held or in flight. Entries wait in a window of six, in list order.
In each cycle the issue stage takes the first entry of the window that belongs to the layer at its
front and whose columns have no write in flight. It marks those columns pending in a scoreboard of
one bit per column, and the write of phase 2 clears them. Entries of a layer may therefore issue out of
list order. This does not change the result, because a layer reads every posterior as the earlier
layers left it, and the index that marks the position of min1 is the entry's place in the list, not
its place in the issue order. A layer starts only while fewer than three layers are open, a layer
being open from its first issue until phase 2 takes its last entry. The issue stage also waits when
the Q memory could overflow.

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
c0     issue: read both posterior RAMs, the sign memory at the entry's list index and, for the first
       entry of a layer, the check memory at the row; look up the frames and take the rotation
       (shift less frame)
c1     rotate by bits 7 to 4 of the rotation
c2     rotate by bits 3 to 0; old messages from the check row, the old signs and the offset (zero
       in the first iteration)
c3     Q = sat(P - Rold, 31), m = min(abs(Q), 7), merge into the two least magnitudes, the position
       of min1 and the sign product of the layer; the last entry pushes the layer summary
c4     write Q, the old decision and h to the Q memory, the signs of Q to the sign memory and, for the
       last entry, the summary to the check memory
p1     for the head of the Q memory and the summary of its layer: new message and
       P = sat(Q + Rnew, 31)
p2     write P and h back in the frame of this circulant and set the frame to its shift, clear the
       scoreboard, add the decisions into the parity of the layer, compare them with the old
       decisions, and count the ones of the decisions XOR h in groups of 16
p3     layer parity check and iteration verdict, the groups summed per circulant
p4     add the sums into the corrected-bit count
=====  ==========================================================================================

Stages c1 to c3 carry the suffixes ``_s1`` to ``_s3`` in ugr_ms_phase1, and p1 to p4 the suffixes
``_s1`` to ``_s4`` in ugr_ms_phase2. Phase 2 (p1 onwards) takes one Q entry per cycle once the
summary of its layer is complete and the entry has been read from the Q memory, which is two cycles
after its write in c4. In a layer of three or more entries, phase 2 can therefore take the first
entry four cycles after the layer's last issue, and entry q is written 5 + q cycles after that issue
at the earliest. A following layer can read that column from the next cycle. An earlier read is the
hazard that the scoreboard holds off.

The posteriors are not rotated back. A column is stored in the frame of the circulant that last
wrote it, and the next read rotates it by the difference of the two shifts. The frame is updated by
the write, so a read that was issued and then discarded leaves it alone. The drain rotates the
decisions back by the frame. The decision parity, the decision changes and the corrected-bit count
do not depend on the frame, because h is rotated with the posterior.

The layer summary is the pair of least magnitudes (3 bits each), the position of min1 (entry place
and half, 7 bits) and the sign product per lane, 14 bits in all. The compared magnitude is capped at
7, well below the posterior range. A message is then at most 7 less the offset, and at an offset of
1 the messages of a column of weight five sum to at most 30, which a saturated posterior can still
hold. The summary is pushed into a FIFO for phase 2 and written to the check memory for the next
iteration. The FIFO has three entries, one per open layer, because a long layer can still be in
phase 2 when the two short layers after it have finished phase 1. The first iteration ignores what
it reads from the check memory and the sign memory, so neither is cleared between codewords.

==============  ============  =============  =====  ==========================================
Memory          Wrapper       Width          Depth  Contents
==============  ============  =============  =====  ==========================================
posterior       ugr_ram_1r1w  1,792          75     h and P of one column per lane, two per
                                                    set
Q               ugr_ram_1r1w  4,145          64     Q, old decision and h of both circulants,
                                                    and the entry's columns, shifts, place in
                                                    its layer, iteration and flags
sign            ugr_ram_1r1w  512            768    signs of Q of both circulants of an entry
check           ugr_ram_1r1w  3,584          20     layer summary of each row
==============  ============  =============  =====  ==========================================

Stop, limit and abort
---------------------

Phase 2 judges each iteration when its last entry reaches p3: the iteration is clean when every layer
parity was zero and no write changed a decision. Without the fixed flag, the issue stage runs ahead
into the next iteration before that verdict, but phase 2 takes no entry of the next iteration until
the verdict is known. A clean verdict then discards everything issued after it (window, phase-1
stages, Q memory, summaries and scoreboard), so the posteriors and the count stay those of the clean
iteration. In the fixed mode nothing is held back, and the verdict of iteration L gives the converged
flag. The fetch stops after L passes of the list.

The limit L is 1 to 63, because a commit refuses a limit of 0. A decode that ends at the limit reports
L iterations in both modes, and one that converges earlier without the fixed flag reports the
iteration that was clean.

The abort bit of the tag is registered every cycle and acted on only where a layer would start. The
issue stage then stops, the layers already issued finish, and the decode reports aborted unless a
verdict that arrives meanwhile ends it as converged or at the limit, which is the precedence of the
algorithm. Without the fixed flag, an abort seen at the start of iteration k + 1 therefore loses to a
clean iteration k. An aborted result carries zero iterations and corrected bits and is not drained.

Drain and results
-----------------

A drained codeword is sent as the sign bits of the posteriors, rotated back by each column's frame,
two columns per cycle from pair 0, with ``last`` on the last pair, the column beyond C marked invalid
and zero. The stream reads one pair ahead into a two-entry FIFO and holds its payload while
``verify_ms_dec_ready`` is low. It starts only after the result has been taken.

A request with ``drain_always`` set is drained whether or not it converged, unless it is aborted. A
decode at the limit then drains the signs of its last posteriors. The ``stripe`` field of the
request is placed in every ``dec_pair_t`` of the drain (zero for a request without one), and so is
the converged bit of the result, both from registers that ugr_ms_drain loads when the stream
starts. ugr_verify folds that bit into the verdict's ``success``.

Throughput and latency
----------------------

==============================================  ================================================
Figure                                          Value
==============================================  ================================================
first issue after a decode starts               4 cycles
cycles per iteration                            list entries plus stall cycles (392 entries for
                                                the default code)
verdict after the last write of an iteration    2 cycles
load after the first soft read                  C cycles at full sbuf rate, plus the sbuf and
                                                llr delay, plus 3
drain                                           ceil(C / 2) + 2 at full ready
==============================================  ================================================

``make test-bench-tb_ms`` measures 4,277 to 4,278 cycles per codeword at a fixed 10 iterations on
the default code, with codewords back to back and random ready on the result, drain and soft read
ports. This is 3.45 Gb/s of user data at 450 MHz, against the 4,915 cycles that 3.0 Gb/s allows.
The issue stage waited on writes in flight for 323 cycles per codeword. On a copy of the RTL made by
hand with the window cut to its first entry (issue in list order) the same target took 4,868 cycles
per codeword, with 913 stall cycles per codeword, and gave the same results.

The default code has 725 circulants, but the even and odd columns of a layer are not balanced, so
its list has 392 entries rather than the 363 of one entry per two circulants. The testbench builds its own lists with columns shared with
the next layer first, then the others, then those shared only with the previous layer, each parity
filled from the front and the last group aligned to the end of the layer.

Timing
------

The rotation is split over c1 and c2 (four levels of 2 to 1 multiplexers each) so that the RAM output
and the old-message logic each share a stage with half of it. Q, its magnitude and the merge into the
running minima form the one loop of the pipeline and fit in c3. The issue stage is the longest path:
the scoreboard look-up of the window entries, the pick, the frame look-up and the subtraction that
gives the rotation, into the c1 register.

``make synth UNIT=ugr_ms SYNTH_HIERARCHICAL=1 ABC_AREA=1`` on commit f914837 gives 452,389 cells
and 303 macros (160 fakeregfile_128x64 for the posteriors and the sign memory, 65 fakeregfile_64x64
for the Q memory and 78 fakeregfile_32x46 for the check memory), with +592 ps of setup and +76 ps of
hold slack at the slow corner. Its worst path is the issue stage described above, and the chapter
Timing gives the other groups. Commits 8dacb1e and 3b00cdb gave the same figures.
With the drain-always rule, the stripe flags and the assist (commit fe29db5), the same target gives
452,936 cells, the same 303 macros, +619 ps of setup and +76 ps of hold slack, and the worst path is
still the issue stage, from the issue window to the c1 token register. That run took about 67
minutes on a machine with a load average near 20.

Before the magnitude cap, on the RTL of commit e1f0ec0 (4-bit compared magnitudes), the same target
gave 502,887 cells and 315 macros, with 90 fakeregfile_32x46 for the check memory, and the same
setup slack on the same path. An earlier run of the same target gave 465,628 cells, +607 ps of setup
slack and +76 ps of hold slack, before two changes to the RTL (the summary FIFO grew from two
entries to three, and the iteration now ends at the layer of the last list entry). A run of the
whole unit on the RTL with those changes was first stopped by the machine (ABC exited with
status 9), and the two changed modules were then synthesized alone (``UNIT=ugr_ms_phase2`` and
``UNIT=ugr_ms_issue``, both with ``SYN_F=rtl/ugr_ms.f``) under the same constraints, which give each
port a quarter of the period.

==============  ========  ===========  ====================================================
Module          Cells     Setup slack  Worst path
==============  ========  ===========  ====================================================
ugr_ms_phase2   128,113   +537 ps      ``q_head`` (port) to ``phase2_q_pop`` (port)
ugr_ms_issue    7,292     +547 ps      window register to ``issue_token`` (port)
==============  ========  ===========  ====================================================

``make synth UNIT=ugr_ms_phase1 SYN_F=rtl/ugr_ms.f`` on the same RTL gave 264,866 cells and +400 ps,
on the path from the old messages through Q, its magnitude and the merge in c3 to the summary port.
The magnitude cap of 7 narrows the minima, the messages and the check memory and adds no logic. With
the cap, the same target gave 236,210 cells, 78 fakeregfile_32x46 for the check memory (90 before)
and +528 ps of setup slack (+75 ps hold), on the same c3 path from the rotated posterior.
``make synth UNIT=ugr_ms_phase2 SYN_F=rtl/ugr_ms.f`` with the cap gave 118,891 cells and +501 ps of
setup slack (+84 ps hold). On commits 8dacb1e, 3b00cdb and f914837 it gave the same cells and slack,
its worst path now ending at the posterior write data (``q_head`` to ``phase2_q_pop`` follows at
+575 ps).

The flat synthesis was not run, and nothing has been placed.

Design choices
--------------

* Issue takes any entry of the front layer from a window of six instead of stalling on the head of
  the list. With in-order issue the default code loses about 91 cycles per iteration, mostly at columns
  that three consecutive layers share, and the rate is only 1 % inside the specification's figure.
* Posteriors are kept in the frame of their last circulant. Phase 2 then needs no rotator, and a
  column can be written back 5 cycles after its layer's last issue rather than 7. The drain rotates
  the decisions back instead.
* Early stop runs ahead into the next iteration and holds back only phase 2. The stop check therefore
  costs a few cycles per iteration rather than a pipeline drain.
* An iteration ends at the layer that holds the last list entry, so a block row without circulants
  needs no entry.

Verification
------------

The checker ``ugr_ms_chk`` is bound into ugr_ms. It checks the valid/ready rules of every port, that
no more requests are open than there are sets, that soft columns arrive in order, known, only for
the set being loaded and with ``last`` on column C - 1, that the table request never coincides with
a soft read, that a request never names a slot with an iteration limit of 0, that a result is never
both converged and aborted, that an aborted one reports nothing and any other at least one
iteration, that a drain comes only after a converged or drain-always result that was not aborted and
in pair order with ``last`` on the last pair, that every drained pair carries the ``stripe`` flags
of its request and the converged bit of its result, that the table request carries the slot, page
type, bucket and assist of the job being loaded, and that the load engine, the decode engine and the
drain stream each own the set they work on. The checker ``ugr_ms_issue_chk`` is bound into the issue
stage. It checks that an issued column has no write in flight and that every write clears a pending
column, that only entries of the front layer issue and a layer's first entry only from the head of
the window, that the window never overflows, and that every list entry has at least one circulant,
an even column in ``circ[0]``, an odd one in ``circ[1]`` and a row below R. The checker
``ugr_ms_phase1_chk`` is bound into phase 1. It checks that every old message lies within 7 less the
offset (zero from an offset of 7) and that every layer summary has min1 at or below min2 in every
lane. ``ugr_ms_phase2_chk`` checks that a layer summary always finds room, that phase 2 pops an
entry only with its summary present and that the verdicts come once per iteration in order.
``ugr_ms_qfifo_chk`` checks that the Q memory never overflows and pops only an entry it shows. The
assertions are named with the prefix of their checker (``ugr_ms_``, ``ugr_ms_issue_``,
``ugr_ms_phase1_``, ``ugr_ms_phase2_``, ``ugr_ms_qfifo_``), and each checker is armed by
``ugr_chk_arm``.

The testbench ``tb_ms`` (in ``dv/ms``) drives ugr_ms with models of ugr_code (``tb_ms_code``, a layer
list table with the fixed latency), of ugr_sbuf with ugr_llr (``tb_ms_soft``, which returns each
soft read after a random delay and checks the table request with its assist, the read order and
the slot release),
and of ugr_seq and ugr_verify. It compares every result field and every drained word with the
reference model (``ugr_model.ms``). The generator ``dv/ms/gen_ms.py`` writes the lists, the LLR and
hard pages and the expected results. Its lists are built by the generator itself, not read from
ugr_code. Two jobs in three have ``drain_always`` set, and every job has stripe flags and four in
five an assist, all chosen by index so that the random draws of the phases below stay as they were.
A drain of a decode that did not converge must equal the model's final word, every drained pair
must carry the model's converged bit, and the test fails unless at least one unconverged drain was
compared.

==========  ====================================================================================
Phase       Jobs
==========  ====================================================================================
directed    one at a time: converging pages, an abort before the decode, aborts at layer 5 and in
            the fourth iteration of a fixed decode, an abort at the end of a clean iteration (which
            converges), the same layer in the fixed mode (which aborts), a decode at the limit, and
            the page of ``floor.regression_codeword``, which a cap of 15 on m loses to saturation
random      24 pages back to back with random gaps, early stop and fixed modes, offsets 1 and 2,
            limits 10 and 15, region and quantized LLRs including -16
row counts  codes of 17, 18, 19 and 20 rows with offsets 0, 1, 3 and 7, fixed and early stop
limits      one at a time: limits 1, 62 and 63 in both modes, each on a page that converges and on
            one (sigma 1.2) that cannot, so every limit ends a decode unconverged at the limit
hazard      a code of short layers that share columns with both neighbours, the default code with
            its list in reverse order, and a code whose long layers are each followed by two layers
            of one or two circulants; each must stall and still match
rate        8 pages at a fixed 10 iterations back to back, the cycles per codeword measured
reset       3 pages cut by a reset while loading and decoding, then issued again from the first
            cycle after the reset
==========  ====================================================================================

The codes of 16 and 20 rows are the committed ones. The others use the row pattern of
``ugr_model.codegen`` with random shifts, because the generator keeps seeds only for 16 and 20 rows.
Aborts are raised by the testbench once the decode has started the requested number of layers. Run
the bench with ``make test-bench-tb_ms`` (seeds 1 to 3), or within ``make test``. Each seed passes
in about 35 seconds of processor time. Copies of the RTL altered by hand, outside ``make mutants``,
gave the following results. A copy that always takes min1 for the message fails on the first result,
and one with a two-entry summary FIFO fails the checker on the code of uneven layers. A copy with
the earlier cap of 15 (``MS_MAG_W`` of 4) ends the saturating codeword unconverged after 10
iterations with 36,294 corrected bits on seed 1, where the model converges in 3 iterations with 311.
It also differs on the decode at the limit. The bench stops at the first result that has not
converged where the model drains and the request has no ``drain_always``, because that drain would
never come. A copy that leaves the offset out of the message fails ``ugr_ms_phase1_message_cap`` in
the first decode. Two copies built with the assertions compiled out (``--no-assert``) failed seed 1:
one that drains only converged results (the testbench waits for the drain-always drains until its
watchdog) and one that sends a zero assist in the table request.

The refactors of the unit were compared with commit 3e0a2b2 by eqy (``dv/formal/equiv.sh``), on the
RTL before the stripe flags and the assist, with the results below.

================  =========================================================================
Proof             Result
================  =========================================================================
``drain_ms``      20 of 21 partitions. ``inflight_place_q`` stays open, because the shared
                  drain resets the landing place of a read and the base did not.
``drain_ms_run``  22 of 22 partitions with ``rst_n`` held high on both sides
``ms``            49 of 50 partitions, submodules as black boxes. ``post_wr_data`` (the set
                  multiplexer of the posterior writes, unchanged) was left open after 10
                  minutes of sat.
``ms_phase2``     43 of 46 partitions. ``post_p2_q``, ``summary_q`` and ``summary_head`` timed
                  out. The file differs from the base only in the renamed suffixes and
                  comments.
================  =========================================================================
