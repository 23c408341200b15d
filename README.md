# Ugra-LDPC

Ugra-LDPC is a NAND read-recovery and LDPC decoding subsystem for an enterprise SSD controller,
written in SystemVerilog. One instance serves four NAND channels and keeps up to 64 codewords in
flight. Each codeword of the quasi-cyclic code (Z = 256, 16 to 20 block rows, 4 KiB of user data and
32 bytes of metadata ending in a CRC-32C) is read through the channel sequencer, decoded by a
bit-flipping decoder that takes two block columns per cycle, checked, and written to DRAM over AXI4
before its completion is returned. A codeword that fails is read again at the retry rows of its page
type. Firmware configures the block over APB4, and every table can be rewritten under traffic through
a shadow copy and an epoch commit.

```
 req[4] ---> ugr_intake ---admit---> ugr_seq ---------- rd[4], cancel[4] ---> channel sequencers
              tag table               |  job contexts, age order                     |
                  ^                   |  escalation H, R                  sense[4] AXI4-Stream
 APB ---> ugr_regs (tables, epochs)   |                                              v
              |                       +--- decode requests            ugr_sbuf (sense buffer)
              v                                 |                                    |
          ugr_code ---column lists--->  ugr_bf (load engine, 2 decode engines) <-- ugr_llr
                                                | converged codewords
                                                v
                                        ugr_verify (syndrome, CRC-32C)
                                                |
                                                v
                                        ugr_out ---> AXI4 write (256 bit) ---> DRAM
                                                ---> cpl[4] completions
```

## Features

What is built and runs end to end at the top level is the hard path:

- Four request ports with round-robin acceptance into a 64-entry tag table, duplicate-tag drop, and
  admission oldest first with a sense-buffer plane reservation and epoch capture.
- Read issue per channel, oldest job first, with read ids that carry a generation, one read per tag,
  a cancel channel, a flush handshake after reset and on request, a sense timeout and a cancel
  timeout.
- A sense buffer of 24 banks (6,144 lines of 256 bits) with a segment free list, line assembly from
  four 64-bit AXI4-Stream ports, and discard of stale, malformed and aborted pages.
- Erased-page detection, and a bit-flipping decoder with one load engine and two decode engines, each
  two block columns per cycle, with a fixed flip-to-syndrome delay and early stop in mid-pass.
- Escalation through stage H and every retry row of the page type, then UNCORRECTABLE.
- An independent syndrome recheck and CRC-32C check that turns a miscorrection into UNCORRECTABLE.
- An AXI4 write manager (256 bits, 16 writes outstanding) and four completion queues that a stalled
  port cannot block for the others.
- APB4 registers with RETRY, LLR and CODE shadow tables, a compile of the base matrix with limit
  checks, a commit through three rotating table slots, epoch retirement, channel enable, quiesce,
  abort and flush, interrupts and error counters. `sw/ugr_regs.h` is the register header.

Not built yet: the read-level history and valley estimator (ugr_track, stage T), the soft path (soft
slots, strobe merge, LLR mapping, ugr_ms, stage S) and the per-die statistics. Until they are, stage H
reads at zero offsets and a job whose retry rows are exhausted completes UNCORRECTABLE.

## Build and test

The tests need Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys and Icarus Verilog on
PATH, and Python 3 with NumPy and pytest. The continuous-integration script `.ci/run` installs the
Debian and Python packages and checks the rest.

| Command | What it does |
| --- | --- |
| `make -k lint test elab` | the test command: lint, every test, Yosys elaboration; `.ci/run` runs it and then `make mutants` |
| `make lint` | Verilator -Wall and slang on every shipped file list, Verible format check |
| `make test` | unit testbenches, top-level tests and the model's pytest suite |
| `make elab` | Yosys reads ugr_top and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the tag table and the epoch handover |
| `make mutants` | deliberate one-line faults applied to copies, each run against its test |
| `make synth UNIT=name` | OpenROAD synthesis and slow-corner timing of one unit on ASAP7 |

## Documents

The reference manual is in `doc/`: the interface (ports, registers, protocols), the algorithms, the
microarchitecture, one chapter per unit, the reference model, the testbench and the design review.

## Measured results

Figures from simulation of ugr_top (Verilator, the top-level testbench) and from synthesis of each
unit alone. The make target that measured each is given; `doc/testbench.rst` and `doc/timing.rst`
have the details.

| Figure | Target | Measured | make target |
| --- | --- | --- | --- |
| sense-port stall cycles, four channels at 2.4 GB/s, hard decoding at about three iterations, tR 2,000 to 3,000 | 0 | 0 on every port | `test-bench-top_throughput` |
| the same at tR 500 to 3,000 | 0 | 0 on every port | `test-bench-top_throughput_short_tr` |
| cycles from a hard codeword's last input beat to its completion, same runs | at most 1,500 | at most 834 | `test-bench-top_throughput_short_tr` |
| the same over 800 codewords | at most 1,500 | average 632, maximum 748 | `test-long` |
| latency of hard pages landing together behind a decode at the iteration limit | at most 1,500 | at most 957 | `test-bench-top_latency` |
| throughput with a commit every 20 us (9,000 cycles), 160 codewords | within 2 % | 0.07 % lower | `test-bench-top_commit_rate` |
| the same over 800 codewords, 19 commits, no job lost, duplicated or run with mixed epochs | within 2 % | 0.02 % lower | `test-long` |
| post-reset initialization | at most 4,096 cycles | 2,982 cycles | `test-bench-top_reset_first_cycle` |
| code compile of the default code | at most 8,000 cycles | 157 cycles | `test-bench-code` |
| worst setup slack after synthesis, slow corner, 2,222 ps clock, every unit | 0 or more | +618 ps (ugr_seq); ugr_bf +941 ps | `synth UNIT=<unit>` |

The soft-decode throughput and accuracy targets belong to the soft path, which is not built, so they
are not measured. The synthesis figures are without placement or wire parasitics, and no unit has
been placed and routed.

## Known issues

Each line is a known issue, a missed or unmeasured target, or a feature not yet built.

- Not built: the read-level history and valley estimator (ugr_track), stage T and its repeat of a
  failed read, the soft path (soft slots, strobe merge, LLR mapping, ugr_ms and its layer lists,
  stage S) and the per-die statistics, whose APB window answers PSLVERR. Stage H reads at zero
  offsets, and a job whose retry rows are exhausted completes UNCORRECTABLE.
- Not measured, because the soft path is not built: soft-decode throughput (3.0 Gb/s) and soft-decoder
  accuracy (90 % of sum-product).
- Coverage is not set up, and `make formal` is not yet part of CI, which adds both once every unit
  runs at the top level. The formal proofs of admission order, progress and the admission epoch are
  bounded (depths 9 to 15), and the unbounded tag-table proof assumes that a full acceptance queue
  takes no push.
- RETIRED and DRAIN can show an epoch as retired for up to two cycles after a commit swap while an
  admission of that epoch, made in the swap cycle, is still being counted, because ugr_regs registers
  the live-count events before it applies them. The swap itself is proved safe. The mutants of ugr_ms and ugr_track (5 of the 30) are not drawn yet.
- Two mutants survive their tests and still need a test that kills them: M021 (ugr_sbuf_port) and
  M025 (ugr_seq), listed in `dv/mutants/known_survivors.tsv`.
- With a random initial state, the bound checkers of some units and of the RAM wrappers can fire at
  the first clock edge, before the synchronized reset has cleared the state they sample. The
  top-level tests run on seed 1, where this does not happen.
- ugr_regs holds its RETRY and LLR table slots in flops (about 17,000) rather than in one macro.
- No unit has been placed and routed (`make pnr`), and the gate-level check of the synthesized
  netlist from unknown initial values has not been run. The platform's simulation models of the
  fakeregfile macros do not match their LEF and liberty views, so that check must use the models in
  `dv/macros`.
- `make -k lint test elab` took about 12 minutes on a shared eight-core machine, against an aim of
  ten.
- ugr_sbuf has no assertion on the depth of its segment-map fill queue, and the per-channel flush
  counters of ugr_seq are 3 bits wide with no assertion against more than seven flushes outstanding.
- Test limitations: top_malformed and top_sense_timeout take their expectations for a failed read
  from the testbench rather than from the model's case files, top_dup_tag makes its own duplicates,
  top_bf_pending_flip relies on a case seed that was searched for the pending-flip situation (a
  pytest check fails if a model change loses it), and the sequencer model takes C from the last
  CODE_DIM write, so no case changes R across a commit under traffic.
