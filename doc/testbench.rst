Top-level testbench
===================

The top-level testbench drives ``ugr_top`` through all of its ports with bus-functional models and
checks every completion against the reference model. It is module based SystemVerilog, built once
with Verilator, and each test is one run of that build with a scenario named by ``+test`` and a case
folder named by ``+case``. The case folder is written by the reference model from a case description
in ``dv/tests/cases`` (chapter Reference model, section Case folder). Every expected value comes
from the model or, for the few checks that sections Scoreboard and Tests name, from a rule of the
specification, and none comes from the design.

Structure
---------

``ugr_top_test`` (``dv/tests``) is the simulation top. It holds the scenarios and instantiates
``ugr_tb_harness`` (``dv/tb``), which contains the design and the models below. State that several
models share (the cycle count, the jobs in flight, the reads owed per tag, the DRAM contents) lives in
the package ``ugr_tb_pkg``.

======================  ===========================================================================
Module                  Role
======================  ===========================================================================
ugr_tb_seq_bfm          channel sequencer of one channel: senses the NAND array file, returns pages
                        and markers, injects faults
ugr_tb_apb              APB4 manager: register and table access, commit, channel control, replay
                        of the case's configuration script
ugr_tb_dram             AXI4 write subordinate with a memory image
ugr_tb_req              request ports, driven from the case's request lists
ugr_tb_scoreboard       completion ports, comparison with the expected completions and DRAM images
ugr_tb_chk              protocol assertions, bound into ``ugr_top``
ugr_tb_harness          clock, reset, instances, watchdog
======================  ===========================================================================

The clock runs at 450 MHz. The cycle count advances on the falling edge, so every model samples the
same count at a rising edge. The reset input starts high and falls before the first edge, so that the
asynchronous reset sees an edge whatever the random initial state.

Channel sequencer model
^^^^^^^^^^^^^^^^^^^^^^^

Each model loads ``array<n>.idx`` and ``array<n>.hex`` of its channel and senses a page exactly as the
Reference model chapter states. Read level j of the page type lies at ``64 x level - 32`` plus offset
j, and the bit is 1 XOR the parity of the number of levels at or below the cell voltage. A read of N
strobes returns N pages in strobe order at the saturated strobe offsets. Each page has the number
of columns C that its read request carries.

A read becomes ready ``tR`` cycles after it is accepted, with ``tR`` uniform between two settings.
Among ready reads the model sends either the oldest or a random one, a page at a time, so pages of
different reads come back out of order. Beats leave at a programmed rate (2/3 beat per cycle is the
rated 2.4 GB/s), with optional random gaps, and ``rd_ready`` and ``rd_cancel_ready`` are random at
programmed percentages.

The model keeps the read rules of the Interface chapter. A cancel of an owed read that has not
started gets a one-beat cancel marker, a page already started is finished first, and a cancel of a
read that has ended is ignored. A FLUSH is answered with a flush marker after every page and marker
of the reads accepted before it. A model can be reset with the block, dropping what it owes, or keep
its reads across a block reset, and a test can reset it alone (as firmware does after a cancel
timeout). It also checks the block's side: the first request after a block reset must be a FLUSH,
no READ may come before the flush marker has returned, a tag may have only one read owed on any
channel, the generation must advance by one with every read of a tag, the strobe count must be 1, 2,
4 or 6, ptype must equal page mod 4, and no READ may be presented while a cancel of the same read id
waits.

Faults are attached to the next read of a given tag:

================  ==================================================================================
Fault             Behaviour
================  ==================================================================================
short, long       the first page has the given number of beats fewer or more
wrong strobe      the first page carries strobe index + 1, so a single-page read stays open and
                  answers a cancel with a marker, because the block ends a read only at strobe N - 1
late              tR is longer by the given number of cycles
hang              no page, and a cancel is answered with a marker
hang, deaf        no page and no marker until the model is reset
stale after       a copy of the last page is sent again, under the same read id, some cycles later
stale before      a page under the read id of the next generation is sent before the real page
================  ==================================================================================

A hold setting stops a model from starting pages (flush markers still go), and a per-tag pass lets
chosen reads through a hold. The latency and reset tests use them to line pages up. A second hold
stops only soft reads (strobe count above 1), so a test can let the soft reads of four channels start
together.

APB, DRAM and request models
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The APB model performs one transfer at a time with a setup and an access phase. It replays
``apb.txt`` line by line, checks PSLVERR and read values as the script states, and starts the request
lists at the ``G`` line. It also notes DATA_BASE, META_BASE and CODE_DIM for the other models. It
can replay a script without ending the configuration, which the commit tests use for the
``epoch<n>.txt`` files.

The APB model also times every epoch swap. A commit write opens a window, each read of COMMIT_STATUS
that still shows busy moves its start, and the first read that shows busy clear closes it (with two
cycles of slack on each side), unless that read shows an error. The swap to epoch n therefore lies
inside a known window, which is narrow while a test polls.

The DRAM model accepts AW and W at random ready percentages, pairs data beats with addresses in order
(data may come first), and answers each burst after a random latency, in order, with bvalid delayed
at random. It checks AWID 0, AWSIZE 5, INCR bursts, the cache and protection fields, full strobes,
WLAST, 4 KiB boundaries, at most 16 addresses outstanding, and that every burst falls on a tag's data
(16 beats) or metadata (one beat) address. An address range can be set to answer SLVERR once. Per tag
it records the words written since the tag's job was accepted, words written twice, bursts not yet
answered, error responses and the cycle of the last metadata response. A tag's metadata response can
be held at the head of the response order and released on a chosen cycle, then without the random
delay. The APB model can also be locked by a test, which then places reads back to back on exact
cycles, and a pending lock goes ahead of other accesses.

The request model presents the lines of ``req<n>.txt`` in order, each one ``gap`` cycles after the
previous acceptance, and holds a line until no job of its tag is in flight on any channel. It can add
duplicates of its own. After a chosen line is accepted, a request with the same tag is presented on a
chosen channel, and the job's completion is held back until the duplicate has been taken, so the
duplicate always meets the job in flight.

A line with request flag bit 1 also waits its gap after the completion of the previous job of its
tag, which orders jobs that meet in the read-level history. A test can pause a channel's list, hold
back every line from a given index on, and rewind every list once all jobs have completed, so that
the same traffic runs a second time. The stripe field of a line is sent as the request's ``stripe``
unchanged. A test can also take a held line out of the list without sending it, as firmware does
when a member that it meant to resubmit was not aborted, and the line then counts as done. A line
can be set aside, so the lines behind it go on, and brought back later ahead of the lines still
waiting on its channel.

Scoreboard
^^^^^^^^^^

On the first cycle a completion is presented, the scoreboard finds the job by tag (its channel and
request line), takes the line of ``cpl.txt`` whose epoch matches when there are several (and among
those the one whose status matches), and compares every field that the line's care bits select. A
job with an image must have written each of its 129 words exactly once, with the contents of the
image, and a job without one must have written nothing. Every write burst of the job must have been
answered, and the job's read must have ended. An error response expected from the DRAM model sets
the expected xfer_error flag. Completions of a tag that is not in flight, or on the wrong channel,
are errors. At the end every line must have been accepted and completed once, or taken as a
duplicate.

The flags are compared as the five bits {calibrated, parity_assist, stripe_error, xfer_error,
sense_error}. A calibrated flag is an error on a completion other than SOFT, and in a test that never
enables calibration, whatever ``cpl.txt`` says. The model sets calibrated only in the calibration
cases, where the jobs run one at a time, so every other test expects it clear. top_cal_throughput
samples by timing, so there the flag is checked by this rule and by CAL_SAMPLES only.
The testbench derives the following from the stripe rules of the Interface chapter (section
Stripes) for every completion, whatever ``cpl.txt`` says.

* A job with role NONE never carries stripe_error or parity_assist, and only a TARGET may complete
  PARITY or carry parity_assist.
* A PARITY completion reports zero corrected bits, iterations, steps and offsets, its job has
  issued no read, and its line in ``cpl.txt`` must have an image, which is checked word for word as
  for any job with data.
* A TARGET whose expected line is PARITY or carries stripe_error issues no read, so ``reads.txt``
  has no reads for it.

The scoreboard counts the completions with stripe_error and with parity_assist, and the stripe
tests compare the first count with ERR_STRIPE and the STRIPE_ERROR interrupt.

Three more checks apply to every completion.

* The reads that the sequencer models accepted for the job, in order, must carry the offsets that
  ``reads.txt`` gives for the job and the epoch it reports. For an ABORTED job they must be a prefix
  of that list. A job that read one table of one epoch and another table of another fails here.
* The reported epoch must have been active at some cycle between the acceptance of the job and its
  first read, because admission falls between them and no read comes before it. For a job that
  issued no read the window runs to its completion. The epochs' activity comes from the swap
  windows of the APB model, which counts the swaps on past 65,535. A reported epoch, which wraps
  at 65,536, is taken as the count nearest to the swaps seen.
* When epoch e + 2 has swapped in, every job of epoch e must have had its last read end and its last
  write response before the swap window closed, because a second commit waits until the old epoch
  retires.

An ABORTED completion must report steps equal to the reads issued after stage H and the offsets of
the last read issued (zero before the first). Whether a job may end ABORTED follows from where a
test found it at the abort. A job with its completion presented or a DRAM word written is past its
verdict and must keep its real result, a job with a read owed or with no read issued must end
ABORTED, and any other job may end either way. A job that no abort found in flight must not end
ABORTED. The scoreboard also reports a completion whose payload changes, or whose valid falls,
before it is taken.

The scoreboard also loads ``fail.txt`` and ``stats.txt``. ``stats.txt`` gives 17 counters per die, and
a test that checks them reads counter 16 (PARITY) from its own window at ``0x2200 + die x 4``. A test gives each read of ``fail.txt`` a
fault, and the test module attaches it to the job's tag once the read before it has been issued,
which is at least tR before the named read can be. A test that uses the list checks at the end that
every named read was issued.

The scoreboard also measures hard-path latency. For a job that completes CLEAN or HARD after one
read, this is the number of cycles from the last beat of that read to the first cycle of its
completion.

Assertions and watchdog
^^^^^^^^^^^^^^^^^^^^^^^

``ugr_tb_chk`` is bound into ``ugr_top``. It checks that no port takes a transfer in reset or before
``top_init_done`` (chapter Microarchitecture, section Conventions) and that no APB access completes
then, that valid and payload hold until ready on every valid/ready port and stream, that AXI and APB
payloads and control outputs are known when they matter, and the APB setup and access sequence. The
design's own bound checkers are built in as well.

The harness stops a test with FAIL when nothing moves on any port for 200,000 cycles, when it runs
past its cycle limit (2,000,000 unless ``+max_cycles`` says otherwise), or after 20 errors. It then
lists the jobs in flight, the reads they owe and the state of every model.

Running
-------

``make test`` builds the testbench once in ``build/top`` and runs the default list below, each test
in ``build/test/top_<name>/1``, together with the rest of the project's tests. ``make test-long``
runs the long list, and ``make test-wrap`` runs top_epoch_wrap alone. ``make regress`` runs it as
well, after the long tests, with a time limit of one hour. One test alone runs with
``make test-bench-top_<name>``, which exits non-zero when a seed fails, and so does the target of an
unknown name. A test passes when the simulation exits cleanly, prints a PASS line and no line that
starts with ERROR or contains FAIL or ``%Error``. The unit testbenches are judged by the same rule
(``dv/scripts/verdict.sh``). A test prints PASS only when every check passed and at least one job
completed. A case generation error, a build error or a build that left no simulator binary fails
every affected test. ``make test`` also runs the check of the code generator
(``python3 -m ugr_model.codegen --check``), which fails when ``code_r16.txt``, ``code_r20.txt`` or
``ugr_code_rom.sv`` differ from what the generator writes. The two code files begin with a comment
line that names the generator, and every reader skips it.

Further plusargs override settings for experiments: ``+tr_min`` and ``+tr_max`` (cycles),
``+dram_ready_pct``, ``+cpl_ready_pct``, ``+order_random``, ``+soft_lead`` (top_latency_soft_four)
and ``+trace_sequencers``, which prints every read accepted, page started and stall cycle.

``tb_selftest`` checks the models without the design. It senses 24 reads of random offsets, strobe
counts and steps from a random array and compares every beat with pages sensed by the model
(``dv/tb/selftest_case.py``), runs cancels before and in the middle of a page, a READ presented while
a cancel of its id waits, which must be reported once, flush order, every fault and a sequencer
reset, writes bursts through the DRAM model with data before address and an error response, and
presents one right completion and nine wrong ones to the scoreboard, each of which must be reported.

``dv/tests/test_top_cases.py`` (pytest) checks that the cases still contain what their tests are named
after: a zero syndrome with a flip in flight in the pending-flip case, a decode at the iteration
limit ahead of hard pages in the latency case, the retry depth of the escalation cases, the hits and
misses that the replacement order gives in the history cases, the difference between the two
epochs of the soft job in the soft commit case, the decode at the limit of the abort case, the
failed stage-H read of the flush case, the lost stage-S and stage-T reads of the soft-fail case,
the pages of the latency_soft_four case, the soft jobs at 63 iterations in epoch 2 of the
commit_ms_limit case, the different retry reads of epochs 2 and 4 in the retired_ahead case, the
abortable jobs of the abort_window case and the reads and tags that give a later read of the cancel
cases the read id of an earlier one. ``dv/tests/test_top_soft_history_cases.py`` checks
that page-type-0 jobs succeed and fail at six strobes and decode less often at two, the failures and
soft jobs of the refill case, and that every outcome and the history contents of the history order
case stay the same when the jobs of a phase are shuffled.

Continuous integration
----------------------

``.ci/run`` starts ``make formal`` and runs the test command beside it, then ``make coverage`` and
``make mutants``. Every simulation bench is built once, with line and user coverage, and ``make
coverage`` reads the data that the test runs left, so no test runs twice. Every build compiles
through ccache, whose cache is kept in ``build/ccache`` because CI runs with an empty HOME. Job counts
follow ``nproc``. The unit benches compile at -O0 (``UNIT_OPT``), because their seeds run for
seconds and the build takes most of their time. tb_ms and track keep Verilator's -Os, because their
seeds run about five times longer at -O0. The optimization level changes no coverage figure.

The stages were timed on commit 73e831e, each held to two cores with ``taskset -c 6,7`` on a machine
whose other six cores were busy, so the wall times run long. The CPU times (user and system) do not
depend on that load. The proofs were timed alone on one core. The later columns give the unit benches
at -O0 and the mutant runs with ``+stop_on_error``. Its test figure is the earlier one less the
measured saving of the unit benches, whose builds and seeds took 939 s of CPU before and 668 s after
(``make test TEST_SELECT=<unit benches> TEST_PYTEST=``). Its mutant figure includes about 100 s for
M005, whose tree was copied from an older state of the work tree and so missed the cache.

===================  ====================================================  ========  =======  ==============  =============
Stage                Command                                               Wall (s)  CPU (s)  Wall after (s)  CPU after (s)
===================  ====================================================  ========  =======  ==============  =============
lint, test, elab     ``make -k -j3 --output-sync=target lint test elab``   2,976     3,651    not rerun       3,381
coverage             ``make coverage``                                     6         6        not rerun       6
proofs, one core     ``FORMAL_JOBS=1 make formal``                         630       476      not rerun       476
mutants              ``make mutants``                                      1,990     2,465    2,021           2,447
===================  ====================================================  ========  =======  ==============  =============

Half the summed CPU time is about 3,300 s (55 minutes) before and 3,150 s (53 minutes) after. It is
a lower bound for two idle cores, because the proofs run beside the tests but one core waits at
times, for example during the Verilator front end of the top-level build that the mutants start
with.

The whole ``.ci/run`` of commit f400b09, which adds the online calibration, on a clean clone with
an empty HOME and held to ``taskset -c 0,1`` on a machine whose other cores were idle after its first
25 minutes, passed in 3,975 s (66 minutes, 7,662 s of CPU): lint, tests, elaboration and coverage
took 43 minutes with the proofs beside them, and the 52 mutants 24 minutes. The run of commit
0cff92a, which adds five top-level tests of cancels and flushes, was made the same way while one
OpenROAD process ran on the other cores throughout. It passed in 4,747 s (79 minutes): lint, tests,
elaboration and coverage in 50 minutes with the proofs beside them, and the mutants in 28.

The rest runs in ``make regress``, to keep ``.ci/run`` within its time aims: seeds 2 and 3 of the
top-level tests, the long tests and top_epoch_wrap. On commit b50e183, ``make regress JOBS=4`` held
to four cores (``taskset -c 2-5``), beside a run of ``.ci/run`` on two other cores and synthesis on
the last two, built the testbench in 6 minutes, ran the seeds in 12 and the long tests in 5. Every
run passed except the known top_latency_soft_cluster, whose slowest hard codeword took 2,428 and
2,331 cycles against 1,500, and top_epoch_wrap, which its limit of 3,600 s stopped before its end
(Known issues in the README). The earlier run on commit f914837 took 2,278 s with ``JOBS=2`` and
gave the same figures for every test that both runs contain. On commit ea66e7e, which adds the
stripe tests, seeds 2 and 3 of the 78 top-level tests were run without the long tests and
top_epoch_wrap, and 154 of the 156 runs passed. The two failures are again top_latency_soft_cluster.

==================================  ====  ======  ======================================
Part                                Runs  Passed  Failed
==================================  ====  ======  ======================================
top-level tests on seeds 2 and 3    124   122     top_latency_soft_cluster on both seeds
long tests                          3     3       none
top_epoch_wrap                      1     0       stopped by its time limit
==================================  ====  ======  ======================================

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults of the RTL. ``make mutants`` applies each row to its
own copy in ``build/mutants/<id>`` and runs the row's test on the row's seed only, the seed that
kills it. A row that survives fails the target unless it is waived or listed as a known survivor.

========  ==========================================================================================
Column    Content
========  ==========================================================================================
id        row name, M001 upwards, and rows are only added
file      the mutated RTL file
line      the line number, which follows the line when the code around it moves
class     control or data
operator  the fault operator that made the row
old       the line as it must read before the fault, without comment or indentation
new       the faulty line
test      the test target that must fail (``make test-bench-<test>``)
seed      the seed of that test that kills the fault
========  ==========================================================================================

A copy holds only ``rtl/``, ``dv/`` and the Makefile, as hard links. The mutated file is written
anew, so the work tree never changes. Before any row, the unmutated bench of every test in the table
is built with the same settings in ``build/mutants/base_<test>`` and runs the seeds of its rows,
which must pass. The top-level tests share one build in ``base_top``, which runs alone on every
core first. A top-level test that passed in the last ``make test``, with nothing in ``rtl/`` or
``dv/`` changed since, is not run again. A unit tree reuses the data that the unmutated run of its
bench generated. Once a row has its verdict, the objects of its tree are removed and the logs stay.

Mutant builds carry no coverage. A unit bench compiles at -O0, and its C++ is split into files of
about 2,000 statements (Verilator's ``--output-split``). The top-level bench compiles at -O1, with
its long testbench coroutine at -O0 as in every build, and keeps Verilator's split of 20,000
statements. Every tree compiles through one ccache, so a fault recompiles only the files that its
change reaches. A fault that removes or reorders signals changes the header of the model, which
every file reads, and then the whole bench compiles again. Every file of the top-level bench loads
a precompiled header of about 100 MB, which takes about a second, so that bench keeps fewer and
larger files. At -O0 its seeds run about seven times longer than at -O1, which outweighs the longer
compile as long as most files come from the cache.

The cycle watchdog of the testbench bounds every run. The wall-clock limit only backs it up. It is
ten times the unmutated run of the seed plus 600 s, or ten times the run in ``make test`` plus 900 s
where that run is reused, because a hung mutant runs until the cycle watchdog of its testbench
fires. A run stopped by that limit counts as a survivor (time-out), never as a
kill. A tree that does not build, or whose line no longer reads as the row's old text, fails the
target.

Mutant runs pass ``+stop_on_error`` (``STOP_AT_FAILURE`` in ``dv/scripts/sim.sh`` and
``dv/tests/run.sh``). Every unit bench then ends the run with a FAIL line at its first error, and
the top-level testbench sets its error limit to one, so its watchdog ends the run at the next clock
edge. A run without the plusarg goes on to its end and reports every error, as before.

The report gives, for every row, the seed, the compiles that ccache served out of all, the seconds
of the row and the result. ``MUTANT_SET`` picks the rows (all, unit, top or the rows of one test) and
``MUTANT_JOBS`` the number of rows that run side by side, ``nproc`` by default.

``dv/mutants/waivers.tsv`` holds at most two waived rows, each proved equivalent by
``dv/mutants/equiv.sh`` (chapter Formal verification, section Mutant equivalence).
``dv/mutants/known_survivors.tsv`` lists the mutants proved equivalent by eqy that the two waivers
leave over, and the report names them without failing. A new row from ``dv/mutants/draw.sh`` starts
with seed 1, and another seed of its test is entered when seed 1 does not kill it. Every row was
written by ``dv/mutants/draw.sh`` except M032 to M035, which were added by hand on lines of the
min-sum arithmetic.

On commit f914837, ``make mutants`` killed 31 of the 34 rows. M012 and M027 are waived and M028 is
listed as a known survivor, and all three are proved equivalent by eqy. Of the 30 drawn rows, 27 are
killed, and the four rows added by hand are killed. Row M013 is absent. It left the table when its
line moved by two lines, although the line is still there. Applied to that line (now line 394 of
``ugr_intake.sv``), it does not build, because Verilator rejects the narrower cast in the sum as a
WIDTHEXPAND warning, so by the rule of the table it stays out. In the run of ``.ci/run`` on two
cores with no other build or simulation on the machine, a row took 4 to 52 s on a unit bench and 53
to 89 s on the top-level bench (build and run, wall time), and 197 s for M025, a fault that changes
the model header.

Tests
-----

``make test`` runs every top-level test on seed 1, and ``make regress`` runs seeds 2 and 3
(``TOP_SEEDS`` sets the list). Each seed starts from its own random initial state.

=================================  ========================================================================
Test                               Scenario
=================================  ========================================================================
top_clean                          clean pages on four channels, with at least one CLEAN
top_hard                           60 raw errors per page, with at least one HARD
top_retry_one                      pages that decode only at the single retry row of their page type
top_retry_many                     pages that decode only at rows 2 to 5 of five
top_erased                         erased pages among clean ones
top_uncorrectable                  pages that fail stage H and all three retry rows
top_bad_crc                        codewords with a wrong CRC, which must end UNCORRECTABLE
top_bf_pending_flip                T = 1 and W = 0 with one raw error, so the syndrome is zero while flips
                                   are still in flight, with the result taken from the model
top_dup_tag                        eight duplicates of live tags on the job's channel and the next one,
                                   with ERR_DUP_TAG and the DUP_TAG interrupt checked
top_malformed                      short, long and wrong-strobe stage-H pages of retry jobs at a sense
                                   timeout of 4, with ERR_MALFORMED and the SENSE_ERROR interrupt checked
top_stale                          stale pages before and after real ones on every channel, with ERR_STALE
                                   and the STALE_PAGE interrupt checked
top_sense_timeout                  a hung and a late stage-H read, timeout 2, with ERR_SENSE_TIMEOUT
                                   checked
top_axi_error                      SLVERR on one burst, with xfer_error, ERR_XFER and the XFER_ERROR
                                   interrupt checked
top_full_buffer                    all reads held until 64 jobs are in flight, then released
top_reset_traffic                  a block reset after a third of the jobs, with channels 2 and 3 and the
                                   DRAM keeping what they owe, and the lost jobs presented again
top_reset_first_cycle              requests, sense beats, a write response, ready on every port and an APB
                                   read in the first cycle after the reset input rises
top_random                         every job kind on four channels, random gaps and backpressure
top_throughput                     hard-path throughput and latency at tR 2,000 to 3,000
top_throughput_short_tr            the same at tR 500 to 3,000
top_throughput_rated               the same on a case whose decodes average at most three iterations in the
                                   model, with that average checked (see below)
top_latency                        four pages landing together behind a decode at the iteration limit
top_stale_after_reset              an old page owed from before a reset arrives on channel 0 after the new
                                   job of its tag, on channel 1, has issued its read
top_abort                          channel 2 aborted before the first commit and under traffic (see below),
                                   while the other channels keep completing
top_quiesce                        channel 1 quiesced with retry jobs in flight, with idle, CHAN_IDLE, the
                                   irq edge and no acceptance until enabled again checked
top_flush                          a read that answers neither page nor cancel, sense and cancel timeouts
                                   at 2, sequencer reset and CHAN_FLUSH by firmware
top_commit                         commits of epochs 2 and 3 under traffic with differing retry tables
top_commit_rate                    the top_throughput traffic run twice, the second time with a commit
                                   every 9,000 cycles (20 us at 450 MHz)
top_commit_code                    R changes from 16 to 20, back to 16 and to 20 again in three commits
                                   under hard and soft traffic on four channels (see below)
top_soft                           soft jobs with P = 1, 2 and 3 among hard traffic under random DRAM,
                                   completion and sequencer backpressure, each P with a SOFT completion
top_soft_commit                    epoch 2 (other P, step and LLRs) swaps in while a soft job has its
                                   stage-T read out, and the job completes SOFT in epoch 1
top_soft_abort                     channel 2 aborted with two soft jobs decoding and a hard page half
                                   landed, then a buffer fill and four soft jobs
top_soft_fail                      a malformed strobe read, a stage-S sense timeout (timeout 8), an erased
                                   page and a failed stage-T read, then a buffer fill with the timeout off
top_soft_merge                     the soft reads of four channels released together at the rated input,
                                   with zero stall cycles
top_soft_throughput                16 soft jobs at a fixed 10 iterations, tR 2,000 to 3,000, with at most
                                   4,915 cycles per codeword
top_latency_soft                   rated hard traffic on four channels with four spaced soft jobs on
                                   channel 0 (see below), with hard latency at most 1,500 cycles, hard
                                   codewords inside the soft windows and zero stall cycles
top_latency_soft_cluster           rated hard traffic with two soft jobs per channel presented together, so
                                   that decodes at the iteration limit land eight at a time
top_latency_soft_four              four hard pages landing together behind a decode at the iteration limit
                                   while ugr_ms drains a soft decode (see below), each within 1,500 cycles
top_soft_mixed                     hard and soft jobs, 64 in flight while every read is held
top_history                        a second read of a block group that hits the history and completes
                                   CLEAN, a read of the next group that misses, stage T where every row
                                   fails, and a failed stage-T read repeated
top_history_lru                    nine jobs on five keys of one set, whose hits and misses follow the
                                   replacement order
top_history_evict                  an entry evicted while the job that hit it escalates, with the sense
                                   buffer full
top_stats                          every outcome on four channels, with all 128 statistics counters checked
                                   against the model, then a clear of die 0
top_soft_page_types                soft jobs of every page type, page type 0 at six strobes, with the
                                   strobe count and step of every soft read and the SOFT and UNCORRECTABLE
                                   counts per page type checked against the model
top_soft_fail_refill               the failures of top_soft_fail one at a time, each followed by five soft
                                   jobs with soft reads held (exactly four may issue one) and a buffer fill
top_history_order                  five keys of one history set in five phases, channels let go in random
                                   order inside a phase. The case makes every outcome free of that order
top_tag_handshake                  a tag presented on channel 1 in the cycle its completion on channel 0 is
                                   taken is dropped as a duplicate, and its reuse a cycle later runs
top_full_tags                      one request more with all 64 tags in flight is taken and dropped
top_chan_meet                      channel 2 takes a request every cycle while it is quiesced and again
                                   while it is aborted. The requests taken up to the write are its jobs in
                                   flight, and a quiesce of an idle channel raises CHAN_IDLE
top_history_clear                  a history clear just before a lookup of the same key, which must miss
top_commit_shadow                  the shadow tables of epoch 4 written while the commit of epoch 3 waits.
                                   Epoch 3 runs its own tables and epoch 4 the ones written
top_err_saturate                   ERR_DUP_TAG driven past 0xFFFF, read twice and cleared by a write
top_cancel_cross                   a timed-out read whose page lands while its cancel waits at the port
top_cancel_wrap                    a soft job whose timed-out stage-H read leaves its cancel waiting until
                                   the strobe read carries the same read id (see below)
top_cancel_wrap_abort              the cancel of an aborted job waiting while four more jobs of its tag
                                   read, the fourth under the cancel's read id (see below)
top_cancel_late_abort              a cancel taken 200 cycles after both aborted jobs of channel 1 have
                                   completed (see below)
top_cancel_late_flush              a cancel taken after CHAN_FLUSH has ended its timed-out read and the
                                   job has completed (see below)
top_quiesce_abort                  channel 2 quiesced with eight jobs whose reads are held, then aborted
                                   and quiesced again. Every job ends ABORTED and the channel stays
                                   aborting
top_commit_cpl_hold                epochs 2 and 3 committed while channel 1 holds three completions of
                                   epoch 1 at its port. Epoch 1 retires and epoch 3 swaps in with them
                                   still queued, and they complete once in epoch 1 after the release
top_xfer_multi                     five failed write responses (SLVERR, EXOKAY and DECERR) on two jobs.
                                   ERR_XFER counts 5, XFER_ERROR is raised and each job completes once
top_flush_live                     channel 1 flushed with a page half landed, two reads held and a READ
                                   waiting at the port. The waiting READ goes out ahead of the one FLUSH,
                                   nothing is counted as a sense error and the other channels keep going
top_flush_abort                    twelve stage-H reads owed on channel 1 flushed and the channel aborted 1
                                   to 24 cycles after the flush acts, then channels 1 to 3 together. Every
                                   job ends ABORTED with sense_error (see below)
top_abort_enable                   channel 2 enabled in the access after its abort, with eight aborted jobs
                                   still in flight. They end ABORTED, later jobs run and no CHAN_IDLE rises
top_commit_error                   five commits refused by one code limit each under traffic, with
                                   COMMIT_STATUS, EPOCH and DRAIN checked after each, then a good commit
top_retired_ahead                  jobs admitted in epochs 1 to 4 with epoch 2 draining on held reads.
                                   RETIRED is read for epochs ahead of epoch 3 and round both ends of its
                                   window, then for epoch 4 while its commit waits (see below)
top_commit_ms_limit                commits refused for a min-sum limit of 0 under traffic, alone and beside
                                   the rules reported before it, then soft jobs at a fixed 63 iterations
                                   in epoch 2 (see below)
top_chan_idle                      CHAN_IDLE from every quiesce or abort of an idle channel and from a
                                   quiescing channel becoming idle (see below)
top_abort_window                   fresh jobs on channel 1 aborted at 48 distances from their acceptance,
                                   with the READ window of the abort checked at the ``rd`` port (see below)
top_stripe_rebuild_odd             a target at a sigma of 40 rebuilt exactly from N = 7 members on all
                                   four channels, PARITY and its DRAM image checked (see below)
top_stripe_rebuild_even            the same with N = 8, where the parity page's CRC needs the correction K
top_stripe_assist_1                a target that only the parity-assisted stage S corrects, with one
                                   member of five failed, and STRIPE_STATUS.failed read after it
top_stripe_assist_2                the same with two members of six failed
top_stripe_parity_miscorrect_odd   a parity page (N = 5) whose CRC field follows the rule of an even N,
                                   which must end UNCORRECTABLE, so the target is not rebuilt
top_stripe_parity_miscorrect_even  the same with N = 6 and the rule of an odd N
top_stripe_errors                  a target sent ahead of its members, a second target, a target for a
                                   slot never opened, and a slot broken by an ERASED member whose
                                   target ends UNCORRECTABLE with stripe_error (see below)
top_stripe_reopen                  a broken slot closed and opened again with an old member in flight
                                   and an old target held at a quiesced port, then a rebuild in the
                                   new opening (see below)
top_stripe_close                   STRIPE_CLOSE while the target waits, with STRIPE_OPEN refused for an
                                   open slot and for a slot with bound jobs live
top_stripe_abort_target            an abort of the channel of a waiting target, which ends ABORTED and
                                   frees its slot
top_stripe_abort_phases            members aborted while they wait, read, decode and drain, each
                                   resubmitted when it ended ABORTED, then the rebuild (see below)
top_stripe_dup_die                 a second request for a member's page while the slot is open with
                                   fewer than N reserved, refused by the die mask (see below)
top_stripe_reset                   a block reset with every read of a stripe held, STRIPE_STATUS and
                                   STRIPE_OPEN of every slot read as zero after it, and the stripe sent
                                   again
top_stripe_commit                  a commit every 9,000 cycles while a 31-member stripe waits for its last
                                   member, each swapping in within 9,000 cycles of its request
top_stripe_rebuild4                four stripes of N = 4 rebuilt together under the traffic of
                                   top_throughput_rated, with its stall and latency checks
top_stripe_rated                   the same traffic with a quarter of the jobs members of two stripes of
                                   N = 12, each rebuild within 1,500 cycles of its last member (see below)
top_stripe_rebuild4_held           four stripes of N = 4 whose targets are held at the request ports until
                                   every slot is ready and then sent in one cycle, under the traffic of
                                   top_throughput_rated (see below)
top_stripe_c_differs               three stripes open across commits from 16 to 20 block rows and back,
                                   with a member and a target of the new C and a rebuild from members
                                   of epochs 1 and 3 (see below)
top_stripe_open_bind               STRIPE_OPEN in the cycles around the acceptance of a request of the
                                   old opening that meets the release of its slot, one of them in the
                                   cycle after a binding acceptance (see below)
top_stripe_gen_wrap                a target and a member of one opening held at quiesced ports while
                                   the slot is opened 15 times, the 16th open refused, then a rebuild
                                   in the opening of their generation (see below)
top_cal_basic                      soft jobs of page type 0 at P = 3 sampled one at a time, fitted and
                                   committed, then soft jobs on the fitted rows (see below)
top_cal_p1, top_cal_p2             top_cal_basic at P = 1 and P = 2, whose fitted rows hold 0 in the
                                   regions with d above P
top_cal_skewed                     top_cal_basic on pages whose data is mostly zeros, then soft jobs of
                                   random data on the fitted rows
top_cal_aging                      top_cal_basic with W = 16, so that a row halves at every addition after
                                   its first, and CAL_SCALE at 70
top_cal_errors                     a sampled decode that fails, a row below CAL_MIN, writes refused
                                   during an apply and a commit copy, and CAL_CLEAR (see below)
top_cal_throughput                 top_soft_throughput with calibration enabled at K = 0, with the share
                                   of decodes sampled
tb_selftest                        the models without the design (seeds 1 to 3, ``make test`` only)
top_throughput_long                (long list) top_throughput with 200 jobs per channel
top_commit_rate_long               (long list) top_commit_rate with 200 jobs per channel
top_soft_long_tr                   (long list) 32 soft jobs at six strobes and a fixed 10 iterations, tR
                                   10,300 (see below), with at most 4,915 cycles per codeword
top_epoch_wrap                     (make test-wrap) 65,538 commits, so the epoch wraps from 65,535 to 0
                                   with jobs of 65,535 live. EPOCH, DRAIN and RETIRED are checked on both
                                   sides (see below)
=================================  ========================================================================

top_abort aborts channel 2 twice. First the channel is enabled before the first commit, so four
accepted jobs cannot be admitted. They must end ABORTED with epoch 0, the epoch active when they
complete, and with no read. Then, with the configuration done and channel 2 slowed to a quarter
beat per cycle with its pages held, the abort finds one job whose completion is held at the port,
one whose page has landed and whose decode cannot converge (it runs to the iteration limit of 60,
so the abort, 207 cycles after its last beat, falls inside it), one whose page is half landed, two
whose reads are held in the sequencer and two admitted while the sequencer takes no read. The
channel must then report idle, the other three channels must have completed jobs between the abort
and idle, no request of channel 2 may be accepted until CHAN_ENABLE, and the four later jobs of the
channel must complete normally.

top_quiesce quiesces channel 1 3,000 cycles after the first request, with eleven of its jobs in
flight. CHAN_STATUS.idle is polled and must read 0 while the testbench sees a job of the channel in
flight and 1 within 64 cycles after the last one has completed, CHAN_IDLE must be clear before and
set after, and the irq edge (CHAN_IDLE alone enabled) must follow the last completion handshake
of the channel within 64 cycles. Requests of channel 1 wait for 2,000 more cycles and are accepted
only after CHAN_ENABLE.

top_flush hangs the stage-H read of a retry job on channel 3. The cancel must come 2,048 to 3,072
cycles after the read (16 cycles of slack) and the CANCEL_TIMEOUT interrupt as long after the cancel,
with ERR_CANCEL_TIMEOUT at 1 and the channel's cancel-timeout bit set. The job must still be in
flight 2,000 cycles later. Firmware then resets the sequencer model and flushes the channel while
the read port of channel 3 is held, so CHAN_STATUS.synced must read 0 and FLUSH_DONE must be clear
until the port is released. After the marker FLUSH_DONE must be set and the cancel-timeout bit
clear, and the job must end as the model says for a failed stage-H read (RETRY at its retry row
with sense_error).

top_commit commits epoch 2 3,000 cycles after the first request, with 16 jobs in flight. A shadow
write between two reads of COMMIT_STATUS that both show the copy must end with PSLVERR and leave
the shadow unchanged, and a second commit request must be refused. Epoch 3 is requested at once.
While COMMIT_STATUS shows it waiting (confirmed by a read after), DRAIN must name epoch 1 with live
jobs and RETIRED must read epoch 1 not retired, and after the swap RETIRED must read it retired.
Jobs must have completed in each of the three epochs, and at least one RETRY job of epoch 1 must
have completed after epoch 2 had swapped in.

top_commit_code holds pages of the code of one epoch in each phase of a channel's request list.
Every phase starts with a soft job (page type 1 to 3), and its last two lines are let go 2,500
cycles after the next commit request, 1,200 cycles apart, so they may be admitted on either side of
the swap, and for every swap at least one of them must be admitted after it. A job whose page was
written with the other code completes as the model says, which is UNCORRECTABLE after stage S.
Before each later commit, firmware writes RETIRED with the epoch before last and polls it until it
reads 1. DRAIN, read just before, must name that epoch with live jobs whenever RETIRED reads 0, and
must show no draining epoch afterwards. No commit may then wait. R must change at every commit,
epoch 4 must take the slot of epoch 1, and each epoch must have a SOFT completion and a job that
completes after the next swap. No job of an epoch may complete more than 64 cycles after RETIRED
read it retired, and every read must carry C = R + 129 of the epoch its job reports.

top_retired_ahead lets go three jobs per channel in each of epochs 1 to 4, a phase at a time, and
each phase must complete in its own epoch. With epoch 3 active and the reads of channel 2 held, so
that epoch 2 drains with live jobs, RETIRED is read for the epochs within 64 of epoch 3, within 64
of the far end of its window (32,768 ahead) and every 251st epoch in between. The expected value is
the rule of the Interface chapter (section Commit and epochs), so the epochs read from 4 to 32,771
must read 0 and the others 1, except epochs 2 and 3, which must read 0. While the commit of epoch 4
waits for epoch 2, epoch 4 must still read 0. Then only the jobs of epoch 2 pass the hold of
channel 2, so its jobs of epoch 3 stay held after the swap. Epoch 2 must then read 1, and DRAIN must
show epoch 3 with live jobs. Epoch 3 is polled as in top_commit_code while the hold lasts 3,000 more
cycles, and at least one poll must find it live, so the check of DRAIN runs. The retry tables of
epochs 2 and 4 hold the good row at rows 1 and 3, so a copy of the epoch-4 tables into the slot of
the draining epoch 2 would change the reads of its held retry jobs.

In top_retired_ahead (epoch 2 with the commit of epoch 4 waiting, and epoch 3 with none) and in
top_epoch_wrap, the held jobs of the draining epoch are let go one at a time, jobs without data
first, to check the cycle in which DRAIN, RETIRED and a waiting commit see a job leave (Interface
chapter, section Commit and epochs). The completion of a job with data is queued in the cycle of the
handshake of its metadata write response, so the DRAM model holds that response until a planned
cycle q, and the test fails unless the handshake falls in q. DRAIN must first count exactly the held
jobs. Reads placed back to back from q - 3 or q - 2 on then return the state of their access cycles.
A read up to q + 1 must show the job live, with DRAIN counting it and RETIRED of the epoch at 0, and
a read from q + 2 on must show it gone. When the last job leaves, a waiting commit swaps in q + 2, so
EPOCH (slot included), DRAIN, COMMIT_STATUS and the COMMIT_DONE bit, cleared before, must show the
old state up to q + 2 and the swap from q + 3. Because an APB read takes two cycles, successive jobs
alternate between a read of DRAIN in q + 1 and one in q + 2. The last job reads RETIRED in q + 1 for
epoch 2, RETIRED in q + 2 for epoch 3 and EPOCH in q + 2 at the wrap, and its completion must not be
presented before q + 3.

top_commit_ms_limit runs noise traffic in epoch 1 and writes CODE_MS with a limit of 0 while jobs
are in flight. The commit must be refused with cause 6 (CODE_ERR_MS_LIMIT), COMMIT_ERROR raised, no
COMMIT_DONE and EPOCH and DRAIN unchanged, as in top_commit_error. With the limit still at 0, a
weight of 3 must give cause 5 and 21 block rows cause 1, and the limit alone cause 6 again. The
commit of epoch 2 then sets a limit of 63 in fixed-iteration mode, and the soft job of each channel,
held until that swap, must complete SOFT in epoch 2 with 63 iterations at the port, which the
model's line of epoch 2 must also give. EPOCH must show slot 1 after that commit.

top_chan_idle holds the completions of channel 1 at its port, so that its jobs are in flight for
certain. A quiesce with jobs in flight must leave CHAN_IDLE clear, and the channel becoming idle
must raise it. A second quiesce, an abort, a second abort and a quiesce of the aborting channel must
each raise it again with the channel idle. After an enable, an abort with jobs in flight must again
leave it clear until the channel is idle, and a further abort must raise it. Channel 3, never
enabled, must raise it on each of two quiesces and two aborts. IRQ_STATUS is read after each step
and cleared when set, and CHAN_IDLE must stay clear through the enable and the traffic.

top_abort_window lets go one clean job at a time on channel 1 and writes CHAN_ABORT a chosen number
of cycles from the release, stepping from two cycles before it to 47 after it with a random cycle
added, so that the abort's access cycle falls from before the job's acceptance to well after its
first READ. The sequencer takes reads at a random rate of 40 to 100 % and has a tR of 2,000, so no
page returns before the cancel. A monitor on ``rd`` notes the first cycle in which each READ is
presented, and any READ of a job in flight at the abort that is first presented later than the
cycle after the access cycle is an error. A READ presented by then must be taken and cancelled, and
every aborted job must complete ABORTED once. A job accepted after the access cycle waits for the
enable and must complete normally. The test fails unless at least one abort finds the job's READ
presented and at least one finds none.

The cancel tests hold ``rd_cancel_ready`` of one channel low, so that a cancel still waits at the
port after its read has ended, and release it later. CANCEL_TIMEOUT is 1 and, because a cancel of a
read that has ended owes no marker, ERR_CANCEL_TIMEOUT must read 0 once that timeout would have
fired, with ERR_STALE at 0. Every completion is checked against the model. The tR of the pages is
drawn from the seed. A READ that the block holds behind a waiting cancel must be presented within
100 cycles after the cancel is taken, and the aborted jobs of these tests must complete without
sense_error, because their reads end after the abort.

top_cancel_wrap times out the stage-H read of a soft job on channel 0 (SENSE_TIMEOUT 1, the page
2,048 cycles late) and turns the timeout off once the cancel is presented. The job then reads two
retry rows and stage T, so its strobe read is the fourth read after the stage-H read and carries the
same read id. The port is released 20 cycles after the strobe read is taken or, when the block holds
that read back, 4,000 cycles after the stage-T read has ended. The strobe read must carry the read
id of the waiting cancel or, when it is held, the tag's next generation must be the cancel's.
Exactly one cancel may be taken, and the job must complete SOFT with sense_error and the model's
data. top_cancel_wrap_abort gives channel 0 a single tag. Its first job is aborted with its read
owed, the page then ends the read, and three clean jobs take one read each, so the read of the
fifth job carries the cancel's read id. That job must complete CLEAN, and the sixth job, of the
same history key, must read stage H at zero offsets, which an entry written by the fifth job would
change.

top_cancel_late_abort aborts channel 1 with the reads of two clean jobs owed, lets their pages end
both reads and releases the port 200 cycles after both jobs have completed ABORTED.
top_cancel_late_flush hangs the stage-H read of a retry job on channel 2 until it times out and
flushes the channel while the cancel waits. The job completes RETRY at its retry row with
sense_error, and the port is released 200 cycles later. In both tests the cancel must be
transferred while the bound assertions run, no cancel may still wait 100 cycles after the release,
and the later jobs of the channel, some of them on the same tags, must complete as the model says.

top_flush_abort checks the sense_error rule of the Interface chapter (section Completions) on
reads that one flush ends together. Twelve fresh jobs of channel 1 have their stage-H reads taken
by the sequencer model, which never answers them and drops them when it takes the FLUSH.
CHAN_FLUSH is written with its access phase in cycle A, so every read ends in A + 2, and CHAN_ABORT
in cycle A + 2 + d. Both writes are placed on their cycles by the APB model, and a write whose access
phase ends in another cycle is an error. d runs from 1 to 24 with fresh jobs at each point, and the
channel is enabled again once its flush marker has returned. Channels 1 to 3 are then flushed and
aborted by single writes, twelve jobs each, at d = 1, 4, 9, 14, 19, 24, 30 and 36, so that 36 reads
end in one cycle. A read issued after the flush has a tR of 5,000 cycles and is cancelled first, so
no job can reach a verdict, and every job must complete ABORTED and carry sense_error. The model
leaves the flags of an ABORTED line out of the comparison, so the flag is checked by this rule, while
status, counts, DRAM writes, steps, offsets and reads are compared as for any abortable job. Channels
0, 2 and 3 run noise jobs during the first sweep and channel 0 during the second, and each of them
must complete jobs in its window. Each point prints A, the abort cycle and the number of completions
with sense_error.

top_epoch_wrap commits 65,531 times with no traffic and no shadow write after the script's commit,
checking the whole of EPOCH (number, slot and valid) after every commit, and STATUS and RETIRED round
the window every 1,024 commits. STATUS is also read after every commit from 65,528 on. From epoch
65,533 the retry tables rotate through the three sets of the case, one a commit, so that epochs 1
to 3 after the wrap have the sets of the case's epochs 1 to 3. The test copies each job's lines of
``cpl.txt`` and ``reads.txt`` for the case epoch with the same set to epochs 65,533 to 0 before any
job runs. Phases of three jobs per channel are let go in epochs 65,534, 65,535, 0, 1 and 2, each
admitted before the next commit. The reads of channel 1 are held from its jobs of epoch 65,535 on,
so epoch 0 must show 65,535 draining with live jobs and read RETIRED 0 for it, and the commit of
epoch 1 must wait until the hold is released. The held jobs are then let go one at a time as in
top_retired_ahead, so the swap to epoch 1 is read cycle by cycle. Each phase must complete in its own epoch, and the
held jobs of epoch 65,535 must complete after the swap to epoch 0, which the polls of COMMIT_STATUS
must have seen. The run-up leaves the CODE shadow unchanged, so its commits skip the compile
(Interface chapter, section Commit and epochs) and take about 141 cycles each, of which the test's
own accesses (the commit write, the last poll of COMMIT_STATUS and the check of EPOCH) take about 9.
The whole test therefore runs about 9.3 million cycles. With the compile on every commit it took
2,684 cycles a commit. The first 2,048 commits took 299,678 cycles and 137 s on the build with line
coverage, beside two other simulations, which gives about 70 minutes for the whole run on that
build. In ``make regress`` on commit b50e183, on the build without coverage and beside a run of
``.ci/run`` and synthesis, it had reached epoch 51,200 when its limit of 3,600 s stopped it, so it
has not been run to the end. Its cycle limit is 400 million.

In top_malformed and top_sense_timeout the failed reads are those of ``fail.txt``, so the model gives
the whole completion of each such job, sense_error included. Some expectations are derived in the
testbench from a rule of the specification rather than read from ``cpl.txt``. In top_dup_tag a
duplicate is dropped, so it has no completion, and the count of duplicates must equal ERR_DUP_TAG.
The RETIRED values of top_retired_ahead and top_epoch_wrap, and the epoch that each of their phases
must report, are derived the same way.

top_soft_commit waits until the first job of channel 0 has issued its stage-T read (tR 3,000) and
then commits. The swap window must lie between the job's last retry read and its soft read, and the
job must complete SOFT in epoch 1. Epoch 2 has one strobe pair at step 3 and weaker LLRs, with which
the model ends the same job UNCORRECTABLE, so a job that read or decoded with epoch 2's tables fails
the comparison.

top_soft_abort runs the case at a fixed 60 min-sum iterations. It lets the two soft jobs of channel 2
finish their strobe reads, slows the channel to a quarter beat per cycle and aborts when the third
job's page is half landed. A soft decode of 60 iterations cannot end within 21,720 cycles of its last
strobe, so both soft jobs must end ABORTED. The channel must become idle, the other channels must
complete jobs meanwhile, and after the channel is enabled again the buffer fill must admit exactly as
many jobs as the buffer has planes (40 at C = 145) while every read is held. The four soft jobs
after the fill must complete as the model says. top_soft_fail ends with the same fill.

top_latency_soft measures hard latency under the conditions of the latency target while ugr_ms loads
and drains. All four channels stream hard pages at 2/3 beat per cycle with tR 2,000 to 3,000, and the
cells have a sigma of 11.5 DAC steps. Four soft jobs run on channel 0, six hard jobs apart, and channel
0 has 8 tags so that its reads wait behind few others and the soft jobs pass their stages early in the
run. Hard traffic on every channel continues after the last SOFT completion.

The test counts every ugr_bf decode from the completions. A HARD job adds one decode at its reported
iterations. A SOFT job adds as many decodes at the iteration limit as it has steps, one for each of
stages H, R and T, because its stage-S read goes to ugr_ms. A RETRY job adds its steps at the limit
and one decode at its reported iterations. A CLEAN page runs no decode and is not counted. The average
must be at most 3 (2.84 in this case). The single-strobe reads of the soft jobs share one sense port,
so they end at least one page (870 cycles) apart, which is longer than a decode at the limit (about
740 cycles). The test takes these read ends from the ports and fails when two of them are less than
750 cycles apart.

A soft window runs from the last beat of a SOFT job's strobe read to its completion handshake, which
covers the ugr_ms load, decode and drain. A hard codeword is counted as overlapping when the span from
its last beat to its completion handshake intersects a window. The test fails when a hard codeword
takes more than 1,500 cycles, when no hard codeword overlaps a window, when no hard page ends after the
last SOFT completion, or when a completion has a status whose decodes cannot be counted.

top_latency_soft_cluster keeps an earlier form of the case. Two soft jobs per channel sit at the same
request line at a sigma of 12.5, so their stage-H, retry and stage-T decodes reach ugr_bf eight at a
time and hold both engines for about 3,300 cycles, and ugr_bf averages 4.15 iterations. The latency
target assumes one engine held by a failing decode, so this case lies outside it. The test checks only
the latency, the stall cycles and that a soft job completed, and prints the other figures.

top_latency_soft_four holds every sense port and lets only the reads of the soft job on channel 0
through, so that job passes stages H, R and T alone and lands its four strobe pages. ugr_ms decodes
it at a fixed 10 iterations. 2,900 cycles after its last strobe beat, channel 0 lets through a page
on which ugr_bf runs to its iteration limit, and 100 cycles after that page has landed every channel
lets go one hard page at once, at one beat per cycle with tR 500. The lead (``+soft_lead`` overrides
it) was taken from runs at 2,650 to 3,150 cycles. Between 2,750 and 2,950 the soft job's 129 words
are written among those of the four hard codewords and push the last of them back by 129 cycles. The
test fails when a hard codeword takes more than 1,500 cycles, when the four are not HARD in the
model or average more than three iterations there, or when the soft job's first write address does
not come after the four pages have landed and before the first write address of the last of them. It
prints the latency of each of the four.

top_throughput_rated runs top_throughput on a case of its own, with the same seed and the cell sigma
lowered from 12.5 to 12.3 DAC steps. After the run it counts the ugr_bf decodes of the model's
expected completions as top_latency_soft counts them at the ports, and it fails when they average
more than three iterations or when a completion cannot be counted. Its case averages 2.94 (471
iterations over 160 HARD decodes). The case of top_throughput averages 3.04 (487 over 160), just
above the condition of the hard-path targets, and the same check fails on it.

top_soft_long_tr runs 32 soft jobs, eight per channel, with three strobe pairs on every page type, a
fixed 10 min-sum iterations and tR 10,300 cycles on every read, at 2/3 beat per cycle. The
specification sets the soft decode rate with no condition on tR, and four channels at the rated input
carry the nine pages of a soft job (three single reads and six strobes, 870 cycles each) in about
1,960 cycles, well under the 4,915 cycles of one codeword. The target therefore binds at this tR,
and the test checks it. A soft slot is held from its read request for tR plus six strobe pages
(15,520 cycles) and the ugr_ms load, and four slots then keep up with one decode per 4,280 cycles.
Held through the decode as well, they would not. The rate is taken over every SOFT completion, as in
top_soft_throughput, and also from the fourth one on, because the first four soft reads start
together and their decodes follow back to back without a slot turning over. Both must be at most
4,915 cycles per codeword. Run by hand at tR 13,000 and 16,000 (``+tr_min`` and ``+tr_max``) the
test gives 4,599 and 5,348 cycles per codeword from the fourth completion on, so a slot turns over
in about tR + 5,390 cycles. A slot also held through a decode of 4,280 cycles would give about 4,990
cycles per codeword at tR 10,300, and the test would fail.

Every stripe test compares ERR_STRIPE with the number of completions that carried stripe_error
and checks that the STRIPE_ERROR interrupt is set exactly when that number is not zero. Where the
case gives statistics, all 17 counters of every die are read and compared with the model. A stripe
test also checks that its case has the shape it needs (the members of a rebuild on all four
channels, N odd or even, the parity page UNCORRECTABLE in the model, the target SOFT with
parity_assist in the assisted tests) and fails when it does not. The case tests
(``dv/tests/test_top_cases.py``) check in the model that the plain decode of each assisted target
fails and that each miscorrected parity page converges and fails only its CRC check.

The rebuild time of a target is taken from the first cycle in which the completion of the last of
its members is presented to the first cycle in which the target's completion is presented. The
specification bounds the time from the last member's verdict, which the ports do not show. The
member's completion follows its verdict by its DRAM writes and their responses, so the measured time
is the shorter one, and the completion ports of these tests are always ready so that the
presentation follows the queueing at once. top_stripe_rated fails when a rebuild takes more than
1,500 cycles by this measure, and the other stripe tests print it.

The case generator gives one outcome per job and does not describe firmware acting on a slot, an
abort of a stripe job or a request beyond the stripe tables. Where a test adds such an event, it
derives the outcomes that the event changes from the rules of the Interface chapter (section Stripes)
and takes every other outcome from the model. A target that completes without admission (closed,
stale, a second target or aborted while it waits) is expected UNCORRECTABLE with stripe_error, or
ABORTED, with zero counts and no read or write. A member that drains after its slot has been closed
or freed keeps the model's result and carries stripe_error, and a member that may drain on either
side of that event has its flags left unchecked. The expected statistics are the model's with these
completions added or, for a PARITY completion that the event replaces, removed.

top_stripe_errors adds two requests to the case. A second target for slot 0 is sent on channel 1
once STRIPE_STATUS shows the first target recorded, and a target for slot 2, which the script never
opens, is sent on channel 3 at once. The target of slot 0 must be taken before every member of its
opening and be rebuilt.

top_stripe_reopen runs two stripes of the case on one slot. Stripe A on slot 0 has an ERASED member
on channel 1, a member on channel 3 whose pages are held, and its target on channel 2, which is
quiesced before the target is sent, so the target waits at the port. Once the ERASED member has
completed, STRIPE_STATUS must read broken. After STRIPE_CLOSE it must read free, and STRIPE_OPEN must
be refused while the held member is bound. The held member is then let go and completes with
stripe_error, and the next STRIPE_OPEN must return the next generation. The case places stripe B on
slot 1, and the test sends B's requests on slot 0 with that generation, which leaves B's outcome as
the model gives it. Channel 2 is enabled after the open, so A's target is stale and completes
UNCORRECTABLE with stripe_error, and B's target must be rebuilt.

top_stripe_abort_phases aborts channel 1 four times, each time with one of the first four members of
the channel alone in flight there. The first waits at the read port (the sequencer takes no read) and
the second has its read held, so both must end ABORTED. The third is aborted 100 cycles after its
last read has ended, during its load or decode, and may end either way. The fourth is aborted after
its first DRAM word and must keep its real result. Each member that ends ABORTED is sent again after
CHAN_ENABLE and must then complete as the model says, and the target must be rebuilt.

top_stripe_close and top_stripe_abort_target hold the pages of channel 3 and act on the slot once
the target is recorded and every member off channel 3 has completed. The held members therefore
drain after the event and must carry stripe_error, and the others keep the model's flags.

top_stripe_dup_die sends the page of the member on channel 2, die 0, a second time under an unused
tag once that member has completed, with the members on channel 3 held. It must complete with the
model's result for the page, its image and stripe_error.

top_stripe_commit holds back the last member of the stripe on a channel other than the target's,
so the target is accepted and waits. From the target's acceptance, a commit is requested 9,000
cycles after the one before, and the member is let go after the third commit that finds the target
still waiting. The commits write no shadow, so every epoch has the tables of epoch 1 and takes the
model's lines of epoch 1. COMMIT_STATUS is polled, and for each commit the copy must end within
8,000 cycles and the swap must come within 9,000 cycles of the request. While a commit waits, DRAIN
is read between two reads of COMMIT_STATUS, and the test fails when both still show the wait after
DRAIN has shown the draining epoch without live jobs. At least three commits must fall while the
target waits. A swap past its bound prints the jobs in flight and the completions of the draining
epoch since the request.

top_stripe_open_bind runs a stripe of N = 1 on slot 0 twelve times, each time under the next
generation, with tR fixed at 300 cycles so that the block, idle between openings, repeats the cycles
of each opening. Every cycle below is counted from the acceptance of the member. The first opening
gives the cycle in which the target's completion is first presented. The next three read STRIPE_STATUS
in every third cycle from 1,200 cycles before it to 16 after, each shifted by one, which gives the
state and live count of every cycle there and the first cycle in which the slot reads free. Each of
the next seven openings sends a copy of the member under an unused tag and the present generation,
accepted 3 cycles before to 3 cycles after that cycle, and writes STRIPE_OPEN in the cycle after
the acceptance. STRIPE_STATUS is read two cycles before the acceptance and three cycles after the
write. The request is bound when the slot did not read free in its acceptance cycle, and the write
must be refused exactly when the request is bound or the slot reads other than free with a live count
of zero in the access cycle. An accepted write must return the next generation, with STRIPE_STATUS
open, empty and without live jobs. A refused one must leave STRIPE_OPEN unchanged, and STRIPE_STATUS
must read as in the same cycle of the calibration, plus one live job for a bound request. The copy
completes with the member's result and stripe_error, the slot is opened again if the write was
refused, and STRIPE_STATUS must then read open with nothing counted or live before the next opening
sends its target and member. Every target must be rebuilt and every opening must count exactly its
member, and each opening after the first must present its target's completion in the same cycle. The
test fails unless at least one write was refused with a bound request while the slot read free with a
live count of zero in its access cycle. An info line gives each cycle of the calibration and a
FIGURE line each offset.

top_stripe_gen_wrap holds copies of the target and of the data member on channel 2, die 0, under
unused tags at the request ports of channels 0 and 2, which are quiesced after the script so that
the copies wait there with ``req_valid`` high. The case's own requests wait behind them in the
testbench. A monitor checks in every cycle, until the enable, that both copies are presented with
their own fields and ``req_ready`` low. The slot, opened by the script in generation g, is closed
and opened 15 times, and each open must return the next generation with STRIPE_STATUS open and
empty. The 16th open would give g again and must be refused, with STRIPE_STATUS and STRIPE_OPEN
unchanged. The two channels are then enabled, and both copies are stale. The copy of the target must
complete UNCORRECTABLE with stripe_error and issue no read, and the copy of the member must complete
with the model's result for its page, its image and stripe_error. STRIPE_STATUS must not change while
the member's copy runs or after it. The next open must return g, and the stripe of the case, sent in
that opening, must rebuild its target.

top_stripe_rebuild4_held runs four stripes of N = 4, one per slot, with members on all four
channels and the targets on four different channels, among 36 hard jobs per channel at the rates of
top_throughput_rated. The case leaves four tags unused, and the targets are moved to them and set
aside before the run, so no hard job waits for them. Once every member has completed, STRIPE_STATUS
must read ready for all four slots. The request model is then paused until no channel is presenting,
and the four targets are brought back together. They must be presented at the request ports in one
cycle (the release), while every channel still has hard jobs to run. A ready slot with no failed
member admits its target without a read, so the four rebuilds are requested within a few cycles of
each other. The test has the sense-port and latency checks of top_throughput and the iteration check
of top_throughput_rated, in which a rebuilt target counts no decode. Every target must complete
PARITY with the model's data, every line must complete exactly once, at least one hard codeword must
complete between the release and the last rebuild, and every slot must be free at the end. The
specification bounds a single rebuild by 1,500 cycles and lets one rebuild at a time hold an output
slot, so the k-th rebuild to complete must do so within k x 1,500 cycles of the release. The test
prints the release cycle, the acceptance and completion cycles of every target and the cycles
between successive rebuild completions.

top_stripe_c_differs runs a case of three epochs whose code goes from 16 to 20 block rows and back,
with every page of its stripes placed in one epoch. Each channel's lines are held from the first line
of a later epoch. Once every line before that point has completed, the test replays the shadow writes
of the next epoch, commits and checks EPOCH, and then lets the lines of that epoch go. Slot 0 has two
members in epoch 1 and its third member and target in epoch 2, so the third member breaks the slot and
must complete with its own status and stripe_error. Slot 1 has all its members in epoch 1 and its
target in epoch 2, so the target meets a ready slot of another C. Both targets must complete
UNCORRECTABLE with stripe_error and without a read. Slot 2 has members in epochs 1 and 3 and its target
in epoch 3, and the target must be rebuilt. The test checks that the case has this shape, that
STRIPE_STATUS reads open for slot 0 and ready for slot 1 before the commit of epoch 2 and open for slot
2 after it, that every line completes once, and that every slot is free at the end.

top_stripe_reset holds every page on all four sequencer models until half the lines of the case are
in flight, with no completion, and then resets the block. The lines in flight are sent again after
the configuration script has run once more, so the stripe is accumulated from the start under a new
opening of generation 1, and every job must complete once with the model's result and statistics.

top_history_evict orders its jobs by the stimulus. Channel 0 writes key K, then a second job hits K
and is held at its stage-H read. Channel 1 writes four other keys of the same set, so the fourth
evicts K, and that fourth job completes while channels 2 and 3 hold the sense buffer full. The held
job then escalates to its retry row and writes K into the least recently used way, so the third job
of channel 0 hits it and the last job of channel 1, whose key was in that way, misses.

The calibration tests give the channel of the case a single tag, so each job completes before the
next is taken and every soft decode that succeeds is sampled at K = 0. The case writes CAL_SCALE,
CAL_MIN and CAL_CTRL before the channel is enabled, and the jobs of epoch 2 are held at the request
port. The model writes the files below, and the test reads every register named there against them.

========================  ================================================================================
File                      Contents
========================  ================================================================================
``cal_plan.txt``          channel, first held line, apply mask, rows written and skipped, page types
                          skipped, clear mask
``cal_bins_before.txt``   the 16 bins of each of the 32 rows once the jobs of epoch 1 have completed
``cal_state_before.txt``  CAL_SAMPLES (added, dropped) and the record of each page type at that point
``cal_llr.txt``           every LLR shadow row after the apply: the model's fit of the bins above, or the
                          row of epoch 1 where the fit skips it
``cal_bins_end.txt``,     the same after the jobs of epoch 2, and after CAL_CLEAR of the clear mask
``cal_bins_cleared.txt``
``cal_commit.txt``        the commit of epoch 2, as an APB script
========================  ================================================================================

Once the jobs of epoch 1 have completed, top_cal_basic reads every bin over the CAL_BIN window,
CAL_SAMPLES and CAL_RECORD. Each bin read may wait at most 40 cycles. It writes CAL_APPLY and polls
CAL_STATUS, which must read busy in the first access after the write and must read the model's
rows written, rows skipped and page types skipped once busy has cleared. The apply must end within
400 cycles, counted from the end of the write to the end of the read that shows busy clear, less the
three cycles of that read. Every LLR shadow row is then compared, the fitted rows are committed as
epoch 2, and the held jobs decode with them. Their completions, DRAM images and epoch are checked
against the model's decode with the fitted table, as for any job. At the end the bins and
CAL_SAMPLES are read again, with the samples of epoch 2 added. top_cal_p1, top_cal_p2,
top_cal_skewed and top_cal_aging run the same scenario on their cases. Because the jobs run one at
a time, the rows of top_cal_aging halve in the order in which the model adds the samples.

top_cal_errors runs that scenario with a page that fails stage S among the jobs of epoch 1, which
must be counted in CAL_SAMPLES.dropped and carry no flag, and with a CAL_MIN that skips the row of
bucket 1 (one codeword) but fits that of bucket 0. Writes of CAL_CTRL with W = 15 and of CAL_MIN = 0
must be refused. COMMIT, a write to the LLR window (to the skipped row), a write to LLR_CFG,
CAL_APPLY and CAL_CLEAR are each written in the access after a CAL_APPLY and must be refused. The
CAL_STATUS read that follows must still show busy, otherwise the test fails because it could not
place the write inside the apply. EPOCH, LLR_CFG, the shadow rows and the bins must be unchanged
afterwards. After the jobs of epoch 2, a COMMIT is followed at once by a CAL_APPLY, which must be
refused while COMMIT_STATUS.copying, read after it, still shows the copy. Last, CAL_CLEAR of page
type 0 must read clear_busy in the first access after it and end within 72 cycles, its rows and
record must read zero, and a write to CAL_SAMPLES must clear both counts.

top_cal_throughput writes CAL_CTRL with enable set after the post-reset initialization and runs
top_soft_throughput. Every calibrated completion must be a sample added, so CAL_SAMPLES.added must
equal their number, none may be dropped when every job completes SOFT, and at least one decode
must be sampled.

Measured targets
----------------

The throughput tests stream four channels at 2/3 beat per cycle, with the case's cells set so that
hard decoding averages about three iterations, DRAM ready at 75 % on AW and W, and pages in read
order. A stall cycle is a cycle with tvalid high and tready low on a sense port. Latency runs from
the last beat of a hard codeword's read to the first cycle of its completion. The soft decode rate
is the span from the first to the last SOFT completion divided by one less than their number. All 16
soft jobs are submitted at once, so the four soft slots stay taken and ugr_ms always has a job
waiting.

.. list-table::
   :header-rows: 1
   :widths: 34 18 22 26

   * - Figure
     - Target
     - Measured
     - make target
   * - sense stall cycles, tR 2,000 to 3,000, 160 codewords
     - 0
     - 0 on every port
     - test-bench-top_throughput
   * - hard latency, same run
     - at most 1,500 cycles
     - average 800, maximum 1,065
     - test-bench-top_throughput
   * - sense stall cycles and hard latency, 800 codewords
     - 0, at most 1,500 cycles
     - 0 on every port, average 795, maximum 1,071
     - test-long
   * - sense stall cycles, tR 500 to 3,000, 160 codewords
     - 0
     - 0 on every port, latency maximum 795 on seed 1 (average 664), and 771 and 940 on seeds 2
       and 3 (average 672 and 782)
     - test-bench-top_throughput_short_tr
   * - sense stall cycles and hard latency, tR 2,000 to 3,000, 160 codewords at 2.94 iterations on
       average in the model
     - 0, at most 1,500 cycles
     - 0 on every port, average 794, maximum 1,057 on seed 1 (maximum 991 and 938 on seeds 2 and 3)
     - test-bench-top_throughput_rated
   * - hard latency behind a decode at the iteration limit
     - at most 1,500 cycles
     - maximum 958
     - test-bench-top_latency
   * - the same while ugr_ms drains a soft decode at a fixed 10 iterations
     - at most 1,500 cycles
     - 518, 776, 905 and 1,034 cycles (the fourth), equal on seeds 1 to 3
     - test-bench-top_latency_soft_four
   * - post-reset initialization
     - at most 4,096 cycles
     - 2,982
     - test-bench-top_reset_first_cycle
   * - throughput with a commit every 9,000 cycles, 160 codewords
     - within 2 % of the run without commits
     - throughput 0.55 % higher than without commits (38,091 cycles against 38,300), 4 commits
     - test-bench-top_commit_rate
   * - the same, 800 codewords
     - within 2 % of the run without commits
     - 177,232 cycles against 177,459 (ratio 1.0013), 19 commits, commit to swap at most 2,708
       cycles
     - test-long
   * - sense and cancel timeouts at 2
     - 2,048 to 3,072 cycles each
     - 2,086 and 2,112
     - test-bench-top_flush
   * - soft decode, 16 soft jobs at a fixed 10 iterations, tR 2,000 to 3,000
     - at most 4,915 cycles per codeword (3.0 Gb/s)
     - 4,378 cycles per codeword (3.37 Gb/s)
     - test-bench-top_soft_throughput
   * - soft decode as above with calibration enabled at K = 0
     - at most 4,915 cycles per codeword (3.0 Gb/s)
     - not yet run, the share of decodes sampled is printed
     - test-bench-top_cal_throughput
   * - soft decode, 32 soft jobs at six strobes and a fixed 10 iterations, tR 10,300
     - at most 4,915 cycles per codeword (3.0 Gb/s)
     - 4,376 to 4,377 cycles per codeword (3.37 Gb/s) on seed 1, and on seeds 2 and 3 by separate
       runs, over every SOFT completion and from the fourth on
     - test-long
   * - sense stall cycles, soft reads of four channels merged at once at 2/3 beat per cycle
     - 0
     - 0 on every port
     - test-bench-top_soft_merge
   * - hard latency with ugr_ms loading and draining, tR 2,000 to 3,000, 253 hard codewords, ugr_bf
       at 2.84 iterations on average
     - at most 1,500 cycles, at least one hard codeword inside a soft window
     - average 602, maximum 841 on seed 1 (1,056 and 1,073 on seeds 2 and 3), 23 hard codewords
       inside soft windows, 0 stall cycles on every port
     - test-bench-top_latency_soft
   * - hard latency with decodes at the iteration limit landing eight at a time, 128 hard codewords,
       ugr_bf at 4.15 iterations on average
     - outside the target
     - average 958, maximum 2,094 on seed 1 (2,428 and 2,331 on seeds 2 and 3), 0 stall cycles on
       every port
     - test-bench-top_latency_soft_cluster

The rows of ``make test-long`` and the figures of seeds 2 and 3 come from the run of ``make
regress`` on commit f914837, which runs the long tests on seed 1 only. The figures of
top_soft_long_tr on seeds 2 and 3 were taken by separate runs on the RTL of commit 3b00cdb, which
commit f914837 does not change. The other figures on seed 1 come from the run of ``.ci/run`` that
the README gives.

Not covered
-----------

No top-level test has a commit that changes CODE_BF or CODE_BF_THRESH under traffic.
top_commit_ms_limit commits a new CODE_MS, but it holds its soft jobs until the swap, so no job of
the old settings decodes with ugr_ms after it. top_commit_code changes the code, and top_soft_commit
the strobe pairs, step and LLRs. The soft-load cycles inside ugr_ms are not measured at the top level, because they are not
visible at the ports of ugr_top. The abort and quiesce tests use one channel each, apart from
top_flush_abort, which flushes and aborts three channels with single writes.
