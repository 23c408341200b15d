Release notes
=============

Release 1.0
-----------

Release 1.0 of Ugra-LDPC contains the whole read-recovery and decoding path of one instance.
Requests from four channel controllers enter a 64-entry tag table and are admitted oldest first with
a sense-buffer reservation and the active epoch. Each codeword is read through the channel sequencer
at the offsets of the read-level history, decoded by the bit-flipping decoder, checked by syndrome
and CRC-32C and written to DRAM over AXI4 before its completion is returned. A codeword that fails
is read again at the retry rows of its page type, then at a level estimated from the earlier reads,
and then with 2, 4 or 6 soft strobes that the layered min-sum decoder corrects. The RETRY, LLR and
CODE tables can be rewritten under traffic through a shadow copy and an epoch commit, and each
channel can be enabled, quiesced, aborted and flushed on its own. Firmware sees the block through
the APB4 register map of the chapter Interface and the register header ``sw/ugr_regs.h``, whose
register map a pytest check compares with ``ugr_pkg``.

Contents
^^^^^^^^

The release contains the top level ``ugr_top`` with its reset synchronizer ``ugr_reset_sync``, the
RAM wrappers, the bound checkers and the eleven units below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Content in 1.0
   * - ugr_regs
     - APB4 registers, RETRY, LLR and CODE shadows with the RETRY and LLR slots in RAM, commit
       through three rotating table slots, epoch retirement, channel enable, quiesce, abort and
       flush, interrupts and error counters
   * - ugr_intake
     - four request ports with round-robin acceptance, the 64-entry tag table, duplicate-tag drop,
       admission oldest first with a sense-buffer plane reservation and epoch capture
   * - ugr_seq
     - job contexts, escalation through stages H, R, T and S, age order over the jobs, read issue
       with read ids that carry a generation, one read per tag, read cancel, flush, sense and
       cancel timeouts, decoder dispatch and completion records
   * - ugr_track
     - read-level history of 4,096 entries (1,024 sets of four ways with LRU) keyed by die, block
       group and page type, with a firmware clear, and the valley estimator of stage T
   * - ugr_sbuf
     - sense buffer of 24 general banks with a segment free list, line assembly from four 64-bit
       AXI4-Stream ports, discard of stale, malformed and aborted pages, and four soft slots in
       eight banks of their own into which strobe pages are merged
   * - ugr_llr
     - hard read path with ones counts and erased-page detection, region-to-LLR mapping of the
       soft columns
   * - ugr_code
     - CODE shadow and its compile with limit checks, column lists for every consumer, and layer
       lists for ugr_ms ordered to keep read-after-write hazards rare
   * - ugr_bf
     - bit-flipping decoder with one load engine and two decode engines, each two block columns per
       cycle, with a fixed flip-to-syndrome delay and early stop in mid-pass
   * - ugr_ms
     - layered offset min-sum decoder with 256 lanes, two circulants per cycle, 6-bit posteriors,
       compared magnitudes capped at 7, compressed check messages, out-of-order issue within a
       layer, early stop or a fixed iteration count, and load and drain overlapped with the next
       decode
   * - ugr_verify
     - syndrome recheck and CRC-32C check that turn a miscorrection into UNCORRECTABLE, and 16
       counters per die readable and clearable over APB
   * - ugr_out
     - AXI4 write manager of 256 bits with 16 writes outstanding, and four completion queues that a
       stalled port cannot block for the others

ugr_intake, ugr_regs, ugr_code, ugr_sbuf, ugr_track, ugr_bf, ugr_ms, ugr_verify, ugr_out and the RAM
wrappers have testbenches of their own. The top-level testbench drives every port of ``ugr_top``
with models of the four channel sequencers, the APB4 manager, the request ports and the DRAM, and
its scoreboard checks every completion and DRAM word against the reference model. Its 59 scenarios
run on seed 1 in ``make test`` and on seeds 2 and 3 in ``make regress``, which also runs the three
long tests. The epoch wrap test runs only in ``make test-wrap``.

The reference model is a Python package with NumPy. It contains the encoder, the cell-voltage
generator, fixed-point copies of both decoders, the escalation policy, a floating-point sum-product
decoder and the case generator that writes the files of the testbench.

SymbiYosys proves the tag table and the epoch handover in nine runs. eqy setups, run by hand outside
CI, compare the equivalent mutants and several restructured modules with their earlier versions
(chapter Formal verification). The release also contains the mutant table with its scripts, the
OpenROAD scripts for synthesis, layout and timing on ASAP7 from one configuration and one set of
constraints, and the Icarus replay of a unit testbench on a synthesized or routed netlist.

Results
^^^^^^^

The section Measured results of the README holds every figure of the release with the make target
that measured it, and the chapters Top-level testbench, Reference model, Timing and Layout describe
how each was taken. The table below repeats the figures that have a target in the specification.
They were taken on commit f914837, and the simulation figures come from one run of ``.ci/run`` on a
clean clone of that commit (top-level tests on seed 1). The best figures of the targets missed on
earlier commits are under Known issues.

.. list-table::
   :header-rows: 1
   :widths: 34 20 28 18

   * - Figure
     - Target
     - Measured
     - make target
   * - sense-port stall cycles and cycles from a hard codeword's last input beat to its completion,
       four channels at 2.4 GB/s, case drawn to average 2.944 iterations
     - 0 and at most 1,500
     - 0 on every port, at most 1,057
     - ``test-bench-top_throughput_rated``
   * - the same with the case of top_throughput
     - 0 and at most 1,500
     - 0 on every port, at most 1,065 (average 800)
     - ``test-bench-top_throughput``
   * - latency of hard pages landing together behind a decode at the iteration limit
     - at most 1,500
     - at most 958
     - ``test-bench-top_latency``
   * - soft decode, fixed 10 iterations, default code, four soft jobs queued
     - at least 3.0 Gb/s
     - 3.37 Gb/s (4,378 cycles per codeword)
     - ``test-bench-top_soft_throughput``
   * - correction limit of the fixed-point decoder against floating-point sum-product, 2,000
       codewords per point
     - at least 90 %
     - 92.0 %
     - ``accuracy``
   * - throughput with a commit every 20 us, 160 codewords
     - within 2 %
     - 0.55 % higher
     - ``test-bench-top_commit_rate``
   * - worst setup slack after synthesis, slow corner, 2,222 ps clock, each unit alone
     - 0 or more
     - +592 ps (ugr_ms), ugr_bf not run on commit f914837
     - ``synth UNIT=<unit>`` (ugr_ms with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``)
   * - ugr_out placed and routed (unrouted nets, router DRC violations, worst setup and hold slack
       at both corners)
     - 0, 0, 0 or more
     - 0, 0, +391 ps setup, +35 ps hold
     - ``pnr UNIT=ugr_out NUM_CORES=3``
   * - the same for ugr_llr
     - 0, 0, 0 or more
     - 0, 0, +770 ps setup, +30 ps hold
     - ``pnr UNIT=ugr_llr NUM_CORES=3``
   * - the same for ugr_intake
     - 0, 0, 0 or more
     - 0, 0, +356 ps setup, +35 ps hold
     - ``pnr UNIT=ugr_intake NUM_CORES=3``
   * - line and branch coverage of the RTL and the cover points of the test plan
     - 90 % each, every cover point hit
     - 99.7 % lines, 99.1 % branches, 22 of 22 cover points
     - ``coverage``
   * - one-line RTL mutants killed by their tests
     - 30, at most two waived
     - 31 of 34 killed, M012 and M027 waived, M028 listed
     - ``mutants``
   * - formal proofs
     - every proof passes
     - 9 of 9
     - ``formal``

The hard-path latency target is missed in top_latency_soft_cluster, which is the first of the known
issues below.

Known issues
^^^^^^^^^^^^

- top_latency_soft_cluster fails. When the decodes of eight soft-bound jobs at the ugr_bf iteration
  limit land together they hold both decode engines, and the hard codewords behind them take up to
  2,094 cycles on seed 1 and 2,428 and 2,331 on seeds 2 and 3, the two failures among the 118 seeded
  runs of ``make regress``. Those decodes average 4.15 iterations, outside the specification's
  condition of at most three, and meeting 1,500 cycles there would need a lower iteration limit,
  preemption or a third decode engine.
- The case of top_throughput averages 3.04 iterations in the model, just above the condition of the
  hard-path target. top_throughput_rated runs the same traffic with a case drawn to 2.944 iterations
  and checks that average, and it is the run that stands for the rated condition.
- Three drawn mutants (M012, M027 and M028) are equivalent to the design, against a limit of two
  waivers. M012 and M027 are waived with their eqy proofs and M028 is listed in
  ``dv/mutants/known_survivors.tsv``, and the three proofs are run by hand with
  ``dv/mutants/equiv.sh``, not in CI.
- Row M013 left the mutant table when its line moved, although the line is still there, so it was
  never run and is likely a fourth equivalent mutant. Rows M032 to M035 were added by hand, not
  drawn. Of the 30 drawn rows, 27 are killed.
- The whole design has no timing figure after buffering. ``make synth UNIT=ugr_top`` joins the unit
  netlists because one Yosys run over the design ran out of memory, and after two attempts timing
  the joined netlist was still in ``repair_design`` after 80 minutes.
- Timed by hand without buffering, the port paths and the paths between units of the whole design
  meet 450 MHz, but one unbuffered macro write-enable net in ugr_ms shows -2,022 ps (buffered in the
  unit run). No make target measures these figures, which the chapter Timing gives.
- ugr_bf keeps the synthesis figure of commit e1f0ec0 (+967 ps), since two later runs were stopped
  in ABC and it was not run on commit f914837. Its named widths in ugr_bf_dec since then are proved
  equivalent by eqy, but the drain FIFO and line helpers now shared with ugr_ms have no equivalence
  proof in any chapter or make target.
- ugr_track misses hold at the fast corner by 0.4 ps on the chip enable of a history RAM macro in
  its first layout (commit 8dacb1e, +824 ps setup). Its second layout and the second ugr_regs layout
  were cut off in detailed routing, so ugr_regs has only the figures of global routing (+454 ps
  setup, +0.14 ps hold at the slow corner).
- The detailed router of ugr_code held 24 GiB at 10 % of its first pass and was stopped, with +263
  ps of setup and +29.6 ps of hold slack after global routing. ugr_seq, ugr_sbuf, ugr_verify, ugr_ms
  and ugr_bf are too large to route in 24 GiB, and ugr_top has no layout.
- ugr_track and ugr_regs were laid out with the former input delays (chapter Layout, section Input
  delays).
- The gate-level replays of ugr_code and ugr_track cover 20,000 cycles and one reset window of their
  testbench runs. The routed netlists of ugr_out, ugr_llr and ugr_intake have been replayed in whole
  and that of ugr_track in part, and no top-level test has been run on a netlist.
- ugr_code_layers gates the write enables of its two list RAMs with ``rst_n``, so the reset net
  reaches a data path. The gate keeps the random state of simulation from writing the RAMs before
  the first clock edge, and it was kept because the equivalence setup cannot prove its removal.
- The findings of the code reads are not applied, because they came after the figures were taken
  (chapter Design review, section Findings of the code read). They include a dead output of
  ugr_regs_tables, constants declared more than once or not used, comments that contradict their
  code, widths written as numbers, names outside the house style, input-to-output paths of ugr_out
  and ugr_regs that the unit chapters do not state, duplicated drain code and flop FIFOs, a lint
  waiver on ``rst_n`` that covers every file, unit testbench verdicts that do not fail on an ERROR
  line alone, the flop array of ugr_ms_post, 58 checker assertions named ``a_*`` without the
  ``ugr_`` prefix, and RTL comments of which about half are short labels.
- The per-die statistics are 4,096 flops rather than a RAM, because the update pipeline and the APB
  read each need a read port in the same cycle and reset must clear them without a walk.
- The formal proofs of admission order, progress and the admission epoch are bounded (depths 9 to
  15), the unbounded tag-table proof assumes that a full acceptance queue takes no push, and the
  segment count of the sense buffer has no proof. Under load two proofs need more than the default
  480 s, and CI runs them with a longer limit.
- top_epoch_wrap needs about 176 million cycles, more than a day of simulation, and has not been run
  to the end. Its length is set by the code compile of about 2,700 cycles that every commit runs,
  even with the code unchanged.
- Some tests are limited. The soft-load cycle count is measured only in the ugr_sbuf testbench, only
  top_history_order of the history tests has meetings whose outcome does not depend on the order of
  the stimulus, tb_sbuf and tb_ms read internal signals for some checks, top_bf_pending_flip relies
  on a searched case seed, several FIFO underflow assertions of ugr_out, ugr_bf and ugr_ms restate
  the pop logic they check, and the hard latency that every top-level test prints is checked against
  1,500 cycles only in the latency and throughput tests.
- No chapter states and no test measures the shortest tR at which the hard path keeps full rate,
  and no chapter states the worst-case hard latency as a function of the iteration limit.
- No top-level test commits new decoder settings under traffic, and the register header is checked
  against the register map of ``ugr_pkg``, which the RTL does not use for its decode.
- top_retired_ahead neither runs its DRAIN check nor can see a copy of the epoch 4 tables into the
  draining slot. The interface chapter's rules for EPOCH.valid at the epoch wrap and for the timing
  of RETIRED and DRAIN were read from the RTL and have no test.
- Some behaviour at the ports may surprise a user and is left for a later change: a min-sum
  iteration limit of 0 runs as 64 iterations, a second quiesce or abort of an idle channel raises no
  CHAN_IDLE, an abort does not stop a READ already in the issue pipeline, ``axi_bid`` is not
  checked, and a marker with ``tlast`` low discards the beats up to the next ``tlast``.
- A single bench target (``make test-bench-<name>``) exits 0 when its bench fails or does not
  build, so only ``make test`` fails on a failing bench. Two code files written by the model's code
  generator do not say so, and the check that they match it is in no make target.
- ``.ci/run`` is over its aims of half an hour in the specification and of 60 minutes on two
  cores. On commit f914837 it took 88.5 minutes on two cores while other jobs ran on the rest of
  the machine (96 minutes in an earlier run of the same commit under heavier load), and the mutants
  take about 32 minutes of it.

Not in 1.0
^^^^^^^^^^

The channel sequencer, with the ONFI signaling and the vendor read-retry commands, is outside the
block and exists only as a testbench model. The following features are named for later work and are
not contained in release 1.0:

- a die-level XOR parity recovery engine that feeds soft decoding
- online calibration of the LLR tables from decoded statistics
- soft reads assisted by the neighboring word line
- offload of the background read-disturb scan
- a second soft decoder that shares ugr_code