Top-level testbench
===================

The top-level testbench drives ``ugr_top`` through all of its ports with bus-functional models and
checks every completion against the reference model. It is module based SystemVerilog, built once
with Verilator, and each test is one run of that build with a scenario named by ``+test`` and a case
folder named by ``+case``. The case folder is written by the reference model from a case description
in ``dv/tests/cases`` (chapter Reference model, section Case folder), so every expected value comes
from the model and none from the design.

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
Reference model chapter states: read level j of the page type at ``64 x level - 32`` plus offset j,
and the bit is 1 XOR the parity of the number of levels at or below the cell voltage. A read of N
strobes returns N pages in strobe order at the saturated strobe offsets. The number of columns C is
taken from the last CODE_DIM written before a commit, so a case that changes R must not have traffic
across that commit.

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
4 or 6, and ptype must equal page mod 4.

Faults are attached to the next read of a given tag:

================  ==================================================================================
Fault             Behaviour
================  ==================================================================================
short, long       the first page has the given number of beats fewer or more
wrong strobe      the first page carries strobe index + 1; a single-page read then stays open and
                  answers a cancel with a marker, because the block ends a read only at strobe N - 1
late              tR is longer by the given number of cycles
hang              no page; a cancel is answered with a marker
hang, deaf        no page and no marker until the model is reset
stale after       a copy of the last page is sent again, under the same read id, some cycles later
stale before      a page under the read id of the next generation is sent before the real page
================  ==================================================================================

A hold setting stops a model from starting pages (flush markers still go), and a per-tag pass lets
chosen reads through a hold. The latency and reset tests use them to line pages up.

APB, DRAM and request models
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The APB model performs one transfer at a time with a setup and an access phase. It replays
``apb.txt`` line by line, checks PSLVERR and read values as the script states, and starts the request
lists at the ``G`` line. It also notes DATA_BASE, META_BASE and CODE_DIM for the other models.

The DRAM model accepts AW and W at random ready percentages, pairs data beats with addresses in order
(data may come first), and answers each burst after a random latency, in order, with bvalid delayed
at random. It checks AWID 0, AWSIZE 5, INCR bursts, the cache and protection fields, full strobes,
WLAST, 4 KiB boundaries, at most 16 addresses outstanding, and that every burst falls on a tag's data
(16 beats) or metadata (one beat) address. An address range can be set to answer SLVERR once. Per tag
it records the words written since the tag's job was accepted, words written twice, bursts not yet
answered and error responses.

The request model presents the lines of ``req<n>.txt`` in order, each one ``gap`` cycles after the
previous acceptance, and holds a line until no job of its tag is in flight on any channel. It can add
duplicates of its own: after a chosen line is accepted, a request with the same tag is presented on a
chosen channel, and the job's completion is held back until the duplicate has been taken, so the
duplicate always meets the job in flight.

Scoreboard
^^^^^^^^^^

On the first cycle a completion is presented, the scoreboard finds the job by tag (its channel and
request line), takes the line of ``cpl.txt`` whose epoch matches when there are several, and compares
every field that the line's care bits select. A job with an image must have written each of its 129
words exactly once, with the contents of the image, and a job without one must have written nothing.
Every write burst of the job must have been answered, and the job's read must have ended. An error
response expected from the DRAM model sets the expected xfer_error flag. Completions of a tag that is
not in flight, or on the wrong channel, are errors. At the end every line must have been accepted and
completed once, or taken as a duplicate.

The scoreboard also measures hard-path latency: for a job that completes CLEAN or HARD after one read,
the cycles from the last beat of that read to the first cycle of its completion.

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

``make test`` builds the testbench once in ``build/top`` and runs the default list below, each test in
``build/test/top_<name>/1``, together with the rest of the project's tests. ``make test-long`` runs the
long list. One test alone runs with ``make test-bench-top_<name>``. A test passes when the simulation
exits cleanly, prints ``PASS <name>`` and no line with ERROR, FAIL or ``%Error``. A test prints PASS only
when every check passed and at least one job completed. A case generation error or a build error
fails every affected test.

Further plusargs override settings for experiments: ``+tr_min`` and ``+tr_max`` (cycles),
``+dram_ready_pct``, ``+cpl_ready_pct``, ``+order_random`` and ``+trace_sequencers``, which prints every
read accepted, page started and stall cycle.

``tb_selftest`` checks the models without the design. It senses 24 reads of random offsets, strobe
counts and steps from a random array and compares every beat with pages sensed by the model
(``dv/tb/selftest_case.py``), runs cancels before and in the middle of a page, flush order, every fault
and a sequencer reset, writes bursts through the DRAM model with data before address and an error
response, and presents one right completion and nine wrong ones to the scoreboard, each of which
must be reported.

``dv/tests/test_top_cases.py`` (pytest) checks that the cases still contain what their tests are named
after: a zero syndrome with a flip in flight in the pending-flip case, a decode at the iteration
limit ahead of hard pages in the latency case, and the retry depth of the escalation cases.

Tests
-----

Every test runs on seed 1.

=========================  ========================================================================
Test                       Scenario
=========================  ========================================================================
top_clean                  clean pages on four channels; at least one CLEAN
top_hard                   60 raw errors per page; at least one HARD
top_retry_one              pages that decode only at the single retry row of their page type
top_retry_many             pages that decode only at rows 2 to 5 of five
top_erased                 erased pages among clean ones
top_uncorrectable          pages that fail stage H and all three retry rows
top_bad_crc                codewords with a wrong CRC, which must end UNCORRECTABLE
top_bf_pending_flip        T = 1 and W = 0 with one raw error, so the syndrome is zero while flips
                           are still in flight; the model gives the result
top_dup_tag                eight duplicates of live tags on the job's channel and the next one;
                           ERR_DUP_TAG and the DUP_TAG interrupt
top_malformed              short, long and wrong-strobe stage-H pages of retry jobs, with the sense
                           timeout at 4; ERR_MALFORMED and the SENSE_ERROR interrupt
top_stale                  stale pages before and after real ones on every channel; ERR_STALE and
                           the STALE_PAGE interrupt
top_sense_timeout          a hung and a late stage-H read, timeout 2; ERR_SENSE_TIMEOUT
top_axi_error              SLVERR on one burst; xfer_error, ERR_XFER and the XFER_ERROR interrupt
top_full_buffer            all reads held until 64 jobs are in flight, then released
top_reset_traffic          a block reset after a third of the jobs, with channels 2 and 3 and the
                           DRAM keeping what they owe; lost jobs are presented again
top_reset_first_cycle      requests, sense beats, a write response, ready on every port and an APB
                           read in the first cycle after the reset input rises
top_random                 every job kind on four channels, random gaps and backpressure
top_throughput             hard-path throughput and latency at tR 2,000 to 3,000
top_throughput_short_tr    the same at tR 500 to 3,000
top_latency                four pages landing together behind a decode at the iteration limit
top_stale_after_reset      an old page owed from before a reset arrives on channel 0 after the new
                           job of its tag, on channel 1, has issued its read
tb_selftest                the models without the design
top_throughput_long        (long list) top_throughput with 200 jobs per channel
=========================  ========================================================================

Two expectations are derived in the testbench from a rule of the specification rather than read from
``cpl.txt``, because the case format cannot yet express them. In top_malformed and top_sense_timeout
the failed read is always the stage-H read of a job that the model sends to a retry row, and a failed
read counts as a failed decode of its stage, so the job ends exactly as the model says with sense_error
set. In top_dup_tag a duplicate is dropped, so it has no completion, and the count of duplicates must
equal ERR_DUP_TAG.

Measured targets
----------------

The throughput tests stream four channels at 2/3 beat per cycle, with the case's cells set so that
hard decoding averages about three iterations, DRAM ready at 75 % on AW and W, and pages in read
order. A stall cycle is a cycle with tvalid high and tready low on a sense port. Latency runs from
the last beat of a hard codeword's read to the first cycle of its completion.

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
     - average 815, maximum 1,104
     - test-bench-top_throughput
   * - sense stall cycles and hard latency, 800 codewords
     - 0, at most 1,500 cycles
     - 0 on every port, average 812, maximum 1,101
     - test-long
   * - sense stall cycles, tR 500 to 3,000, 160 codewords
     - 0
     - 0 on every port, latency average 678, maximum 834
     - test-bench-top_throughput_short_tr
   * - hard latency behind a decode at the iteration limit
     - at most 1,500 cycles
     - maximum 957
     - test-bench-top_latency
   * - post-reset initialization
     - at most 4,096 cycles
     - 2,982
     - test-bench-top_reset_first_cycle

Not covered
-----------

Commits under traffic, quiesce, abort, flush by firmware, the cancel timeout, soft reads and every
stage after R have no top-level test yet. The sequencer model supports the faults they need.
