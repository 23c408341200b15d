# Ugra-LDPC

Ugra-LDPC is a NAND read-recovery and LDPC decoding subsystem for an enterprise SSD controller,
written in SystemVerilog. One instance serves four NAND channels and keeps up to 64 codewords in
flight. Each codeword of the quasi-cyclic code (Z = 256, 16 to 20 block rows, 4 KiB of user data and
32 bytes of metadata ending in a CRC-32C) is read through the channel sequencer, decoded by a
bit-flipping decoder that takes two block columns per cycle, checked, and written to DRAM over AXI4
before its completion is returned. A codeword that fails is read again at the retry rows of its page
type, then at a level estimated from the earlier reads, and then with soft strobes that a layered
min-sum decoder corrects. Firmware configures the block over APB4, and every table can be rewritten
under traffic through a shadow copy and an epoch commit.

```
 req[4] ---> ugr_intake ---admit---> ugr_seq <--history, estimate--> ugr_track
              tag table               |  job contexts, age order, escalation H, R, T, S
                  ^                   |
 APB ---> ugr_regs (tables, epochs)   +--- rd[4], cancel[4] -------------> channel sequencers
              |                       |                                          |
              v                       +--- decode requests          sense[4] AXI4-Stream
          ugr_code --column lists--+             |                               v
              |                    v             v                  ugr_sbuf (planes, soft slots,
              +--layer lists--> ugr_bf (load, 2 decode engines)     strobe merge)
                                ugr_ms (layered min-sum)  <------------ ugr_llr (hard bits,
                                       | decoded codewords                 region to LLR)
                                       v
                                ugr_verify (syndrome, CRC-32C, per-die statistics)
                                       |
                                       v
                                ugr_out ---> AXI4 write (256 bit) ---> DRAM
                                        ---> cpl[4] completions
```

## Features

- Four request ports with round-robin acceptance into a 64-entry tag table, duplicate-tag drop, and
  admission oldest first with a sense-buffer plane reservation and epoch capture.
- Read issue per channel, oldest job first, with read ids that carry a generation, one read per tag,
  a cancel channel, a flush handshake after reset and on request, a sense timeout and a cancel
  timeout.
- A sense buffer of 24 general banks (6,144 lines of 256 bits) with a segment free list, line
  assembly from four 64-bit AXI4-Stream ports, discard of stale, malformed and aborted pages, and four
  soft slots in eight banks of their own into which strobe pages are merged as 2-bit counts.
- Erased-page detection, and a bit-flipping decoder with one load engine and two decode engines, each
  two block columns per cycle, with a fixed flip-to-syndrome delay and early stop in mid-pass.
- Escalation through stage H (at the offsets of the read-level history), every retry row of the page
  type, stage T (a valley estimate from the ones counts and load syndrome weights of the earlier
  reads, repeated once if the read fails) and stage S (2, 4 or 6 strobes around the stage-T offsets).
- A read-level history of 4,096 entries (1,024 sets of four ways with LRU) keyed by die, block group
  and page type, written after every RETRY or SOFT success, with a firmware clear.
- A layered offset min-sum decoder with 256 lanes, two circulants per cycle, 6-bit posteriors,
  compared magnitudes capped at 7 so that a saturated posterior keeps its sign, compressed check
  messages, out-of-order issue within a layer behind a pending-write scoreboard,
  early stop or a fixed iteration count, and load and drain overlapped with the next decode. The
  layer lists are compiled with each commit, ordered to keep read-after-write hazards rare.
- An independent syndrome recheck and CRC-32C check that turns a miscorrection into UNCORRECTABLE,
  and 16 counters per die (codewords, corrected bits, iterations with a histogram, one count per
  status) readable and clearable over APB.
- An AXI4 write manager (256 bits, 16 writes outstanding) and four completion queues that a stalled
  port cannot block for the others.
- APB4 registers with RETRY, LLR and CODE shadow tables (the RETRY and LLR slots in RAM), a compile
  of the base matrix with limit checks, a commit through three rotating table slots, epoch
  retirement, channel enable, quiesce, abort and flush, interrupts and error counters.
  `sw/ugr_regs.h` is the register header.

## Build and test

The tests need Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys, eqy and Icarus Verilog
on PATH, and Python 3 with NumPy and pytest. The continuous-integration script `.ci/run` installs the
Debian and Python packages and checks the rest.

| Command | What it does |
| --- | --- |
| `make -k -j3 --output-sync=target lint test elab` | the test command: lint, every test and Yosys elaboration side by side; `.ci/run` runs it beside `make formal` and then runs `make coverage` |
| `make lint` | Verilator -Wall and slang on every shipped file list, Verible format check |
| `make test` | unit testbenches on three seeds, top-level tests on seed 1 and the model's pytest suite, every bench built with line and user coverage |
| `make elab` | Yosys reads ugr_top and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the tag table and the epoch handover |
| `make coverage` | line, branch and cover-point coverage of the last `make test` runs, against 90 % and the cover points |
| `make mutants` | deliberate one-line faults applied to copies, each run against its test (outside CI) |
| `make regress` | seeds 2 and 3 of the top-level tests, `make test-long` and `make mutants` (outside CI) |
| `make accuracy` | correction limits of the min-sum model and a floating-point sum-product decoder (outside CI) |
| `make floor` | min-sum failures out of 10,000 codewords at 0.7, 0.8 and 0.9 of the correction limit (outside CI) |
| `make synth UNIT=name` | OpenROAD synthesis and slow-corner timing of one unit on ASAP7; `UNIT=ugr_top` synthesizes every unit, then the glue, and times the joined design |
| `make pnr UNIT=name` | the OpenROAD flow of one unit through routing, both corners (outside CI) |
| `make gate UNIT=name` | the unit testbench's port values replayed on the unit's netlist in Icarus from unknown values, every output compared with the RTL run (outside CI) |

`.ci/run` runs lint, `make test`, elaboration, the proofs and coverage. Seeds 2 and 3 of the
top-level tests, the long tests and the mutants are outside CI, because with them `.ci/run` would not
finish within an hour on a two-core machine (the mutants alone took 29 minutes on two cores).
`make regress` runs them. On 21 December 2026 seeds 2 and 3 gave 84 passed and 2 failed, the two
being top_latency_soft_cluster (known issue), on a shared machine with three times the usual time
limits. The mutants gave 27 of 30 killed, with M012 and M027 waived and M028 listed. M024 and M031 were
killed by the testbench watchdog in a second run, after the first run's time limit had proved too
short for it. The four rows added since (M032 to M035, on the min-sum arithmetic) were each killed by
tb_ms in a run of those rows alone, and M008 and M025, whose lines moved by a few lines, have not
been run again. The long tests last ran on 20 December 2026, before the soft path was added.

## Documents

The reference manual is in `doc/`: the interface (ports, registers, protocols), the algorithms, the
microarchitecture, one chapter per unit, the reference model, the testbench, the test plan, the
formal proofs, timing, layout and the design review.

## Measured results

Figures from simulation of ugr_top (Verilator, the top-level testbench, seed 1), from unit
testbenches, from the reference model and from synthesis of each unit alone. The make target that
measured each is given; `doc/testbench.rst`, `doc/model.rst` and `doc/timing.rst` have the details.

| Figure | Target | Measured | make target |
| --- | --- | --- | --- |
| sense-port stall cycles, four channels at 2.4 GB/s, hard decoding at about three iterations, tR 2,000 to 3,000 | 0 | 0 on every port | `test-bench-top_throughput` |
| the same at tR 500 to 3,000 | 0 | 0 on every port | `test-bench-top_throughput_short_tr` |
| cycles from a hard codeword's last input beat to its completion, same runs | at most 1,500 | at most 1,065 | `test-bench-top_throughput` |
| latency of hard pages landing together behind a decode at the iteration limit | at most 1,500 | at most 958 | `test-bench-top_latency` |
| the same under rated hard traffic while ugr_ms loads and drains soft jobs (23 to 28 hard codewords inside a ugr_ms window) | at most 1,500 | at most 1,073 on seeds 1 to 3 | `test-bench-top_latency_soft` |
| soft decode, fixed 10 iterations, default code, four soft jobs queued, tR 2,000 to 3,000 | at least 3.0 Gb/s (at most 4,915 cycles per codeword) | 4,378 cycles per codeword, 3.37 Gb/s | `test-bench-top_soft_throughput` |
| the same in the ugr_ms testbench, back to back | at most 4,915 cycles | 4,278 cycles | `test-bench-tb_ms` |
| sense-port stall cycles, four channels merging strobes at once | 0 | 0 on every port | `test-bench-top_soft_merge` |
| soft load of 149 columns | none set | 155 cycles, at most 163 beside hard reads | `test-bench-sbuf` |
| correction limit of the fixed-point decoder against floating-point sum-product, 2,000 codewords per point, default LLR table (scale 1.25, offset 1) | at least 90 % | 92.0 % (raw BER 0.01704 against 0.01852) | `accuracy` |
| min-sum failures below the correction limit, 10,000 codewords at each of raw BER 0.01180, 0.01348 and 0.01517 (0.7, 0.8 and 0.9 of 0.01685) | none set (aim none) | 0, 0 and 0 (the earlier cap of 15 failed 58, 25 and 16 of 5,000) | `floor` |
| throughput with a commit every 20 us (9,000 cycles), 160 codewords | within 2 % | 0.5 % higher | `test-bench-top_commit_rate` |
| post-reset initialization | at most 4,096 cycles | 2,982 cycles | `test-bench-top_reset_first_cycle` |
| code compile, default code and R = 20 | at most 8,000 cycles | 2,674 and 3,350 cycles | `test-bench-code` |
| worst setup slack after synthesis, slow corner, 2,222 ps clock, each unit alone | 0 or more | +592 ps (ugr_ms before the magnitude cap), next ugr_intake +648 ps and ugr_verify +656 ps | `synth UNIT=<unit>` |
| the same for the ugr_ms phase-1 and phase-2 stages with the magnitude cap | 0 or more | +528 ps and +501 ps | `synth UNIT=ugr_ms_phase1 SYN_F=rtl/ugr_ms.f`, `synth UNIT=ugr_ms_phase2 SYN_F=rtl/ugr_ms.f` |
| RAM macros of the whole design, sum of the units | none set | 549 (807 before the tiling rule of the timing chapter) | `elab`, `synth UNIT=<unit>` |
| synthesized netlists of ugr_intake, ugr_regs, ugr_out, ugr_code, ugr_track and ugr_llr from unknown values, unit testbench replayed | every compared output equal to the RTL run | all six pass, 10,000 to 20,000 cycles each plus a mid-traffic reset window where the testbench has one | `gate UNIT=<unit>` |
| the routed ugr_intake netlist, the same check | the same | pass, 3,000 cycles, 11 of 11 outputs | `gate UNIT=ugr_intake NETLIST=...` |
| ugr_llr placed and routed: unrouted nets, router DRC violations, worst setup and hold slack at WC and BC | 0, 0, 0 or more | 0, 0, +951 ps setup and +29 ps hold | `pnr UNIT=ugr_llr` |
| the same for ugr_intake | 0, 0, 0 or more | 0, 0, +557 ps setup and +35 ps hold | `pnr UNIT=ugr_intake` |
| line and branch coverage of the RTL (Verilator block points), the runs of `make test` | 90 % each, every cover point of the test plan hit | 99.7 % lines, 99.1 % branches, 22 of 22 cover points | `coverage` |
| one-line RTL mutants killed by their tests (deliberate test bugs in `dv/mutants/mutants.tsv`) | 30, at most two waived | 31 of 34 killed; M012 and M027 waived and M028 listed, all three proved equivalent by eqy | `mutants` |

The synthesis figures are without placement or wire parasitics. They were taken on the RTL before
the drain FIFO, the read request queue and the line helpers were shared between units and before
ugr_regs was split in two, and eqy proves every module those changes touched equivalent to its
earlier version. ugr_track, ugr_code and ugr_sbuf were synthesized again with the new RAM tiling
(+919, +996 and +762 ps). The whole ugr_ms unit has not been synthesized with the magnitude cap.

## Known issues

Each line is a known issue, a missed or unmeasured target, or a feature not yet built.

- top_latency_soft_cluster fails: when eight soft-bound jobs' own decodes at the ugr_bf iteration
  limit land together they hold both decode engines, and hard codewords behind them take up to 2,428
  cycles. The latency budget covers one engine held by a failing decode, and the decodes of that case
  average 4.15 iterations, outside the requirement's condition of at most three. Meeting 1,500 cycles
  there would need a lower iteration limit, preemption or a third decode engine.
- The min-sum magnitude cap of 7 is timed in the two ugr_ms stages it changes (phase 1 +528 ps,
  phase 2 +501 ps), and the whole ugr_ms unit has not been synthesized again with it.
- Three drawn mutants are equivalent to the design (M012, M027 and M028), against a limit of two
  waivers. M012 and M027 (a cast of a one-bit operand to a narrower width) are waived with their eqy
  proofs, and M028 (a clamp comparison that gives the same value at the boundary) is listed in
  `dv/mutants/known_survivors.tsv` with the reason. The three proofs are run by hand with
  `dv/mutants/equiv.sh` (M027's, on `ugr_drain_fifo` alone, takes about a minute), not in CI.
- The whole design has no timing figure after buffering. `make synth UNIT=ugr_top` now synthesizes
  every unit, the glue with the units as black boxes, and joins them (1,977,873 cells, 807 macros
  with the former RAM tiling, 468,137 um2), because one Yosys run over the design ran out of memory on 24 GiB. Timing the joined
  netlist was still in `repair_design` after 80 minutes at 9.3 GiB. By hand without that step, the
  port paths meet 450 MHz with +755 ps or more and every path between two units has +880 ps or more,
  but one unbuffered macro write-enable net in ugr_ms shows -2,022 ps (buffered in the unit run,
  which meets +592 ps). Two attempts have been made; `doc/timing.rst` has the figures.
- Only ugr_llr and ugr_intake have been placed and routed, and both pass `make pnr` (every net
  routed, no router DRC violation, no negative slack at either corner). ugr_regs stalled in detailed routing on
  its first attempt, and the wider macro halo and lower utilization now in `syn/config.mk` have been
  taken through global routing only. ugr_out, ugr_code and ugr_track have not been run. ugr_seq,
  ugr_sbuf, ugr_verify, ugr_ms and ugr_bf (114,000 to 883,000 cells after synthesis) are beyond what
  one machine of this kind routes in a session, and ugr_top has no layout. `doc/layout.rst` has the
  details.
- `make gate` replays only part of each unit testbench (10,000 to 20,000 cycles, Icarus runs at 12 to
  180 cycles a second), has been run on one routed netlist (ugr_intake, 3,000 cycles), and no
  top-level test has been run on a netlist. The ugr_code and ugr_track runs used netlists of the
  former RAM tiling. Three outputs were never compared (`regs_verify_stat_req`, `llr_regs_table_req` and
  `llr_ms_col`), because no request falls inside the replayed windows.
- The per-die statistics are 4,096 flops with a write enable per die rather than a RAM, because the
  update pipeline and the APB read each need a read port in the same cycle and reset must clear them
  without a walk.
- The formal proofs of admission order, progress and the admission epoch are bounded (depths 9 to
  15), and the unbounded tag-table proof assumes that a full acceptance queue takes no push. Under
  load, two proofs need more than the default 480 s per proof; CI runs them with a longer limit.
- Test limitations: the soft-load cycle count is measured only in the ugr_sbuf testbench;
  top_history, top_history_lru and top_history_evict order the jobs that meet in the history by the
  stimulus, and only top_history_order has meetings whose outcome does not depend on order; the
  tb_sbuf release and read-end monitors and the tb_ms abort placement read internal signals;
  top_bf_pending_flip relies on a case seed that was searched for the pending-flip situation (a
  pytest check fails if a model change loses it).
- The whole `.ci/run` took 47 minutes (2,826 s) on a clean clone with an empty HOME, held to two
  cores (`taskset -c 0,1`), against an aim of thirty and the 120-minute CI limit. That run was made
  before the repeated-flush checks (about 1,500 cycles) were added to top_flush. Other work loaded
  the other six cores for its first 35 minutes. It gave 108 passed and 1 failed (the known
  top_latency_soft_cluster seed), 9 of 9 proofs and the coverage above. On all eight cores of an
  otherwise idle machine the same script took 15 minutes (924 s) on the final commit, with the same
  results. The test command is over the aim of ten minutes, and the mutants are not in CI.
