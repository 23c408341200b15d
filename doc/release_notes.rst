Release notes
=============

Release 1.0
-----------

Release 1.0 of Ugra-LDPC is the complete read-recovery and decoding path of one instance. It
accepts jobs from four channel controllers into a 64-entry tag table and reads each codeword through
the channel sequencer. The codeword is decoded by the bit-flipping decoder, checked by syndrome and
CRC-32C, written to DRAM over AXI4 and then completed. A codeword that fails is read again at the
retry rows of its page type, then at a tracked read level, and then with 2, 4 or 6 soft strobes,
from which the layered min-sum decoder corrects it. Every RETRY, LLR and CODE table can be
rewritten under full traffic through a shadow and an epoch commit, and each channel can be
quiesced, aborted and flushed alone. Firmware sees the block through the APB4 register map of the
chapter Interface and the register header ``sw/ugr_regs.h``.

The release contains the units below, their RAM wrappers and reset synchronizer, the top level
``ugr_top``, the unit and top-level testbenches, the Python reference model, the SymbiYosys proofs
and the synthesis and layout scripts.

==============  ==========================================================================
Unit            Content in 1.0
==============  ==========================================================================
ugr_regs        APB4 registers, RETRY and LLR tables with a shadow and three slots, commit
                and epoch retirement, interrupts, error counters, channel commands
ugr_intake      four request ports, 64-entry tag table, duplicate-tag drop, admission in
                acceptance order with a sense-buffer reservation and epoch capture
ugr_seq         job contexts, escalation through stages H, R, T and S, oldest-first read and
                decode arbitration, read cancel, flush and sense and cancel timeouts
ugr_track       read-level history of 4,096 entries and the valley estimator of stage T
ugr_sbuf        sense buffer of 24 general banks with a segment free list, line assembly from
                four AXI4-Stream ports, four soft slots with strobe merge
ugr_llr         hard read path with ones counts and erased-page detection, region-to-LLR
                mapping
ugr_code        CODE shadow and compile with limit checks, column lists for every consumer,
                min-sum layer lists ordered against read-after-write hazards
ugr_bf          bit-flipping decoder with one load engine and two decode engines, two block
                columns per cycle, early stop in mid-pass
ugr_ms          layered offset min-sum decoder with 256 lanes, two circulants per cycle,
                6-bit posteriors and out-of-order issue within a layer
ugr_verify      syndrome recheck, CRC-32C check, per-die statistics
ugr_out         AXI4 write manager with 16 writes outstanding, four completion queues
==============  ==========================================================================

Measured results
----------------

The measured-results table of the README gives the figures of this release against their targets.
Every figure there names the make target that measured it, so that it can be measured again. The
table covers hard-path throughput and latency, the soft-decode rate, the accuracy of the soft
decoder, throughput under commits, post-reset initialization, code compile time, timing after
synthesis, RAM macro counts, the gate-level replays, the units that have been placed and routed,
coverage and the mutants. The chapters Top-level testbench, Reference model, Timing and Layout
describe how each figure was taken.

Known issues
------------

The known-issues list of the README gives the reason and the figures of each item below.

- top_latency_soft_cluster fails, because hard codewords behind eight decodes at the ugr_bf
  iteration limit exceed 1,500 cycles, a case outside the condition of the latency target.
- The whole ugr_ms unit has not been synthesized with the min-sum magnitude cap, only the two
  stages that the cap changes.
- Three drawn mutants are equivalent to the design against a limit of two waivers, so one of them
  (M028) is listed as a survivor.
- The whole design has no timing figure after buffering.
- Only ugr_llr and ugr_intake have been placed and routed, and ugr_top has no layout.
- The gate-level replay covers part of each unit testbench and one routed netlist, and no top-level
  test has been run on a netlist.
- The per-die statistics are held in flops rather than in a RAM.
- The formal proofs of admission order, progress and the admission epoch are bounded, and the
  unbounded tag-table proof assumes that a full acceptance queue takes no push.
- Some tests rely on the order of their stimulus, on internal signals or on a searched case seed,
  and the soft-load cycle count is measured only in the ugr_sbuf testbench.
- The CI script takes longer than its aim, and the mutants run outside CI.

Not in 1.0
----------

The following are not included in release 1.0:

- a die-level XOR parity recovery engine that feeds soft decoding
- online calibration of the LLR tables from decoded statistics
- soft reads assisted by the neighbouring word line
- offload of the background read-disturb scan
- a second soft decoder that shares ugr_code
