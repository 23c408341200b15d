Release notes
=============

Changes on main after release 1.0
---------------------------------

These changes are on main and are not part of a release yet. All but the last four change what
firmware and the channel controllers see at the ports, as the chapter Interface now states.

- Stripe parity recovery, the first feature named for later work in release 1.0, with the new unit
  ugr_xor. The request gains the stripe field (8 bits, at the end of ``req_t``), the completion the
  flags parity_assist and stripe_error, and the status PARITY takes the value 7. The registers
  STRIPE_OPEN, STRIPE_STATUS, STRIPE_CLOSE, ERR_STRIPE and LLR_PRIOR, the STRIPE_ERROR interrupt and
  the statistics counter 16 (PARITY) are new. The chapter Interface, section Stripes, gives the
  rules, and the chapter ugr_xor the unit. A soft column now leaves ugr_llr three cycles after it
  arrives instead of one, so a soft load of 149 columns takes two cycles longer.
- Online LLR calibration, the second feature named for later work, with the new unit ugr_cal. The
  completion gains the flag calibrated as the most significant of its five flags, and the registers
  CAL_CTRL, CAL_SCALE, CAL_MIN, CAL_APPLY, CAL_CLEAR, CAL_STATUS, CAL_SAMPLES, CAL_RECORD and the
  CAL_BIN window are new. COMMIT and writes to the LLR window, LLR_CFG and LLR_PRIOR are refused
  while an apply runs. The chapter Interface, section Online LLR calibration, gives the rules, and
  the chapter ugr_cal the unit. The post-reset initialization also clears the histogram.
- A STRIPE_OPEN is refused when a request presented at a port in the cycle before names the slot
  with the generation that the open would give, so a request held at a port through 15 openings of
  its slot never binds to the sixteenth.
- The verdict carries one success bit (converged, syndrome good and CRC good) that ugr_seq and
  ugr_xor both read, and ugr_bf no longer drains a decode that did not converge.
- A READ waits while its channel presents a cancel with the read id that the READ would carry, so a
  cancel that outlives its read can no longer end a later READ of the same tag. The sequencer must
  take every cancel that it is presented.
- A failed read sets sense_error when it ends in or before the access cycle of the abort of its job,
  which for a read failed by a flush is the cycle in which the flush acts, so every read that a
  flush fails before the abort now sets it. An abort stops the sense timeouts of its reads from the
  cycle after the write's access cycle.

- A min-sum iteration limit of 0 in CODE_MS is refused at commit with cause 6 (CODE_ERR_MS_LIMIT),
  so the min-sum decoder runs 1 to 63 iterations and a decode that runs the whole limit reports the
  limit. Release 1.0 took a limit of 0 as 64 and reported such a decode as 0 iterations.
- Every quiesce or abort that acts on an idle channel raises CHAN_IDLE, also when the channel was
  already quiescing. Release 1.0 raised none in that case.
- An abort drops a READ of the channel's jobs that is still inside the block, so no READ of a job in
  flight at the abort is first presented on ``rd`` later than the cycle after the abort write's
  access cycle. In release 1.0 such a READ could be presented a few cycles later and then cancelled.
- A commit whose CODE shadow is unchanged since the last compile, and whose staging slot holds that
  compile, skips the compile (132 cycles against 2,677 for the default code, measured by
  ``make test-bench-regs_code``).
- The register header no longer carries the reset values of the register map, which the chapter
  Interface gives in its register table, and the register map in ``ugr_pkg`` is the one that
  ``ugr_regs_apb`` decodes.
- The code-read findings of the chapter Design review are applied, except the rows that its section
  Findings of the code read still lists, and the build scripts fail a single bench target on a
  build error, a failing seed or an unknown name.
- Every output of a unit must hold its old value until 44.4 ps after the clock reaches the unit's
  reference register, the minimum input delay that every input now assumes instead of 222 ps, so
  the unit runs check the hold budget between units (chapter Layout). ugr_regs, ugr_intake,
  ugr_track, ugr_llr and ugr_out pass ``make pnr`` under these constraints.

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

ugr_intake, ugr_regs, ugr_code, ugr_sbuf, ugr_track, ugr_bf, ugr_ms, ugr_verify, ugr_out, the RAM
wrappers and the reset synchronizer have testbenches of their own, and ugr_llr is tested with
ugr_sbuf in its testbench. The top-level testbench drives every port of ``ugr_top``
with models of the four channel sequencers, the APB4 manager, the request ports and the DRAM, and
its scoreboard checks every completion and DRAM word against the reference model or, in a few
checks named in the chapter Top-level testbench, against a rule of the specification. Its 59 tests
run on seed 1 in ``make test`` and on seeds 2 and 3 in ``make regress``, which also runs the three
long tests. The epoch wrap test runs only in ``make test-wrap``.

The reference model is a Python package with NumPy. It contains the encoder, the cell-voltage
generator, fixed-point copies of both decoders, the escalation policy, a floating-point sum-product
decoder and the case generator that writes the files of the testbench.

SymbiYosys checks the tag table and the epoch handover in nine runs, three of them unbounded proofs,
three bounded proofs and three covers. eqy setups, run by hand outside
CI, compare the equivalent mutants and several restructured modules with their earlier versions
(chapter Formal verification). The release also contains the mutant table with its scripts, the
OpenROAD scripts for synthesis, layout and timing on ASAP7 from one configuration and one set of
constraints, and the Icarus replay of a unit testbench on a synthesized or routed netlist.

Results
^^^^^^^

The section Measured results of the README gives every figure of the release with the make target
that measured it, and the chapters Top-level testbench, Reference model, Timing and Layout describe
how each was taken. The figures were taken on commit f914837. Release 1.0 meets the targets of the
specification for sense-port stalls and hard-path latency under rated traffic, soft-decoding
throughput, the correction limit against floating-point sum-product, throughput under table
commits, post-reset initialization, code compile time, synthesis timing of each unit alone, line and
branch coverage with every cover point, the mutants and the formal proofs. ugr_out, ugr_llr and
ugr_intake pass ``make pnr``, and their routed netlists replay their unit testbenches.

Known issues
^^^^^^^^^^^^

The section Known issues of the README is the full list, with the figures and the make target of
each. The following do not work or are not done in release 1.0:

- Hard codewords behind eight soft-bound jobs whose decodes all run to the ugr_bf iteration limit
  miss the latency target of 1,500 cycles, and top_latency_soft_cluster fails. Those decodes average
  more iterations than the specification's condition of at most three.
- Only ugr_out, ugr_llr and ugr_intake have a layout that passes. ugr_track misses hold at the fast
  corner by less than a picosecond, the layouts of ugr_regs and ugr_code did not finish detailed
  routing, and the larger units and ugr_top have no layout.
- The whole design has no timing figure after buffering, and no top-level test has been run on a
  netlist.
- ugr_bf has no synthesis figure on commit f914837.
- Three mutants are equivalent to the design against a limit of two waivers, one row left the
  mutant table although its line is still there, and four rows were added by hand.
- top_epoch_wrap has not been run to the end, so the epoch wrap is untested.
- Some behaviour at the ports may surprise a user: a min-sum iteration limit of 0 runs as 64
  iterations, a second quiesce or abort of an idle channel raises no CHAN_IDLE, an abort does not
  stop a READ already in the issue pipeline, ``axi_bid`` is not checked, and a marker with ``tlast``
  low discards the beats up to the next ``tlast``.
- The findings of the code reads (chapter Design review, section Findings of the code read) are not
  applied, because a change to the RTL would invalidate the measured results.
- A single bench target exits 0 when its bench fails, so only ``make test`` fails on it.
- ``.ci/run`` takes longer than the specification's aim of half an hour.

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