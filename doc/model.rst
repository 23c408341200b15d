Reference model
===============

The reference model is a Python package (``dv/model/ugr_model``) that works one job at a time. It
encodes user data, programs and senses cells, decodes with a bit-exact copy of the bit-flipping
decoder, applies the verifier and the escalation policy, and writes the files that the testbench
reads. It is written from the chapters Algorithms and Interface. Its constants, encodings and register
addresses are read from the package ``ugr_pkg``, so they have one source.

=================  ==================================================================
Module             Content
=================  ==================================================================
``code``           base matrix, syndrome, limit checks, commit cause, parity-part inverse
``codegen``        generator of the default and alternative base matrices and the ROM
``bfstats``        failure rate and iterations of the decoder at given raw error rates
``encoder``        systematic encoder, byte and bit order
``crc``            CRC-32C
``bf``             bit-flipping decoder
``ms``             layered offset min-sum decoder
``llr``            region-to-LLR mapping and table quantization
``spa``            floating-point sum-product decoder, channel LLRs of the cell model
``accuracy``       correction limits of both soft decoders (``make accuracy``)
``floor``          min-sum failures below the correction limit (``make floor``)
``verify``         syndrome recheck and CRC check
``escalation``     epochs, stages H, R, T and S, completion record
``track``          read-level history and valley estimator
``stats``          per-die statistics counters
``cells``          Gray code, read levels, sensing, strobes, soft regions
``voltage``        cell-voltage generator and directed word lines
``regs``           register writes of the configuration script
``files``          writers and readers of the testbench files
``stripe``         stripe slots, parity CRC rule, assisted LLRs
``cal``            online LLR calibration: sample counts, histogram, aging, P and step record, fit
``case``           case generator
=================  ==================================================================

The suite runs with ``python3 -m pytest dv/model/tests -q`` from the repository root. A case folder is
written with ``PYTHONPATH=dv/model python3 -m ugr_model.case CASE.toml OUTDIR``.

Code
----

The default code (R = 16, C = 145) and the alternative code (R = 20, C = 149) are held as text in
``dv/tests/cases/code_r16.txt`` and ``code_r20.txt``. The generator ``ugr_model.codegen`` rebuilds
both files and the constant table ``ugr_code_rom.sv`` from fixed seeds, and ``--check`` compares them
with the committed copies instead of writing.

Every column of both codes has weight 5, because parity columns of weight 3 leave small clusters of
errors that the bit-flipping decoder cannot flip. The parity part has a circulant pattern of odd
column weight. Because Z is a power of two, a block matrix of circulants is invertible exactly when
its pattern is invertible over GF(2), so the parity part is invertible for every choice of shifts.
Shifts are chosen greedily, column by column, among random candidates that close no 4-cycle, and are
then improved one shift at a time to remove 6-cycles.

=====  =====  ===========  ============  ========  ============
R      C      Circulants   Layer weight  4-cycles  6-cycles / Z
=====  =====  ===========  ============  ========  ============
16     145    725          45 to 46      0         1,363
20     149    745          37 to 38      0         360
=====  =====  ===========  ============  ========  ============

The text form starts with a line holding R and C in hex. Then follow R lines of C entries, each entry
three hex digits with the CODE register encoding (bit 8 valid, bits 7 to 0 the shift), so the file is
also the list of CODE window writes.

The encoder computes the syndrome of the information columns with the parity columns at zero and
multiplies it by the inverse of the parity part, which the model computes once per code by block
elimination over the circulant ring.

Bit-flipping decoder
--------------------

``bf.decode`` is a transcription of the section Bit-flipping decode of the chapter Algorithms. It
decodes a batch of pages at once, and each page of the batch follows the rules alone. A slower
bit-by-bit transcription in the tests checks it.

The default settings are T = 5, 4, 3, 3, 3, 3, 3, 3 (T[0] first), W = 1 and L = 10. A limit of 0
is accepted, and the decoder then runs no pass, so only a page with a zero load syndrome succeeds.
The first pass flips only bits whose five checks all fail. Compared with a schedule that starts at 4, this costs
about one pass at low error rates and removes most failures at high ones.

The results below were measured with ``python3 -m ugr_model.bfstats``, which no make target runs, on
the default code with these settings, 2,000 codewords per point, each bit flipped independently at
the stated rate. The decoder is symmetric, so the all-zero codeword stands for any. Failures are decodes that did not converge, and
the iteration columns cover the decodes that converged. No decode converged to a wrong codeword.

===============  ========  ===================  ==============
Raw error rate   Failures  Average iterations   Most iterations
===============  ========  ===================  ==============
0.0020           0         2.92                 4
0.0025           0         3.06                 4
0.0030           0         3.20                 5
0.0040           0         3.80                 6
0.0045           0         4.25                 9
0.0050           25        4.93                 10
===============  ========  ===================  ==============

The decoder therefore averages about three iterations at a raw bit error rate of 0.0025. A cell
sigma of 12.5 DAC steps gives about that rate, somewhat more or less depending on the page type.

Min-sum decoder
---------------

``ms.decode`` is a transcription of the section Min-sum decode of the chapter Algorithms. It takes
the base matrix, the 5-bit channel LLRs of one codeword (an integer array [C, 256], -16 to 15), the
settings, the stage-T hard page and, for an aborted decode, the number of layers run (iteration x R
+ row) before which the abort bit is seen. ``ms.decode_batch`` takes N codewords ([N, C, 256]) and an
optional list of abort points, and returns one result per codeword, the same as ``decode`` returns for
each alone. Both work on all 256 check lanes of a layer and on every codeword of the batch at once,
and a codeword leaves the batch when it stops. Their ``magnitude_max`` argument sets the cap of the
compared magnitude (7). It is there for analysis only, and ``ms.WIDE_MAG_MAX`` (15) gives the earlier
rule whose error floor the section Error floor describes.

============  =======  ==========================================================
Setting       Default  Meaning
============  =======  ==========================================================
offset        1        offset O, 0 to 7
iter_limit    10       iteration limit L, 1 to 63
fixed         False    fixed-iteration mode, no early stop
============  =======  ==========================================================

A commit refuses L = 0, so ``decode`` and ``decode_batch`` raise an error for it. A decode that
runs all L iterations, converged or not, reports L.

==============  ============================================================================
Result field    Meaning
==============  ============================================================================
converged       the last iteration was clean and the decode was not aborted
iterations      the clean iteration that stopped it, or L; zero when aborted
corrected_bits  ones in the decisions XOR the hard page; zero when aborted
aborted         the abort bit stopped the decode before a layer
word            hard decisions [C, 256], at the point where the decode stopped
posterior       6-bit posteriors [C, 256] at that point, for checks of the arithmetic
==============  ============================================================================

The model keeps every check message whole rather than compressed. The two forms hold the same values,
because a message is rebuilt from min1, min2, the position of min1 and a sign. A block row without a
circulant is a layer that changes nothing, as the chapter Algorithms states.

``test_ms.py`` works each rule through by hand on codes of one to four block rows with every shift
zero, so that all 256 lanes repeat the same check: the sign of a zero Q, a repeated min1, the offset
floor, the clamp of a -16 LLR, min2 of 7 in a row of one circulant, the cap of 7 on compared
magnitudes, saturation of Q and of the posterior at 31, a clean iteration that comes one iteration late
because of a changed decision, fixed mode, the earlier cap of 15, and aborts before a layer, including
aborts that lose to convergence or the iteration limit at the same boundary. It also decodes a
noiseless codeword in one iteration, compares ``decode`` with a check-by-check transcription on a
4 x 12 code with random shifts, and compares ``decode_batch`` with ``decode`` on noisy codewords, with
and without aborts. The codeword of ``floor.regression_codeword`` must fail with the cap of 15 and
converge to the written word with the cap of 7.

Soft regions and LLR tables
---------------------------

``llr.map_regions`` turns the regions of a page ([C, 256], 0 to 7) into channel LLRs through the
8-entry row of the job's LLR table, so that region {h, d} takes entry 4h + d. It refuses an entry
outside -16 to 15 and a region outside 0 to 7. ``llr.quantize`` builds a table from real LLRs as
round(scale x LLR), clamped to -15 to 15. The decoder clamps -16 to -15 when it loads the posteriors,
so a table gains nothing from -16.

Sum-product decoder
-------------------

``spa.decode_batch`` is a layered floating-point sum-product decoder that visits the block rows in the
same order as the min-sum decoder. It stops after the first iteration whose decisions have a zero
syndrome, or at the iteration limit, and is the accuracy bound for the fixed-point decoder.

Its channel LLRs come from the voltage generator's cell model. ``spa.region_likelihoods`` computes
P(region | bit) for a stage-T read at given offsets and its 2P strobes. Every state is equally likely,
each state's voltage is the generator's Gaussian rounded to an integer, and a voltage is sensed with
the rule of the section Cells and sensing. Read disturb has no term there, and a cell model with
disturb is refused. ``spa.channel_llrs`` gives log(P(region | 0) / P(region | 1)) for each region, and
``spa.hard_error_rate`` the raw bit error rate of the stage-T page. ``test_spa.py`` checks the check
messages against the tanh rule, the raw error rate against its closed form, and the region likelihoods
against regions counted on generated cells.

Soft-decoder accuracy (make accuracy)
-------------------------------------

``make accuracy`` measures the correction limit of both soft decoders, which is the raw bit error rate
at which 1 % of codewords fail, and that of the parity-assisted min-sum decoder. It is not part of CI,
and it writes its report to ``accuracy/report.txt`` in the build folder. ``ACCURACY_ARGS`` passes
options to ``ugr_model.accuracy`` (``--scale``, ``--top``, ``--offset``, ``--magnitude-max``,
``--only``, ``--low``, ``--high``, ``--width``, ``--jobs``, ``--count``, ``--assist-low``,
``--assist-high``, ``--prior`` and the options of the calibration run below). The target exits
non-zero when the ratio below, the assisted limit or the calibration limit misses its target, or when
a limit is not found inside its bracket.

Every codeword carries random data and is written to page type 2 of the default code's word line.
Each cell takes a random state that holds the codeword bit on that page. Every state, the erased one
included, has the same sigma, with no retention shift and no read disturb. The four levels of page
type 2 then lie halfway between states of equal spread, so the valley is at zero offsets, and the
stage-T page is read there. The soft read has P = 3 strobe pairs and a step of 8 DAC steps. Among
steps of 3 to 12, that step comes close to the highest mutual information between bit and region
at sigma 16 and 18, in a calculation from the model's cell statistics that no make target runs.

The sum-product decoder takes the channel LLRs of the regions at the sigma of the point. The min-sum
decoder takes a table quantized from the same LLRs as round(scale x LLR), with offset 1, iteration
limit 10 and early stop. A codeword fails when its decode does not converge or converges to another
codeword. Each point decodes 2,000 codewords in batches of 125, and both decoders see the same
codewords at the same sigma, because batch b at sigma s draws them from a generator seeded with
[round(1000 s), b].

The limit is found by bisection over sigma from 15 to 21 DAC steps until the bracket is at most 0.1
wide. Each point of the bisection decodes 2,000 codewords. The sigma of 1 % failures is interpolated
linearly between the ends of the last bracket, and the limit is the raw bit error rate of the hard
page at that sigma, computed from the cell model.

===========================  ==========================  ===========  ================  =====
Decoder                      LLR table (regions 0 to 7)  Limit sigma  Limit (raw BER)   Ratio
===========================  ==========================  ===========  ================  =====
sum-product                  real LLRs                   17.909       0.01852           1
min-sum, scale 1.25, cap 7   10 5 3 1 -10 -5 -3 -1       17.538       0.01704           0.920
min-sum, scale 1.25, cap 15  10 5 3 1 -10 -5 -3 -1       17.490       0.01685           0.910
min-sum, scale 1.0, cap 15   8 4 3 1 -8 -4 -3 -1         17.364       0.01636           0.884
===========================  ==========================  ===========  ================  =====

The target is a ratio of at least 0.90, and the default rule (cap 7, offset 1, scale 1.25) meets it
with 0.920. The sum-product and cap-7 rows come from one run of ``make accuracy
ACCURACY_ARGS="--jobs 2"`` on commit f914837 over the bracket from 15 to 21. The cap-15 rows come
from earlier full runs over the same bracket with 15 as the cap of the rule (``--scale 1.0`` for the
last), and ``--magnitude-max 15`` gives the same arithmetic. The channel LLRs at the limit are 7.77,
4.09, 2.45 and 0.82 for regions 0 to 3 and the same with opposite sign for regions 4 to 7. The table
values above are those at the limit.

==========  ===========  ================  ================  ================
Sigma       sum-product  min-sum, cap 7    min-sum, cap 15   min-sum, cap 15,
                                                             scale 1.0
==========  ===========  ================  ================  ================
15.000      0            0                 5                 0
16.500      0            0                 13                1
17.250      0            0                 8                 0
17.344                                                       1
17.438                   2                 15                88
17.531                   17                24
17.625      0            60                81                560
17.812      0
17.906      19
18.000      52           1,727             1,731             1,945
21.000      2,000        2,000             2,000             2,000
==========  ===========  ================  ================  ================

The table gives the failures out of 2,000 at each point that the bisection visited. The run on
commit f914837 took 1,193 s on 2 processes at a one-minute load average (``uptime``) between about
6.5 and 14, its own processes included, and its sum-product sweep took 687 s of it. It visited the
same points with the same failures as the earlier run on commit 3b00cdb, which has the same model
and took 3,262 s at a load average between about 15 and 21. The full run with the cap of 15 took
1,836 s on 8 processes at a load average between about 6 and 60, and its sum-product sweep took
1,531 s of it.

Parity-assisted limit
^^^^^^^^^^^^^^^^^^^^^

The assisted sweeps measure the correction limit of the stage-S decode of a stripe target whose slot is
ready with m = 1 or 2 failed members, whose pages have the sigma of the target. Member pages are written
and read like the target pages, from generators seeded with [round(1000 s), chunk, 1], and decoded by
the plain min-sum decoder. The decision errors (final decisions XOR codeword) of those that do not
converge form a pool of up to 256 patterns per sigma, taken from at most 2,000 pages. Each target takes
m distinct patterns of the pool, each turned by a random lane shift, and its accumulator is its codeword
XOR those patterns. Turning every column by one shift maps a codeword of the quasi-cyclic code to a
codeword, and the layered decoder treats every lane alike, so a turned pattern is as likely as the
pattern itself. The target pages at a sigma are those of the plain sweep at that sigma.

A is round(1.25 x ln((1 - q) / q)), clamped to 0 to 15, where q = (1 - (1 - 2r)^m) / 2 is the error
rate of an accumulator made of m patterns whose mean decision error rate is r. ``--prior A1 A2`` sets
fixed values instead. The stage-S LLRs are the table values plus or minus A, saturated to -16 to 15,
and the decoder settings are those of the plain sweep.

Members seldom fail below sigma 18, where the plain decoder already fails 86 % of codewords, so the
search runs from sigma 18 to 32 (``--assist-low`` and ``--assist-high``) with the bisection of the
plain limit. An assisted limit found in that bracket therefore exceeds the plain limit. When 1 % of
failures is not inside the bracket, the limit is reported as not found and the target fails.

===================  ==  ===========  ================  ================
Decoder              A   Limit sigma  Limit (raw BER)   Over plain limit
===================  ==  ===========  ================  ================
min-sum, plain           17.538       0.01704           1
assisted, m = 1      4   24.319       0.04710           2.76
assisted, m = 2      3   22.238       0.03757           2.20
===================  ==  ===========  ================  ================

==========  =============  ==================  ==================
Sigma       Member errors  Failures, m = 1     Failures, m = 2
==========  =============  ==================  ==================
18.000      0.01018        0 (A = 6)           0 (A = 5)
21.500      0.03432        0 (A = 4)           0 (A = 3)
21.938      0.03647                            0 (A = 3)
22.156      0.03766                            9 (A = 3)
22.211      0.03803                            12 (A = 3)
22.266      0.03830                            28 (A = 3)
22.375      0.03876                            94 (A = 3)
23.250      0.04283        0 (A = 4)           1,996 (A = 3)
24.125      0.04710        2 (A = 4)
24.234      0.04750        4 (A = 4)
24.289      0.04777        14 (A = 4)
24.344      0.04786        25 (A = 4)
24.562      0.04896        158 (A = 4)
25.000      0.05113        1,333 (A = 4)       2,000 (A = 3)
32.000      0.08399        2,000 (A = 3)       2,000 (A = 2)
==========  =============  ==================  ==================

Both assisted limits exceed the plain limit, with one failed member by a factor of 2.76 and with two
by 2.20 in raw bit error rate. The A column gives the prior of the points around each limit. The second table gives the failures out of 2,000 at each point that the
bisections visited, with the mean decision error rate r of the pool, which comes close to the raw bit
error rate of the page at the same sigma. The run on commit d83c36f (``make accuracy
ACCURACY_ARGS="--jobs 2"``), whose accuracy code is the present one, took 3,815 s on 2 processes at a
one-minute load average between about 20 and 25, its own processes included. Its min-sum sweep took
905 s, the two assisted sweeps 1,780 s and the sum-product sweep 1,130 s, and the plain sweeps visited
the same points with the same failures as the run on commit f914837.

Calibration limit
^^^^^^^^^^^^^^^^^

``--calibration`` replaces the other sweeps with three on pages of a late retention bucket (bucket 4
by default, ``--cal-bucket``), whose states are moved down by 24 x s / 15 DAC steps as in the default
cell model and are read at zero offsets. The sweeps differ only in the LLR table. The fresh table is
that of a bucket-0 page at the same sigma, the own table is quantized from the bucket's own region
likelihoods, and the fitted table is the row that ``cal.fit`` writes from a histogram of sampled
codewords. At each sigma 256 sampled codewords (``--cal-samples``) are decoded with the fresh table,
from generators seeded with [round(1000 s), chunk, 3]. Those that converge to their written codeword
are counted into one row by ``cal.Histogram`` at W = 24, and the row is fitted at CAL_SCALE 55
(``--cal-scale``) and CAL_MIN 1 (``--cal-min``). A skipped row leaves the fresh table in use, as the
hardware leaves the shadow row. The limits are searched over sigma 8 to 14 (``--cal-low`` and
``--cal-high``) with the bisection of the plain limit, and the raw bit error rate is that of the late
bucket at that sigma. The target is a fitted limit of at least 0.95 of the own limit and above the
fresh limit.

=========  ===============================  ===========  ================
Table      Table at the limit               Limit sigma  Limit (raw BER)
=========  ===============================  ===========  ================
fresh      15 12 7 2 -15 -12 -7 -2          11.319       0.01765
own        10 5 2 0 -13 -7 -5 -2            11.894       0.01964
fitted     10 5 2 0 -13 -7 -5 -2            11.894       0.01964
=========  ===============================  ===========  ================

The fitted limit is 1.000 of the own limit and 1.113 of the fresh limit, so both targets are met.
Between sigma 11.0 and 12.125 the fitted table equals the own table, so both sweeps visited the same
points with the same failures (0, 1, 5, 33 and 333 of 2,000 at sigma 11.0, 11.75, 11.844, 11.938
and 12.125). The fit learns only from codewords that the fresh table decodes. Of the 256 sampled
codewords 256 were counted at sigma 11.0, 148 at 11.75 and 29 at 12.125, and none at 12.5 and 14.0,
where the fresh table fails almost every codeword, so the row was skipped there. The run of ``make
accuracy ACCURACY_ARGS="--calibration --jobs 3"`` on commit 7bb3763 took 1,917 s on 3 processes.

Error floor (make floor)
------------------------

``make floor`` decodes 10,000 codewords with the min-sum model at each of three points below the
correction limit and prints the failures at each. The points are the sigmas at which the raw bit
error rate of the hard page is 0.7, 0.8 and 0.9 times 0.01685, the min-sum limit at a scale of 1.25
with the earlier cap of 15, so that both caps are measured on the same codewords. The channel, the
table scale, the decoder settings and the seeding of the codewords are those of ``make accuracy``.
The target writes ``floor/report.txt`` in the build folder, and ``FLOOR_ARGS`` passes options to
``ugr_model.floor`` (``--magnitude-max``, ``--limit``, ``--count``, ``--scale``, ``--offset`` and
``--jobs``). It exits non-zero when a point does not decode every codeword. The failure count is
reported and is not a pass criterion.

========  ======  =======  =================  ================
Fraction  Sigma   Raw BER  Failures, cap 7    Failures, cap 15
========  ======  =======  =================  ================
0.7       16.116  0.01180  0 of 10,000        58 of 5,000
0.8       16.594  0.01348  0 of 10,000        25 of 5,000
0.9       17.051  0.01517  0 of 10,000        16 of 5,000
========  ======  =======  =================  ================

With the cap of 7 no codeword failed at any point. The cap-7 column comes from ``make floor
FLOOR_ARGS="--jobs 2"`` on commit f914837, which took 663 s on 2 processes at a one-minute load
average between about 10 and 15, its own processes included. The earlier run on commit 3b00cdb gave
the same failures. The cap-15 column was measured earlier with ``FLOOR_ARGS="--magnitude-max 15
--count 5000"`` on the first 5,000 of the same codewords, and every one of its 99 failures ended
with more than 35,000 wrong bits. That run took 905 s on 6 processes at a load average of about 40.

With the cap of 15, between 0.25 % and 1.2 % of codewords failed at every sigma from 15 to 17.44 in
the two tables, and each failure at sigma 15 and at the floor points ended with more than 35,000
wrong bits. The subtraction of Rold assumes that a posterior equals the channel LLR plus the messages that its rows
hold for it, and saturation at 31 breaks that sum. In the codeword of ``floor.regression_codeword``
(batch 1, codeword 87 at sigma 15) decoded with the cap of 15, every decision was right after
iteration 2 and about 11,700 posteriors were saturated.
Bit 14,358 had a channel LLR of -12 and five messages of -14, a sum of -82 stored as -31. In
iteration 3 four of its rows lowered their messages to -12, -10, -8 and -8, each decrease was taken in
full from the stored -31, and the posterior fell to -13 while the sum was still -64. Row 13 then
computed Q = -13 - (-14) = +1, the wrong sign for a bit whose decision was right. A small or wrongly
signed Q becomes min1 of its row and lowers the messages to the other 44 bits of the row, which drains
their saturated posteriors in the same way, and by the end of iteration 4, 36,628 decisions were
wrong. With five messages of up to 14, a posterior saturated at 31 can stand for a channel LLR as low
as -39. The cap of 7 limits the five messages to 30 in all, so a saturated posterior keeps at least 1
of its own sign when every message shrinks.

Escalation
----------

``escalation.run_job`` follows the section Escalation of the chapter Algorithms through stages H, R,
T and S. The completion holds tag, status, corrected_bits, iterations, steps, final_offsets, epoch and
the five flags. The model does not sample jobs for the online calibration, so calibrated is always 0,
and the cases leave CAL_CTRL.enable at its reset value of 0. A read that fails sets sense_error and counts as a failed decode, and the offsets,
iterations and corrected bits stay those of the last decode that ran. A converged decode that fails
the verifier ends the job UNCORRECTABLE at once. The information bytes of a verified decode are the
expected DRAM contents.

Stage H reads at the offsets that the caller found in the history. Every read of stages H and R that
reached a decode gives the job's estimator one observation (offsets, ones count, load syndrome
weight), and stage T reads at the estimate from the estimator settings of the job's epoch and page
type. A stage-T read that fails is repeated at the same offsets, ``T_READ_TRIES`` reads in all. Stage S
senses 2P strobes around the stage-T offsets with the P and step of the epoch, forms the region of
every bit from the stage-T page, maps it through the LLR row of the epoch, page type and bucket with
``llr.map_regions`` and decodes with ``ms.decode`` at the epoch's min-sum settings. The stage-S read
counts as one step. After a RETRY or SOFT verdict the completion carries the offsets to write to the
history in ``history_write``, and the caller applies them.

Read-level history and estimator
--------------------------------

``track.History`` keeps 1,024 sets of four ways, each with a valid bit, the key {die, ptype, group},
four offsets and a rank (0 most recent). ``lookup`` returns the hit and the offsets and makes a hit
the most recent, ``update`` writes a held key in place or takes the lowest invalid way, else the way
of rank 3, and ``clear`` sets the rank of way w to w. ``ways(set)`` gives the ways for checks.
``track.Estimator`` keeps the best and second-best observation of one job, and ``estimate`` applies the
formula of the section Valley estimator with integer floor shifts.

The case generator carries one history through the jobs of a case in their order in the case
description, using the epoch-1 outcome of each job for its update. Jobs with distinct keys do not
depend on that order. Every job has a block of its own unless the case names one, so only jobs that
the case gives a shared die, block group and page type, or a shared set, meet in the history. A case
in which they meet must fix their order through the stimulus, for example by a tag share of one on
their channel and the request flag that waits for the previous job of the tag. A job whose update
differs between epochs, or that may be aborted, must not be looked up again by a later job, and the
generator refuses such a case.

Statistics
----------

``stats.DieStats`` keeps the 17 counters of each die as the section Statistics of the chapter
Interface defines them, saturating at 0xFFFFFFFF, with ``add(completion)``, ``counters(die)`` and
``clear(die)``. A completion carries its die for this.

Stripes
-------

``stripe.Slots`` holds the four slots of the section Stripes of the chapter Interface. It is driven one
event at a time, in the order in which the block takes them, and the order is the caller's choice.

================================  ======================================================================
Call                              Event
================================  ======================================================================
``open(slot, N)``                 STRIPE_OPEN write, returns the new generation or None when refused
``close(slot)``                   STRIPE_CLOSE write
``accept(stripe)``                acceptance of a request with a role, returns the job's binding
``drain(binding, die, C, word)``  first pair of a member's final decode, with die = channel x 8 + die,
                                  returns whether the member is accumulated
``verdict(binding, ok)``          verdict of a member, counted when it was accumulated
``end(binding, ...)``             completion command of a member, with ``break_slot`` for ERASED or no
                                  final decode and ``aborted`` for ABORTED
``target_leaves(binding)``        outcome of a recorded target: WAIT, REFUSED, REBUILD or ASSIST
``admitted(binding, C)``          C check of an admitted target
``target_done(binding)``          completion of the target, which frees the slot
``status(slot)``                  STRIPE_STATUS
================================  ======================================================================

A binding carries the job's stripe_error flag. The accumulator is the XOR of the final hard decisions of
the accumulated members, the first one written instead. ``escalation.run_job`` gives those decisions in
``final_word``, which is the word of a converged decode (also one that the verifier then refuses) or
the min-sum output after the last iteration of a stage S that did not converge, and None for an ERASED
job and for a job whose last read failed.

``stripe.K`` is computed when the module is loaded as the CRC-32C of 4,124 zero bytes, and it comes to
0xC382593F. ``run_job`` and ``verify`` take a ``crc_correction`` that is XORed onto the computed CRC,
which is K for a bound PARITY job with an even N and 0 otherwise. For a target with m failed members,
``run_job`` takes ``assist = (accumulator, m)`` and adds ``stripe.assisted_llrs`` of A[min(m, 4)] of
the epoch's ``prior`` to the channel LLRs of stage S before the min-sum decode. The flag parity_assist
is set when that decode runs, so a target whose stage-S read fails does not carry it.

Where the section Stripes leaves an order open, the model takes the following one. A member whose die
is already in the mask, or that comes after N reservations, is refused untouched before its C is
compared, so only an otherwise acceptable member with another C breaks the slot. An ERASED member and
a member without a final decode carry stripe_error whether or not they are bound.

Cells and sensing
-----------------

A word line holds 38,144 cells (149 x 256, the longest codeword). Each cell stores one of 16 states,
and each state carries one bit for each of the four page types. A page of page type p holds bit p of
the state of every cell. Page address, word line and page type are related by

* word line = page / 4
* page type = page mod 4

and a request whose ptype differs from page mod 4 is a testbench error. A codeword of C block columns
occupies cells 0 to C x 256 - 1, so codeword bit n is bit p of cell n.

The states are placed on a voltage scale in DAC steps, the unit of a read offset. Read level k (1 to
15) lies between states k - 1 and k at V(k) = 64k - 32 DAC steps. The state-to-bit map is a Gray code,
so each read level changes the bit of exactly one page type, and the erased state (state 0) reads 1 on
every page.

=====  ====  ====  ====  ====  =====  ====  ====  ====  ====
State  pt 3  pt 2  pt 1  pt 0  State  pt 3  pt 2  pt 1  pt 0
=====  ====  ====  ====  ====  =====  ====  ====  ====  ====
0      1     1     1     1     8      0     1     1     0
1      1     1     1     0     9      0     0     1     0
2      1     1     0     0     10     1     0     1     0
3      1     1     0     1     11     1     0     1     1
4      1     0     0     1     12     0     0     1     1
5      1     0     0     0     13     0     0     0     1
6      0     0     0     0     14     0     1     0     1
7      0     1     0     0     15     0     1     1     1
=====  ====  ====  ====  ====  =====  ====  ====  ====  ====

Each page type therefore uses three or four read levels. Read level j of a page type is the j-th of
its levels in ascending order, and offset j of a read request moves it.

=========  ==================  ========================
Page type  Array levels        Nominal voltages (steps)
=========  ==================  ========================
0          1, 3, 5, 11         32, 160, 288, 672
1          2, 8, 13, 15        96, 480, 800, 928
2          4, 7, 9, 14         224, 416, 544, 864
3          6, 10, 12           352, 608, 736
=========  ==================  ========================

A cell holds an integer voltage v in DAC steps. A page of type p with n levels (3 or 4) is sensed at
the signed offsets o[0] to o[3] as

    bit = 1 XOR (the number of j below n with V(level j) + o[j] <= v) mod 2

where offsets j of n and above are ignored. This rule is exact for every offset, including offsets
that move one level past its neighbour. With offsets of zero and voltages inside their states, the bit
is the Gray-code bit of the state.

A soft read of 2P strobes senses page k (0 to 2P - 1) at the offsets
``o[j] + (k even ? +1 : -1) x (k / 2 + 1) x step``, each saturated to -128 to 127, in the order k = 0,
1, 2 and so on. A read of one strobe senses at the offsets themselves.

Voltage generator
-----------------

The generator draws each cell's voltage from a Gaussian around its state, shifts it for retention,
adds read-disturb noise, and rounds the result to an integer. The mean of state s is 64s (the erased
state is at -64). Its standard deviation is sigma for programmed states and sigma_erased for the
erased state. Retention moves every programmed state down by ``retention[bucket] x s / 15`` DAC
steps, so higher states lose more. The retention shifts of buckets 0 to 7 are 0, 6, 12, 18, 24, 32, 40
and 48 unless the case sets them, so in bucket 7 the top state crosses its lower read level and a
page reads well only near the offsets that ``cells.valley_offsets`` gives. Read disturb adds to each cell of states 0 to 3 an exponentially
distributed upward step with mean ``disturb x (4 - s) / 4``. Every word line has a random generator of
its own, seeded from the case seed, channel and job index, so a case gives the same files on every
run.

Directed word lines are built differently.

============  =====================================================================================
Kind          Construction
============  =====================================================================================
noise         the Gaussian generator above
clean         voltages near the state means, clipped at least 4 steps inside the read levels, so
              every page reads without error at zero offsets
errors        a clean word line in which exactly n cells of the codeword are moved across one of
              the requested page type's own levels, so that page has exactly n raw bit errors at
              zero offsets and the other pages none
retry         cells placed within a few steps of the levels of the requested page type moved by
              the offsets of one retry row, so the page reads without error at those offsets and
              with more than one percent of errors at zero offsets or at offsets 8 steps away
erased        every cell in the erased state
bad_crc       a clean word line whose codeword was encoded from data with an inverted CRC field
hopeless      the Gaussian generator with sigma 48, which fails every stage
placed        as retry, at the offsets the job names instead of a retry row
============  =====================================================================================

A job group with ``want`` draws the word line again, from a generator seeded with an attempt number
as well, until the model gives the wanted outcome: a status name, ``T`` for a RETRY decided by stage T
or ``S`` for a SOFT completion. At most 64 word lines are drawn, and a case that none of them meets is
refused. This shapes only the stimulus, since the expected completion is still the model's.

The requested page holds a codeword. The other three pages of its word line hold random bits.

Case descriptions
-----------------

A case description is a TOML file in ``dv/tests/cases``. Every key is optional.

====================  =================================================================================
Key                   Meaning
====================  =================================================================================
seed                  seed of every random choice
code                  matrix file of the code, ``code_r16.txt`` when absent
program_code          write the CODE window even for the default code
erased_threshold      ERASED_THRESH, 256 when absent
bf                    table with thresholds, weight and iter_limit
cells                 table with sigma, sigma_erased, retention (8 values) and disturb
retry.rows            four lists, one per page type, of retry rows of four offsets
estimator.gains       four lists of ones gain, syndrome gain and limit, one per page type, zero when
                      absent
soft                  pairs and step, four numbers each, one per page type; P = 1 and step 0 when
                      absent
llr                   default, the 8 region LLRs of every page type and bucket, and ptype, a table of
                      rows for single page types; zero when absent
ms                    min-sum offset, iter_limit and fixed
history.group_shift   HIST_CFG group shift, 0 when absent
epochs                array of tables, each with any of retry.rows, estimator, soft, llr, code, bf and
                      ms, giving the tables of epochs 2, 3 and so on; a table not named is that of
                      epoch 1, and code, bf and ms not named are those of the epoch before
epoch_count           number of epochs the run may reach, 1 + the length of epochs when absent
tag_share             four numbers of tags, one per channel, instead of the even split
jobs                  array of tables: channel, kind, count, ptype, bucket, gap, errors (kind errors),
                      row (kind retry), offsets (kind placed), sigma (kind noise), die, block, want,
                      fail_reads, abort, after_previous, defer_update, clear_history and code (the
                      code the page is written with, the case code when absent)
stripes               array of stripe tables (subsection Stripes of section Case folder)
====================  =================================================================================

Each job gets a word line of its own. Job n of channel c has die n mod 8, plane (n / 8) mod 4, block
1,024 c + n and a random word line, and a random page type, unless the job names a die, a block or a
page type. ``after_previous`` sets request flag bit 1, so the request waits gap cycles after the
completion of the previous job of its tag. ``defer_update`` holds the job's history update back
until the next job of its channel is looked up, for a test that stretches the job's escalation
across the updates of other jobs. ``clear_history`` empties the history before the job is looked
up, for a test that clears it once every earlier job has completed. The tags are
split evenly among the channels in use, and job n takes tag n modulo its channel's share. The
configuration script checks the block identifier, sets DATA_BASE to 0x10_0000_0000 and META_BASE to
0x20_0000_0000, writes the tables and the decoder settings, commits, checks that epoch 1 is active,
enables the channels in use and starts the request lists. A case whose code or settings a commit would
refuse, or that has a key not listed above, is rejected. ``code.commit_cause`` decides the refusal.
It returns the cause that COMMIT_STATUS reports for a matrix with its CODE_BF and CODE_MS settings,
the first broken rule in the order 1, 4, 2, 3, 5, 6 of the Interface chapter (section Commit and
epochs), or 0.

Epoch 1 takes the top-level retry rows. Epoch n from 2 on takes entry (n - 2) mod k of the k tables
of ``epochs``, so a long run can commit often with a few tables. The CODE shadow (the matrix,
CODE_BF and CODE_MS) is kept from one commit to the next, so ``epoch<n>.txt`` writes CODE_DIM and
only the entries inside the new R x C that differ from the shadow, and entries outside it keep stale
values that the compile must ignore. A case whose list of epochs, taken round again, would give an
epoch other code settings than the shadow holds is rejected. A job whose page was written with
another code than its epoch's reads C x 256 cells of its word line all the same, and a job with
``want`` is searched in the first epoch with the code of its page. A job of ``jobs`` gets one
expected completion and one read list for every epoch from 1 to epoch_count, because the model cannot
know which epoch a job captures when a commit falls inside the traffic. The row of a retry job names a
row of epoch 1.

``fail_reads`` lists reads of the job, counted from 0 for the stage-H read, that the testbench will
make fail (by a timeout, a malformed page or a flush). The model treats them as the Escalation
section of the Algorithms chapter does, so the flag sense_error is set and the read counts as a
failed decode of its stage. ``abort = true`` marks a job that a test may abort. It gets an extra ABORTED
completion for every epoch from 0 to epoch_count, with zero iterations and corrected bits and no
data. Its steps, offsets and flags depend on when the abort came, so their care bits are clear, and
the testbench checks steps and offsets against the reads it saw.

=====================  ==========================================================================
Case                   Content
=====================  ==========================================================================
``smoke``              every job kind but placed on channel 0, with two retry rows per page type
``hard_traffic``       32 noise jobs per channel at sigma 12.5, averaging three iterations
``retry_rows``         pages clean only at retry rows 0, 3, 4 and 31, and hopeless pages with and
                       without retry rows
``code_r20``           the R = 20 code written to the CODE shadow before the first commit
``bf_limit``           decoder settings other than the defaults, with an iteration limit of 3
``top_abort``          abortable jobs on channel 2 (a clean, a hopeless and noise pages) with an
                       iteration limit of 60, noise traffic on the others
``top_quiesce``        three retry jobs and noise on channel 1, noise on the others
``top_flush``          a retry job on channel 3 whose stage-H read fails, noise on the others
``top_commit``         three epochs whose retry tables hold the good row of the retry pages at
                       rows 2, 1 and 0, and a row that only epoch 1 has
``top_commit_rate``    the hard traffic of ``top_throughput`` with 12 epochs of two alternating
                       retry tables (``top_commit_rate_long``: 200 jobs per channel, 32 epochs)
``top_commit_code``    four epochs with R = 16, 20, 16 and 20, and four phases of jobs per channel
                       whose pages are written with the code of the matching epoch
=====================  ==========================================================================

The top-level cases, named after their tests, are described in the Testbench chapter. The table
lists those that use the keys above.

Case folder
-----------

The case generator turns a case description into a folder of files.

============================  =========================================================
File                          Content
============================  =========================================================
``array<n>.idx``              word lines of the NAND array of channel n (0 to 3)
``array<n>.hex``              cell voltages of those word lines
``req<n>.txt``                request list of channel n
``apb.txt``                   configuration script
``cpl.txt``                   expected completions of every channel
``reads.txt``                 offsets of every read of every job and epoch
``fail.txt``                  reads that the testbench makes fail
``epoch<n>.txt``              shadow writes of the tables and code of epoch n (2 to
                              epoch_count)
``dram.hex``                  expected DRAM images of the jobs that write data
``stats.txt``                 expected per-die statistics counters, or empty
============================  =========================================================

Every file is hexadecimal text without a ``0x`` prefix, one record per line, with the fields
separated by single spaces in a fixed order, so that ``$fscanf`` with ``%h`` fields or ``$readmemh``
reads it. Signed fields are two's complement at the stated width.

NAND array file
^^^^^^^^^^^^^^^

``array<n>.idx`` starts with one line holding the number of word lines N. Then follow N lines, one per
word line, in the order of their cells in ``array<n>.hex``.

=====  =====  ==============================
Field  Width  Meaning
=====  =====  ==============================
die    3      die
plane  2      plane
block  12     block
wl     10     word line (page / 4)
=====  =====  ==============================

``array<n>.hex`` is a ``$readmemh`` file of 16-bit words, one per line. Word line i of the index
occupies lines i x 38,144 to i x 38,144 + 38,143, cell 0 first. Each word is the signed cell voltage
in DAC steps. A read of a word line that is not in the index is a testbench error. The array does not
change during a run, so a page reads the same at the same offsets every time. A page of a code with C
block columns is sensed from cells 0 to C x 256 - 1 and returned as C x 4 beats, where C is the
column count that the read request carries.

Request list
^^^^^^^^^^^^

``req<n>.txt`` holds the requests of channel n in the order in which they are presented, one per
line. The line number (from 0) is the request index.

======  =====  ================================================================
Field   Width  Meaning
======  =====  ================================================================
gap     32     cycles to wait after the previous request of the list was
               accepted (or after the start of traffic) before presenting this one
tag     6      tag
die     3      die
plane   2      plane
block   12     block
page    12     page
ptype   2      page type (page mod 4)
bucket  3      retention bucket
flags   8      bit 0: duplicate, presented while the tag is in flight and
               expected to be dropped; bit 1: wait gap cycles after the
               completion of the previous job of the tag as well; other bits zero
stripe  8      ``stripe_t`` of the request: role in bits 7:6 (0 NONE, 1 MEMBER,
               2 PARITY, 3 TARGET), slot in bits 5:4 and generation in bits 3:0
======  =====  ================================================================

Tags are shared by the four channels. Unless the duplicate flag is set, the testbench holds a request
until every earlier job of that tag, on any channel, has completed, so the list can reuse tags freely.

Configuration script
^^^^^^^^^^^^^^^^^^^^

``apb.txt`` is replayed on the APB port from reset, in parallel with the request lists. Every line
has an opcode character and three fields of up to 32 bits.

======  =========  ==============  ===========  =============================================
Opcode  Field 1    Field 2         Field 3      Action
======  =========  ==============  ===========  =============================================
W       address    data            pslverr      write, and check PSLVERR against field 3
R       address    expected value  mask         read, and check (PRDATA & mask) == value and
                                                PSLVERR low
P       address    expected value  mask         read repeatedly until (PRDATA & mask) == value
D       cycles     0               0            wait
E       count      0               0            wait until count completions have arrived on
                                                all channels together
G       0          0               0            start presenting the request lists
======  =========  ==============  ===========  =============================================

Table writes use the shadow windows of the register map, and a commit is a write of the commit
register followed by a poll of the commit status and a check of the epoch. Request lists are not
presented before the ``G`` line, which normally follows the first commit. LLR_PRIOR is written with the
LLR shadow of each epoch. A case with stripes opens every slot after the first commit with a ``W`` line
that writes N to the slot's STRIPE_OPEN register and expects PSLVERR low, followed by an ``R`` line on
the same register that checks the new generation (mask 0xF).

Expected completions
^^^^^^^^^^^^^^^^^^^^

``cpl.txt`` holds one line per job and epoch. A job is named by its channel and request index. When a
job could capture either of two epochs (a commit under traffic), it has one line for each, and the
scoreboard takes the line whose epoch matches the epoch seen at admission.

==============  =====  ==========================================================
Field           Width  Meaning
==============  =====  ==========================================================
chan            2      channel
index           32     request index in ``req<chan>.txt``
tag             6      tag
status          3      completion status (encoding of ``cpl_status_e``, 7 PARITY)
corrected_bits  16     corrected bits of the deciding decode
iterations      8      iterations of the deciding decode
steps           6      reads issued after stage H
offset0..3      8      final offsets, signed, four fields
epoch           16     epoch number
flags           5      bit 0 sense_error, bit 1 xfer_error, bit 2 stripe_error,
                       bit 3 parity_assist, bit 4 calibrated
image           32     image number in ``dram.hex``, or ffffffff for no data
care            8      fields checked: bit 0 status, bit 1 corrected_bits,
                       bit 2 iterations, bit 3 steps, bit 4 offsets, bit 5 epoch,
                       bit 6 flags, bit 7 DRAM data
==============  =====  ==========================================================

A job whose outcome depends on timing (an abort, for example) clears the care bits of the fields that
the model cannot predict. A job that may be aborted has, for each epoch, its real line and an ABORTED
line, and the scoreboard takes the one whose status matches. A request with the duplicate flag has
no line. A PARITY completion has an image, which is the rebuilt page.

Read lists and failed reads
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``reads.txt`` holds one line per read that the model issues for a job in an epoch, the stage-H read
first and failed reads included.

======  =====  ==============================================
Field   Width  Meaning
======  =====  ==============================================
chan    2      channel
index   32     request index
epoch   16     epoch number
read    8      read number, 0 for stage H
offset  8      four fields, the offsets of the read, signed
======  =====  ==============================================

``fail.txt`` holds one line {chan, index, read} per read listed in a job's ``fail_reads``, in the
order of the jobs in the case description. A stage-S read with its strobes is one read. The
``epoch<n>.txt`` files use the opcodes of the configuration script and hold only shadow writes, so
that a test can replay one and then commit when it chooses.

Expected statistics
^^^^^^^^^^^^^^^^^^^

``stats.txt`` holds one line per die, the die followed by its 17 counters in counter order (counter
16 is PARITY), as the counters read after every job of the case has completed once. It is empty when a
job has more than one possible outcome (a job of ``jobs`` in a case with several epochs, or a job that
may be aborted). The pages of stripes have one outcome each, that of their own epoch.

Expected DRAM image
^^^^^^^^^^^^^^^^^^^

``dram.hex`` is a ``$readmemh`` file of 256-bit words (64 hex digits, most significant first). Image m
occupies words m x 129 to m x 129 + 128. Words 0 to 127 are the user data that a job of tag t writes
at DATA_BASE + t x 4,096 + 32w, and word 128 is the metadata at META_BASE + t x 32. Byte lane b of a
word (bits 8b + 7 to 8b) is codeword byte 32w + b, as on the AXI data bus. The scoreboard compares the
DRAM contents of the tag with the image when the completion arrives. It takes DATA_BASE and META_BASE
from the writes of the configuration script.

Stripes
^^^^^^^

Every table of ``stripes`` describes one stripe, that is N data pages and their parity page. One data
page is the target, and the other N - 1 data pages and the parity page are the N members. Every page of
a stripe is written to the NAND array like any page, on the (channel, die) pair that the table gives,
and the parity page holds the XOR of the N data codewords in every bit. All pages of a stripe share a
page type, a word line and page address, and bucket 0. The block of a page is 1,024 c + 1,023 - s on
channel c for slot s, so the stripes of a case never share a word line with each other or with the jobs
of ``jobs``.

=============  ===================================================================================
Key            Meaning
=============  ===================================================================================
slot           stripe slot, 0 to 3, at most one stripe per slot in a case (required)
members        array of the N members (1 to 31) in submission order, each an inline table with
               channel, die and optionally parity, kind, sigma and epoch (required)
target         inline table with the channel and die of the target and optionally sigma and
               epoch (required)
ptype          page type of the stripe, random when absent
target_first   submit the target ahead of the members, false when absent
gap            cycles between one request of the stripe and the next, 0 when absent
prior          A[1] to A[4] of LLR_PRIOR for the stripe's page type in every epoch, zero when absent
=============  ===================================================================================

Exactly one member has ``parity = true``. The target and the members lie on N + 1 distinct (channel,
die) pairs. The ``kind`` of a member is one of the following.

=========  =========================================================================================
Kind       Page
=========  =========================================================================================
noise      the Gaussian generator at the member's sigma (that of ``cells`` when absent), drawn again
           until the member's job succeeds
fail       the Gaussian generator at the member's sigma (20 when absent), drawn again until the
           member's final decode does not converge, so that it is counted as failed
erased     every cell in the erased state, so the member completes ERASED and breaks the slot
bad_crc    a codeword with a wrong CRC field on a clean word line, so the member's decode converges
           and its CRC check fails. A data member has its CRC field inverted. The parity page has the
           field of the other rule, the CRC-32C of its own bytes 0 to 4,123 XOR K when N is odd and
           without K when N is even
=========  =========================================================================================

The target's page is drawn with the Gaussian generator at its sigma, that of ``cells`` when absent, and
it is not drawn again. Two stripes of one page type must give the same prior.

The ``epoch`` of a page (1 when absent, at most epoch_count) is the epoch in which the test admits
it. A page is written with the code of its epoch. The parity page is the codeword, under the code of
its own epoch, of the XOR of the data pages' information bits, bad CRC fields included. Where every
data page has that code, this is the XOR of the data pages as they are written. A case can therefore
commit a code of another R while a stripe is open and place members or the target on either side of
that commit.

The configuration script opens the slot of every stripe after the first commit. The requests of the
stripes lead their channels' lists, ahead of the jobs of ``jobs``, and take the first request indices
and tags of their channels. The requests of an earlier epoch come first. Within one epoch, stripes
follow one another in the order of the description, and within a stripe the members come in their
order, with the target ahead of them or after them. Each request of this sequence is meant to be
presented ``gap`` cycles (the gap of its stripe) after the one before it, the first one after the start
of traffic, and its gap in ``req<n>.txt`` is set so, counting from the previous stripe request of its
channel. A case whose stripe requests on a channel outnumber the tags of its share is refused, because
a waiting target would hold back a later request with its tag. Every member is bound and on a die of
its own, so the outcome of the target does not depend on the order or the timing of the requests within
one epoch. The model drains the members in submission order with the C of each member's epoch, so a
member whose C differs from that of the first accepted one breaks the slot, and the test must let the
pages of an epoch go only after those of the epochs before it have completed. A member of kind erased
breaks the slot when its completion command is sent, and whether the other members drain before or
after that depends on timing, so the care bit of their flags is clear. The members and the target get
one line and one read list each, those of their own epoch. A member is decoded with the tables of its
epoch, and the target's C check, rebuild or assisted decode uses those of the target's epoch. The
generator refuses a case with stripes and abortable jobs.

Tests
-----

The suite in ``dv/model/tests`` checks the code limits, the absence of 4-cycles, the rank of the
parity part, the ROM against the default matrix, the CRC check value (0xE3069283 for ``123456789``),
a zero syndrome for encoded data of both codes, the sensing rule and the Gray code, error-free reads
at zero noise, the directed word lines, the decoder against known patterns and against the bit-by-bit
transcription, the stop rule with flips in flight, the escalation stages including stage T with a
repeated read and stage S against a decode by hand, the history's set index, groups, victim choice,
ranks and clear, the estimator's best and second observation, both terms, the limit and the
saturation, the commit causes alone and in their order, the iteration limits of 0 and 63, the statistics counters with their histogram edges and saturation, and the case files, including the lines
and read lists per epoch, the cycling of the epoch tables, failed reads, the ABORTED lines, the tag
shares, the history carried through a case, the request flag, the statistics file and the refusal of
table values that the registers cannot hold.

The stripe tests check K against a bit-by-bit CRC-32C of 4,124 zero bytes and against 0xC382593F, and
the parity CRC rule on random stripes of 1 to 31 data pages, where the rule of the other parity of N
must fail. They rebuild a target from N random members in random order, check the saturation of the
assisted LLRs and the choice of A[min(m, 4)], compare the final decisions of a member that does not
converge and an assisted stage S with min-sum decodes by hand (on a page that the plain decode fails
and the assisted one corrects), and check the K rule of a PARITY job. The slot tests cover the
generations and refusals of STRIPE_OPEN, binding and stale jobs, every row of the member table, second,
stale and refused targets, every target outcome, the C checks and the freeing of a slot. The case tests
generate exact rebuilds with members on all four channels for N = 4, 5, 7 and 8, assisted targets with
one and two failed members, a parity page with the CRC field of the other rule for N = 3 and 4 and an
erased member, and check the request field, the slot opening and LLR_PRIOR lines, the completion lines
and flags, the rebuilt image, the PARITY counter, the submission order and gaps, and the refusal of bad
stripe tables. The accuracy tests check that a turned codeword is a codeword, the accumulator errors,
the prior from an error rate and an assisted decode that follows a right and a wrong accumulator.

The suite of 200 tests ran in 158 seconds with ``python3 -m pytest dv/model/tests -q`` (pytest-xdist
is not installed), using 72 s of CPU time at a one-minute load average of about 23 with other jobs. The measurements of ``bfstats`` and ``codegen --check`` take minutes and are not part of
the suite.
