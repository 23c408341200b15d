# Ugra-LDPC

Version 1.0, with the changes on main after it that the chapter Release notes lists

Ugra-LDPC is a NAND read-recovery and LDPC decoding subsystem for an enterprise SSD controller,
written in SystemVerilog. One instance serves four NAND channels and keeps up to 64 codewords in
flight. Each codeword of the quasi-cyclic code (Z = 256, 16 to 20 block rows, 4 KiB of user data and
32 bytes of metadata ending in a CRC-32C) is read through the channel sequencer, decoded by a
bit-flipping decoder that takes two block columns per cycle, checked, and written to DRAM over AXI4
before its completion is returned. A codeword that fails is read again at the retry rows of its page
type, then at a level estimated from the earlier reads, and then with soft strobes that a layered
min-sum decoder corrects. Pages protected by a die-level XOR stripe can be rebuilt from the other
members of their stripe, or decoded with the XOR of the members as a prior when some members fail.
Firmware configures the block over APB4, and every table can be rewritten under traffic through a
shadow copy and an epoch commit.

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
                                       | decoded codewords                 region to LLR, prior)
                                       v                                        ^ accumulator
                                ugr_verify (syndrome, CRC-32C, <---rebuild--- ugr_xor (4 stripe
                                       |   per-die statistics) --members-->   slots, accumulators)
                                       +--sampled drains--> ugr_cal (regions from ugr_llr,
                                       |                    histogram, fit) --fitted rows--> ugr_regs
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
  assembly from four 64-bit AXI4-Stream ports, discard of stale, malformed and aborted pages, and
  four soft slots in eight banks of their own into which strobe pages are merged as 2-bit counts.
- Erased-page detection, and a bit-flipping decoder with one load engine and two decode engines,
  each two block columns per cycle, with a fixed flip-to-syndrome delay and early stop in mid-pass.
- Escalation through stage H (at the offsets of the read-level history), every retry row of the page
  type, stage T (a valley estimate from the ones counts and load syndrome weights of the earlier
  reads, repeated once if the read fails) and stage S (2, 4 or 6 strobes around the stage-T
  offsets).
- A read-level history of 4,096 entries (1,024 sets of four ways with LRU) keyed by die, block group
  and page type, written after every RETRY or SOFT success, with a firmware clear.
- A layered offset min-sum decoder with 256 lanes, two circulants per cycle, 6-bit posteriors,
  compared magnitudes capped at 7 so that a saturated posterior keeps its sign, compressed check
  messages, out-of-order issue within a layer behind a pending-write scoreboard,
  early stop or a fixed iteration count, and load and drain overlapped with the next decode. The
  layer lists are compiled with each commit, ordered to keep read-after-write hazards rare.
- An independent syndrome recheck and CRC-32C check that turns a miscorrection into UNCORRECTABLE,
  and 17 counters per die (codewords, corrected bits, iterations with a histogram, one count per
  status) readable and clearable over APB.
- Stripe parity recovery: four stripe slots opened and closed over APB with a generation per opening,
  each with an accumulator of C columns in two RAMs of its own. The final decode of every member
  (MEMBER or PARITY, the parity page's CRC checked with the correction for an even member count) is
  XORed in at two columns per cycle. A target whose stripe has no failed member is rebuilt exactly
  from the accumulator without a read and completes PARITY; one with failed members escalates as any
  job, and its stage S adds the parity prior of its page type to every channel LLR. Waiting targets
  hold no epoch, plane or live count, and stale, duplicate-die and refused jobs carry stripe_error.
  An open is refused while a request waiting at a port carries the generation it would return, so a
  request held through 15 openings never binds to a later one.
- Online LLR calibration: soft decodes are sampled at their ugr_ms load (every one that finds the
  region memory free, or one in K + 1), the region of every bit is recorded, and a successful
  decode adds its counts of decoded zeros and ones per region to a histogram row of its page type
  and bucket, which halves when it reaches 2^W. CAL_APPLY fits LLR rows to the histogram (a log2
  table, the row totals subtracted, rounding and clamping to 15) and writes them into the LLR
  shadow, from where a commit publishes them. Sampled jobs carry the completion flag calibrated.
- An AXI4 write manager (256 bits, 16 writes outstanding) and four completion queues that a stalled
  port cannot block for the others.
- APB4 registers with RETRY, LLR (with the parity priors) and CODE shadow tables (the RETRY and LLR slots in RAM), a compile
  of the base matrix with limit checks, a commit through three rotating table slots, epoch
  retirement, channel enable, quiesce, abort and flush, interrupts and error counters.
  `sw/ugr_regs.h` is the register header.

## Build and test

The tests need Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys with the yices and
bitwuzla solvers, eqy and Icarus Verilog on PATH, and Python 3.11 or later with NumPy and pytest.
`make synth`, `make pnr` and `make gate` also need the OpenROAD flow scripts with the ASAP7
platform, found through `FLOW_HOME`. The continuous-integration script `.ci/run` installs the Debian
and Python packages (ccache among them), checks that Verilator 5, slang, Verible, Yosys,
SymbiYosys, eqy and Icarus Verilog are on PATH, that every solver named by the proof configs is
there, and that Python is 3.11 or later.

| Command | What it does |
| --- | --- |
| `make -k -j3 --output-sync=target lint test elab` | the test command, which runs lint, every test and Yosys elaboration side by side. `.ci/run` runs it beside `make formal` and then runs `make coverage` and `make mutants` |
| `make lint` | Verilator -Wall and slang on every shipped file list, Verible format check |
| `make test` | unit testbenches and the testbench self-test on three seeds, top-level tests on seed 1, the pytest files of the model, the cases and the register header, and the code generator's check of the committed code files, every bench built with line and user coverage |
| `make test-bench-<name>` | one bench on its seeds, exiting non-zero on a build error, a failing seed or an unknown name |
| `make elab` | Yosys reads ugr_top and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the tag table, the epoch handover, the stripe slots and the calibration samples |
| `make coverage` | line, branch and cover-point coverage of the last `make test` runs, against 90 % and the cover points |
| `make mutants` | every row of the mutant table applied to a hard-linked copy and run against its test on the seed that kills it, with the unchanged objects served by ccache |
| `make regress` | seeds 2 and 3 of the top-level tests, `make test-long` (the long tests) and `make test-wrap` with a time limit of two hours (outside CI) |
| `make test-wrap` | top_epoch_wrap alone, 65,538 commits (outside CI, about an hour) |
| `make accuracy` | correction limits of the min-sum model, of the parity-assisted decode with one and two failed members, and of a floating-point sum-product decoder; with `ACCURACY_ARGS=--calibration` the limits of late-bucket pages with the fresh-page, the generator's and the fitted LLR tables (outside CI) |
| `make floor` | min-sum failures out of 10,000 codewords at 0.7, 0.8 and 0.9 of the correction limit (outside CI) |
| `make synth UNIT=name` | OpenROAD synthesis and slow-corner timing of one unit on ASAP7. `UNIT=ugr_top` synthesizes every unit, then the glue, and times the joined design |
| `make pnr UNIT=name` | the OpenROAD flow of one unit through routing, both corners (outside CI) |
| `make gate UNIT=name` | for ugr_intake, ugr_regs, ugr_xor, ugr_out, ugr_code, ugr_track, ugr_llr and ugr_cal, the units with a gate-level bench: the unit synthesized (or `NETLIST=path`), and the unit testbench's port values replayed on the netlist in Icarus from unknown values, every output compared with the RTL run (outside CI) |

`.ci/run` runs lint, `make test`, elaboration, the proofs, coverage and the mutants. Seeds 2 and 3
of the top-level tests, the long tests and top_epoch_wrap are left to `make regress`, to keep
`.ci/run` within its time aims. On commit b50e183, before the stripe parity recovery, `make regress` passed 122 of 124 seeded runs and
the three long tests. The two failures are seeds 2 and 3 of top_latency_soft_cluster (known issue),
and top_epoch_wrap did not finish within its limit of one hour (known issue). On commit ea66e7e, with
the stripe tests, seeds 2 and 3 of the 78 top-level tests passed in 154 of 156 runs, the two failures
again those of top_latency_soft_cluster. The long tests and top_epoch_wrap were not run there.

## Documents

The reference manual is in `doc/`: the interface (ports, registers, protocols), the algorithms, the
microarchitecture, one chapter per unit, the reference model, the testbench, the test plan, the
formal proofs, timing, layout and the design review. The chapter Release notes says what release 1.0
contains, what is known not to work in it and what it leaves out.

## Measured results

The simulation figures of seed 1 below were taken from `.ci/run` on a clean clone of commit f400b09.
`.ci/run` on a clean clone of commit 5300429, whose RTL is that of the present main apart from
comments, gave the same figures in the rows that were compared (top_throughput, top_latency,
top_soft_throughput, top_commit_rate, top_cal_throughput and top_reset_first_cycle), and the other
rows were not compared. Coverage, the mutants and the proofs are those of the `.ci/run` of commit
0cff92a, whose RTL and tests are those of the present main.
The rows marked `regress` and the figures of seeds 2 and 3 come from `make regress` on commit
b50e183, before the stripe parity recovery, and have not been repeated since. The synthesis, layout
and gate-level figures name their commits (chapters Timing and Layout). The plain correction limit and
the floor are those of commit f914837, because the arithmetic of the model's fixed-point decoder has
not changed since, the parity-assisted limits those of commit d83c36f, and the calibration limits
those of commit 7bb3763. The best figures of the targets missed (the whole-design timing and the
ugr_xor and ugr_code layouts) are given, with their commits, under Known issues. The chapters
Top-level testbench, Reference model, Timing and Layout give the details.

| Figure | Target | Measured | make target |
| --- | --- | --- | --- |
| sense-port stall cycles, four channels at 2.4 GB/s, hard decoding, tR 2,000 to 3,000 | 0 | 0 on every port | `test-bench-top_throughput` |
| cycles from a hard codeword's last input beat to its completion, same run | at most 1,500 | at most 1,065 (average 800) | `test-bench-top_throughput` |
| the two figures above with the case drawn to average 2.944 iterations (the specification's condition of at most three) | 0 and at most 1,500 | 0 on every port, at most 1,057 (991 and 938 on seeds 2 and 3) | `test-bench-top_throughput_rated` |
| the two figures above at tR 500 to 3,000 | 0 and at most 1,500 | 0 on every port, at most 795 cycles | `test-bench-top_throughput_short_tr` |
| the two figures above over 800 codewords | 0 and at most 1,500 | 0 on every port, at most 1,071 cycles (average 795) | `regress` (`test-long`) |
| latency of hard pages landing together behind a decode at the iteration limit | at most 1,500 | at most 958 | `test-bench-top_latency` |
| the same under rated hard traffic while ugr_ms loads and drains soft jobs | at most 1,500 | at most 843 over 253 hard codewords | `test-bench-top_latency_soft` |
| the fourth of four hard pages landing while ugr_ms drains a soft decode of 10 iterations | at most 1,500 | 1,034 | `test-bench-top_latency_soft_four` |
| soft decode, fixed 10 iterations, default code, 16 soft jobs submitted at once to keep the four soft slots full, tR 2,000 to 3,000 | at least 3.0 Gb/s (at most 4,915 cycles per codeword) | 4,378 cycles per codeword, 3.37 Gb/s | `test-bench-top_soft_throughput` |
| the same at six strobes and tR 10,300, 32 soft jobs | at least 3.0 Gb/s | 4,377 cycles per codeword, 3.37 Gb/s | `regress` (`test-long`) |
| the same in the ugr_ms testbench, back to back | at most 4,915 cycles | 4,278 cycles | `test-bench-tb_ms` |
| sense-port stall cycles, four channels merging strobes at once | 0 | 0 on every port | `test-bench-top_soft_merge` |
| exact rebuild of a target whose own page is beyond the soft decoder, members on all four channels, N = 7 and N = 8, from the first presentation of the last member's completion (which follows its verdict) | at most 1,500 cycles after the last member's verdict | 129 and 129 cycles, data equal to the model's | `test-bench-top_stripe_rebuild_odd`, `test-bench-top_stripe_rebuild_even` |
| four rebuilds landing together under rated hard traffic: sense-port stalls, hard latency, worst rebuild after its last member | 0, at most 1,500, at most 1,500 | 0 on every port, at most 988 cycles (average 712), 181 cycles | `test-bench-top_stripe_rebuild4` |
| four targets held until every slot is ready, then sent in one cycle under rated hard traffic (four rebuilds held in ugr_xor at once): sense-port stalls, hard latency, the k-th rebuild after the release | 0, at most 1,500, at most k x 1,500 (the test's bound, one rebuild in an output slot at a time) | 0 on every port, at most 1,216 cycles (average 728), 538, 874, 1,420 and 1,953 cycles | `test-bench-top_stripe_rebuild4_held` |
| STRIPE_OPEN in the cycle after a binding acceptance, swept over seven cycles | refused exactly in the cycles the chapter Interface gives | refused by the bind alone in one cycle, refused on a ready slot in two, accepted with the request stale in four | `test-bench-top_stripe_open_bind` |
| a target and a member of one opening held at disabled ports while their slot is opened 15 times, then enabled | the sixteenth open refused, both complete stale, the next opening rebuilds its own target | refused, both stale with stripe_error, target rebuilt with the model's data | `test-bench-top_stripe_gen_wrap` |
| rated hard traffic with a quarter of the jobs stripe members and two rebuilds mixed in, the same three figures | 0, at most 1,500, at most 1,500 | 0 on every port, at most 864 cycles (average 747), 179 cycles | `test-bench-top_stripe_rated` |
| parity-assisted soft decode with one and with two failed members of targets whose plain decode fails in the model | SOFT with parity_assist, data equal to the model's | SOFT with parity_assist in both | `test-bench-top_stripe_assist_1`, `test-bench-top_stripe_assist_2` |
| online calibration at P = 3, 2 and 1: 12 soft decodes sampled one at a time, every bin of the 32 rows, CAL_SAMPLES, CAL_RECORD, the apply and the 32 fitted LLR shadow rows, then six soft decodes on the committed rows | equal to the model, apply within 400 cycles | equal to the model in all three, apply 78 cycles, six SOFT completions with the model's data and epoch | `test-bench-top_cal_basic`, `test-bench-top_cal_p2`, `test-bench-top_cal_p1` |
| the same on pages of mostly zeros, then random-data pages on the fitted rows | equal to the model, the later decodes SOFT | equal, SOFT | `test-bench-top_cal_skewed` |
| the same with W = 16, a row halved at every addition after its first | equal to the model | equal | `test-bench-top_cal_aging` |
| a failed sampled decode, a row below CAL_MIN, COMMIT, LLR window, LLR_CFG, CAL_APPLY and CAL_CLEAR writes during an apply, CAL_APPLY during a commit copy, CAL_CLEAR | dropped 1 and no flag, the row skipped, every write refused with PSLVERR, the rows cleared | as required, CAL_CLEAR of one page type in 12 cycles | `test-bench-top_cal_errors` |
| soft decode with calibration enabled at K = 0, fixed 10 iterations, 16 soft jobs, and the share of decodes sampled | at least 3.0 Gb/s (at most 4,915 cycles per codeword) | 4,377 cycles per codeword, 3.37 Gb/s, 8 of 16 decodes sampled | `test-bench-top_cal_throughput` |
| correction limit of late-bucket pages (bucket 4) with the table fitted by the model of ugr_cal from 256 sampled codewords, against the table from the generator's own distributions and the fresh-page table | at least 95 % of the generator's table, above the fresh-page table | raw BER 0.01964 with the fitted table, 0.01964 with the generator's (100 %), 0.01765 with the fresh-page table (commit 7bb3763, 1,917 s on three processes) | `accuracy ACCURACY_ARGS=--calibration` |
| soft load of 149 columns | none set | 157 cycles, at most 165 beside hard reads | `test-bench-sbuf` |
| correction limit of the fixed-point decoder against floating-point sum-product, 2,000 codewords per point, default LLR table (scale 1.25, offset 1) | at least 90 % | 92.0 % (raw BER 0.01704 against 0.01852) | `accuracy` |
| correction limit of the parity-assisted decode with one and with two failed members of the same raw BER as the target, against the plain min-sum limit | above the plain limit | raw BER 0.04710 (one failed) and 0.03757 (two failed) against 0.01704, 2.76 and 2.20 times the plain limit (commit d83c36f, 3,815 s on two jobs) | `accuracy` |
| min-sum failures below the correction limit, 10,000 codewords at each of raw BER 0.01180, 0.01348 and 0.01517 (0.7, 0.8 and 0.9 of 0.01685, the min-sum limit with the earlier magnitude cap of 15) | none set (aim none) | 0, 0 and 0 | `floor` |
| throughput with a commit every 20 us (9,000 cycles), 160 codewords | within 2 % | 0.56 % higher (38,088 cycles against 38,300) | `test-bench-top_commit_rate` |
| the same over 800 codewords, 19 commits | within 2 % | 0.15 % higher (177,199 cycles against 177,459), commit to swap at most 2,708 cycles | `regress` (`test-long`) |
| the 16-bit epoch wrap: 65,538 commits, jobs of epoch 65,535 live across the wrap, EPOCH read whole (valid, number, slot) around it, and the cycles from the metadata write response of each of the last three jobs of epoch 65,535 to DRAIN, RETIRED and the waiting swap | every check passes, DRAIN and RETIRED count a job live up to the cycle after its response and not from the second cycle, the swap shown from the third | pass on commit e022fb6 (9,291,316 cycles, 3,314 s of simulation beside a `.ci/run`), each of the three responses on its planned cycle; also pass on commit 73e831e without the new checks (4,688 s on a loaded machine) | `test-wrap` |
| post-reset initialization | at most 4,096 cycles | 2,982 cycles | `test-bench-top_reset_first_cycle` |
| code compile, longest of the 69 compiles among 75 commits, 6 of which skip the compile (R = 20, 745 circulants) | at most 8,000 cycles | 3,350 cycles | `test-bench-code` |
| commit with no live jobs, from the COMMIT write to busy clear, default code compiled and compile skipped | none set | 2,677 and 132 cycles | `test-bench-regs_code` |
| worst setup slack after synthesis, slow corner, 2,222 ps clock, each unit alone | 0 or more | the 14 units of `make synth UNIT=ugr_top` on commit b344001, whose RTL is that of the present main, under the present constraints: ugr_regs +553 ps (16,210 cells), ugr_verify +569, ugr_ms +609, ugr_xor +615, ugr_seq +630 (174,062 cells), ugr_intake +655, ugr_sbuf +745, ugr_cal +765, ugr_out +844, ugr_llr +874, ugr_bf +941, ugr_code +1,014, ugr_track +1,063 and ugr_reset_sync +1,565 ps | `synth UNIT=ugr_top`, or `synth UNIT=<unit>` (ugr_ms and ugr_bf with `SYNTH_HIERARCHICAL=1 ABC_AREA=1`) |
| worst setup slack of the paths between ugr_verify and ugr_xor, the two units synthesized flat in one netlist, on commit baded31 before the verdict's success bit (not run again) | 0 or more | +436.6 ps (decoder drain through the member check to `slot_q` of ugr_xor), hold +71.9 ps | `synth UNIT=ugr_verify_xor` |
| RAM macros of the whole design | none set | 605, of which 32 hold the stripe accumulators and 36 belong to ugr_cal, in `.ci/run` of commit 0cff92a and in the joined netlist of `make synth UNIT=ugr_top` on commit b344001 | `elab` |
| synthesized netlists of ugr_intake, ugr_regs, ugr_xor, ugr_out, ugr_code, ugr_track, ugr_llr and ugr_cal from unknown values, unit testbench replayed | every compared output equal to the RTL run | ugr_cal on commit e4a46f5 passes over cycles 0 to 19,999 and 1,835,216 to 1,843,758 (the reset window) of tb_cal seed 1, 10 of 10 outputs; ugr_xor on commit baded31 and ugr_regs and ugr_llr on commit 88d1f9c, before their calibration ports, passed over their whole testbench runs (8, 30 and 10 outputs, 60,177, 51,372 and 81,910 cycles); ugr_intake passed in the same way on commit 619cc05 (13 outputs) and ugr_out on commit b4c8f09 (23 outputs); ugr_code and ugr_track were replayed on commit f914837 only. The changed units have not been replayed on the present RTL, except ugr_cal | `gate UNIT=<unit>` |
| ugr_intake placed and routed, on commit fca8906 (whose RTL of the unit is that of the present main), with the present minimum port delays: unrouted nets, router DRC violations, worst setup and hold slack at WC and BC | 0, 0, 0 or more | 0, 0, setup +346 ps (WC) and +852 ps (BC), hold +33.6 ps (WC) and +14.4 ps (BC) | `pnr UNIT=ugr_intake NUM_CORES=3` |
| the same for ugr_track, on commit fca8906 | 0, 0, 0 or more | 0, 0, setup +826 ps (WC) and +997 ps (BC), hold +42.4 ps (WC) and +11.2 ps (BC) | `pnr UNIT=ugr_track NUM_CORES=3` |
| the same for ugr_regs, on commit fca8906 | 0, 0, 0 or more | 0, 0, setup +443 ps (WC) and +773 ps (BC), hold +32.5 ps (WC) and +13.6 ps (BC), 22,852 cells after buffering, 73 min and 7.4 GiB | `pnr UNIT=ugr_regs NUM_CORES=2` |
| the same for ugr_llr, on commit fca8906 | 0, 0, 0 or more | 0, 0, setup +825 ps (WC) and +975 ps (BC), hold +31.7 ps (WC) and +13.2 ps (BC), 60,175 cells after buffering, 81 min and 18.4 GiB | `pnr UNIT=ugr_llr NUM_CORES=3`, resumed with `NUM_CORES=8` for routing |
| the same for ugr_out, on commit 078cabb (whose RTL of the unit is that of the present main) | 0, 0, 0 or more | 0, 0, setup +715 ps (WC) and +935 ps (BC), hold +52.2 ps (WC) and +17.3 ps (BC), 35,316 cells and 28 macros after buffering, 42 min and 16.1 GiB | `pnr UNIT=ugr_out NUM_CORES=6`, resumed with `NUM_CORES=8` for routing |
| the routed ugr_regs, ugr_intake and ugr_track netlists of commit fca8906, replayed as the synthesized ones | every compared output equal to the RTL run | pass: ugr_regs over its whole testbench run (57,056 cycles, 39 of 39 outputs), ugr_intake over its whole run (30,035 cycles, 14 of 14), ugr_track over its whole run (630,468 cycles, 9 of 9) | `gate UNIT=<unit> NETLIST=<routed 6_final.v>` (`GATE_CYCLES=0` for a whole run) |
| the routed ugr_llr netlist of commit fca8906 and ugr_out netlist of commit 078cabb, replayed as the synthesized ones | every compared output equal to the RTL run | pass: ugr_llr over its whole testbench run (81,910 cycles, 12 of 12 outputs), ugr_out over its whole run (40,763 cycles, 23 of 23) | `gate UNIT=<unit> NETLIST=<routed 6_final.v> GATE_CYCLES=0` |
| line and branch coverage of the RTL (Verilator block points), the runs of `make test` | 90 % each, every cover point of the test plan hit | 99.7 % lines (6,314 of 6,330), 99.2 % branches (3,306 of 3,332), 34 of 34 cover points | `coverage` |
| one-line RTL mutants killed by their tests (deliberate test bugs in `dv/mutants/mutants.tsv`) | 30, at most two waived | 49 of 52 killed, in `.ci/run` of commit 0cff92a. M012 and M027 are waived and M028 is listed, all three proved equivalent by eqy | `mutants` |
| cost of one mutant (build and run, wall time on two cores while a regression, synthesis and gate-level replays loaded the other six, `.ci/run` of commit baded31) | none set | 4 to 116 s on a unit bench, 126 to 188 s on the top-level bench, and 455 s for a fault that changes the model header (M025) | `mutants` |
| formal proofs | every proof passes | 16 of 16 (five unbounded proofs, five bounded at depths 9 to 15, six covers), in `.ci/run` of commit 0cff92a | `formal` |

The synthesis figures are without placement or wire parasitics.

## Known issues

Each item is a known issue, a missed or unmeasured target, or a feature not yet built. Release 1.0
and the main branch after it do not meet the release criteria of the specification in full.

- top_stripe_commit fails. A 31-member stripe is pending while firmware commits every 9,000 cycles,
  and one swap comes 11,888 cycles after its request, against the test's bound of 9,000. The jobs
  that held it are plain HARD jobs of channels 1 and 2, live for 20,000 cycles or more because their
  pages queue at the sense ports behind the stripe's members (about 900 cycles a page at the rated
  beat rate), while channel 3 is held and channel 0 waits on the target's tag. The waiting target
  holds no live count, which is the rule the test was written for, and every other commit of the run
  swapped within the bound. The bound of 9,000 cycles is the test's, drawn from the commit rate; the
  specification bounds only the copy (8,000 cycles).
- The firmware events of the stripe tests (reopen, close, abort
  of a waiting target, member aborts at four phases, the duplicate die) take their outcomes from the
  rules of the chapter Interface, section Stripes, because the case generator cannot describe them.
  In top_stripe_rebuild4 the four rebuilds come from four stripes sent at the start and are never
  ready at once. top_stripe_rebuild4_held reaches that case by holding the four targets until every
  slot is ready. On seed 1 the fourth rebuild completes 1,953 cycles after the targets are sent,
  within the test's bound of k x 1,500 cycles for the k-th rebuild to complete, though past the
  1,500 cycles that the specification gives a single rebuild.
- The parity-assisted limits of `make accuracy` reuse up to 256 error patterns of failed members per
  point with random lane shifts, and the prior magnitude is set from the measured error rate of the
  accumulator rather than from a table firmware would use.
- A member whose final decode did not converge but whose word passes the syndrome and CRC checks
  is counted as failed, because the verdict's one success bit requires a converged decode. tb_xor,
  tb_seq and tb_verify check that rule, and no top-level test has such a member, because the case
  generator cannot aim at one.
- Online LLR calibration, tests not yet written at the top level. No top-level test changes the
  strobe step by a commit while a sampled job of the old epoch is live (design review row 20, which
  tb_cal and the model tests check), aborts a sampled job in ugr_ms or its channel during its drain,
  resets the block in mid-sample, meets an addition with a CAL_CLEAR or CAL_APPLY of the same row, or
  runs K above 0. The hard-path throughput and latency runs were not repeated with calibration
  enabled, because hard traffic starts no soft decode. top_cal_throughput checks its flags by their
  rules and by CAL_SAMPLES, because which decodes are sampled depends on timing there.
- The calibration run of `make accuracy` uses bucket 4, because with the retention shift of bucket
  5 the fresh-page table fails every codeword at every raw BER tried, so its limit cannot be found.
  The fit learns only from codewords that the present table decodes, so at raw BERs where none of
  the 256 sampled codewords decodes, the rows are skipped and the fresh table stays in use.
- ugr_cal's region memory maps to 24 macros of 128 x 64 and its histogram to 12 register files of
  32 x 46, 36 macros in all, where the architecture counted about eight at 256 x 256. The wrapper's
  own mapping picks the smaller macros, which take half the area.
- Mutant rows M045 to M047 were added by hand on the calibration lines of ugr_regs and ugr_llr, not
  drawn by `dv/mutants/draw.sh`. The six rows of ugr_cal (M048 to M053) were drawn.
- The eqy equivalence proofs of the refactors (chapter Formal verification) compare commit 3e0a2b2
  with the RTL before the stripe parity recovery. Their units have new ports now, so the proofs no
  longer apply to the present RTL and were not run again.
- top_latency_soft_cluster fails. When the decodes of eight soft-bound jobs at the ugr_bf iteration
  limit land together they hold both decode engines, and hard codewords behind them take up to 2,094
  cycles on seed 1 and 2,428 and 2,331 on seeds 2 and 3. The latency budget covers one engine held
  by a failing decode, and the decodes of that case average 4.15 iterations, outside the
  specification's condition of at most three. Meeting 1,500 cycles there would need a lower
  iteration limit, preemption or a third decode engine.
- The case of top_throughput averages 3.04 iterations in the model, just above the specification's
  condition of at most three. top_throughput_rated runs the same traffic with a case drawn to 2.944
  iterations and checks that average, so it is the run that stands for the rated condition.
- Three drawn mutants are equivalent to the design (M012, M027 and M028), against a limit of two
  waivers. M012 (a forced enable of the tag-table entries) and M027 (a cast of a one-bit operand to
  a narrower width) are waived with their eqy proofs, and M028 (a clamp comparison that gives the
  same value at the boundary) is listed in `dv/mutants/known_survivors.tsv` with the reason. The
  three proofs are run by hand with `dv/mutants/equiv.sh`, not in CI.
- Rows M032 to M035 of the mutant table were added by hand on lines of the min-sum arithmetic, not
  drawn by `dv/mutants/draw.sh`. Of the 39 drawn rows in the table, 36 are killed and three are the
  equivalent mutants above. The four added rows are killed. Row M013, the cast of a one-bit operand
  in ugr_intake that left the table when its line moved, was run again on its line
  (`order_count_q <= order_push_at + (TAG_W + 1)'(order_push);`). It does not build, because the
  narrower cast is a width warning that the test build treats as an error, so by the table's own
  rule it stays out of the table. `dv/mutants/equiv.sh M013` proves it equivalent. Row M002 followed
  its text into the pointer step of the shared `ugr_fifo`, so it now breaks every FIFO of its bench.
- The whole design has no timing figure after buffering. `make synth UNIT=ugr_top` on commit
  dd84add synthesized the fourteen units in 59 minutes with the same cell counts as on commit
  b344001 and joined them (2,095,493 cells, 605 macros), but its timing step was still in
  `repair_design`, at 9.4 GiB, when it was stopped after 92 minutes at the end of the
  time set aside for it. The best figure is a hand timing without that step of the joined netlist of commit
  e1f0ec0, which no make target measures: port paths +755 ps or more, paths between two units
  +880 ps or more, and -2,022 ps on one unbuffered macro write-enable net of ugr_ms that the unit run
  buffers (chapter Timing, section Whole design, results). No joined synthesis of ugr_verify and
  ugr_cal was run.
- Layout misses. ugr_xor and ugr_code have no finished layout, because their detailed routers needed
  more memory than the 24 GiB machine of these runs could give (ugr_xor was ended at 15.4 GiB with
  testbench builds beside it, ugr_code held 24 GiB at 10 % of its first pass). Their best figures
  are after global routing, under the former minimum port delays: ugr_xor on commit 73e831e with
  +9.73 ps of setup slack at the slow corner and no hold violation, and ugr_code on commit f914837
  with +263 ps of setup and +29.6 ps of hold slack. ugr_cal, ugr_seq, ugr_sbuf, ugr_verify, ugr_ms
  and ugr_bf (97,000 to 913,000 cells after synthesis, in ugr_cal mostly the 16 population counts of
  512 lanes) are beyond what such a machine can route and were not tried, and ugr_top has no layout
  (chapter Layout, section Units without a layout).
- No run times the joined design with a propagated clock, so the clock skew between units is not
  checked. For the connections among the five units with layouts, the layouts allow the clock of a
  receiving unit to arrive at least 55.6 ps after that of the sending unit at the fast corner
  (chapter Layout, section Hold budget between units). A connection with a unit that has no layout
  has no known side of that budget.
- Gate level. No top-level test has been run on a netlist. Of the present RTL, the routed netlists
  of ugr_regs, ugr_intake, ugr_track, ugr_llr and ugr_out have been replayed over their whole
  testbench runs, and the synthesized netlist of ugr_cal (e4a46f5) over 20,000 cycles and one reset
  window. The other replays of Measured results are of earlier RTL.
- The findings of the code reads are applied, except the rows that the chapter Design review,
  section Findings of the code read, still lists: the ugr_ms_post frame table is a flop array
  rather than a RAM wrapper, because its read in the pick cycle needs a pipeline stage and a new
  timing run; pairs of constants with one meaning remain in `ugr_pkg`; stage flops of ugr_intake
  and the ugr_sbuf read ports are named `s1_*`; and about 57 % of the RTL comments are short labels
  against roughly three quarters in the house style. Three equivalence proofs of the refactors are
  not closed (chapter Formal verification): the ugr_ms drain proof differs by the new reset of one
  register, one partition of ugr_ms and three of ugr_ms_phase2 were stopped or timed out.
- The write stage of the layer-list RAMs in ugr_code_layers has enables held low by the reset. In
  simulation they are random until the first clock edge, so that edge can write one stray entry,
  which the first compile into the slot rewrites or which lies beyond the layer lists that are read.
  The change has no equivalence proof, and the unit and top-level tests cover it.
- The per-die statistics are 4,096 flops with a write enable per die rather than a RAM, because the
  update pipeline and the APB read each need a read port in the same cycle and reset must clear them
  without a walk.
- The formal proofs of admission order, progress and the admission epoch are bounded (depths 9 to
  15), and the unbounded tag-table proof assumes that a full channel queue takes no push. The
  segment count of the sense buffer has no proof. Under load, two proofs need more than the default
  limit of 480 s per proof, and CI runs them with a longer limit.
- Test limitations. The soft-load cycle count is measured only in the ugr_sbuf testbench.
  top_history, top_history_lru and top_history_evict order the jobs that meet in the history by the
  stimulus, and only top_history_order has meetings whose outcome does not depend on order. The
  tb_sbuf release and read-end monitors and the tb_ms abort placement read internal signals.
  top_bf_pending_flip relies on a case seed that was searched for the pending-flip situation, and a
  pytest check fails if a model change loses it. top_abort_window drives the drop of a READ in the
  issue pipeline only through the timing of its aborts, and no cover point shows that the drop
  path, rather than the earlier grant mask, removed a READ. top_flush_abort places the abort 1 to
  36 cycles after the flush acts, and no test places it in the same cycle.
- Unmeasured figures. The hard-latency figure that every top-level test prints is checked against
  1,500 cycles only in the latency and throughput tests, and it is no target in tests with commits,
  held reads or soft work, where it reaches 16,257 cycles in top_commit_shadow (seed 1 in `.ci/run`
  on commit e895dce, whose RTL and tests are those of f914837). No chapter states and no test
  measures the longest tR at which the hard path keeps full rate (the throughput tests run tR of at
  most 3,000). No chapter states the worst-case hard latency as a function of the iteration limit
  (the ugr_bf chapter gives only the decode time at the limit). No top-level test commits new
  decoder settings CODE_BF or CODE_BF_THRESH under traffic (top_commit_ms_limit commits CODE_MS).
- Behaviour at the ports that the interface chapter states but a user may not expect, each read from
  the RTL and left for a later change. Write responses are matched to writes in address order with
  `axi_bid` unchecked, and a response that arrives after AWVALID rises but before AWREADY counts for
  that write. A cancel or flush marker with `tlast` low discards the beats that follow it up to the
  next `tlast`. A failed read whose end beat is taken after the access cycle of the job's abort does
  not set sense_error, and a sense timeout that falls due after that cycle does not fire. A READ
  waits while its channel presents a cancel with the read id that the READ would carry, so a channel
  controller that never takes a cancel holds back the later READs of that tag on its channel.
- Build scripts. Under `make -n`, the build lines of the benches still run Verilator, because they
  draw on make's job server. The reader of hexadecimal rows in the testbench rejects x and z digits
  only on a four-state simulator, because Verilator reads them as 0.
- `.ci/run` is over the specification's aim of half an hour for the full CI and over the project's
  own aim of 60 minutes on two cores. The run of commit 0cff92a on a clean clone with an empty HOME,
  held to two cores (`taskset -c 0,1`) while one OpenROAD process (`make synth UNIT=ugr_top`) ran on
  other cores throughout, passed (exit status 0) in 4,747 s (79 minutes): lint, the tests (169
  passed and the two known failures), elaboration and coverage in 50 minutes with the proofs beside
  them, and the 52 mutants in 28. The next cut is to build the mutant bases as `make test` builds
  its benches, so that they come from ccache.
