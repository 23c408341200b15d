Layout
======

Units under 40,000 cells are placed and routed one at a time for ASAP7 by
``make pnr UNIT=<unit>``, from the same configuration (``syn/config.mk``) and constraints
(``syn/constraint.sdc``) that ``make synth`` uses. A unit passes when every net is routed, the
detailed router reports no DRC violation, and neither setup nor hold slack is negative at the slow
(WC, SS libraries) or the fast (BC, FF libraries) corner. The five units past 40,000 cells are too
large for a layout on the 24 GiB machine of these runs (see Large units), and ugr_top has no layout.

Method
------

``make pnr`` runs ``syn/flow.sh pnr``, which synthesizes the unit as ``make synth`` does and then
runs the OpenROAD flow scripts through floorplan, placement, clock tree synthesis, global and
detailed routing and the finish step. ``syn/sta.tcl`` then loads the final database with its SPEF
and reports both corners with the clock propagated. The constraints are those of the synthesis
figures in the timing chapter (2,222 ps clock, separate minimum and maximum delays on every input
and output, the input delays counted from the clock arrival at a register of the unit), except
that ``rst_n`` is timed, because the reset net is buffered by then. The script
fails when any of the three conditions above is not met, and also when a timing report or one of
its slack lines is missing.

The floorplan is sized from a core utilization of 40 % at an aspect ratio of 1, with a global
placement density of 0.60. Units whose macros fill most of the core are given a lower utilization
in ``syn/config.mk``: 30 % for ugr_regs and ugr_out and 20 % for ugr_code. Macros are placed by the
flow's macro placer with a halo of 6 um at their sides and 2 um above and below, and of 6 um on
every side in ugr_code (see Macro placement). Flow variables given on the make command line
override these values, and the results below list every one that was set.

Cells are counted after detailed placement and include the tap, tie and buffer cells that the flow
adds. The die area includes a 1 um margin around the core. Utilization is the cell and macro area
over the core area at the last step that finished. A net is counted as routed when it has two or
more pins and a wire.

Results
-------

The runs below were made on an eight-core machine shared with other jobs, so the run times are
long. The load average was 30 to 45 for the first ugr_llr and ugr_intake runs, 7 to 25 for the
first ugr_track run, 9 to 12 for the ugr_out run of commit f914837 and 8 to 14 for the ugr_llr and
ugr_intake runs of that commit. The run time and peak memory are those of the whole ``make pnr``,
synthesis included. The ugr_llr and ugr_intake rows are those of commit f914837, and the ugr_track
row is that of commit 0b4186b (release 1.0), with a load average of 7 to 30.

========== ====== ====== =========== ====== ====== ======== ====== ======== ======= ======= =======
Unit       Cells  Macros Die (um)    Util.  Routed Unrouted Router Setup WC Hold WC Run     Peak
                                            nets   nets     DRC    / BC     / BC    time    memory
                                                            errors (ps)     (ps)
========== ====== ====== =========== ====== ====== ======== ====== ======== ======= ======= =======
ugr_llr    29,539 none   91.8 x 91.8 43 %   29,919 0        0      +770 /   +72 /   110 min 8.6 GiB
                                                                   +979     +30
ugr_intake 26,912 none   98.1 x 98.1 42 %   26,449 0        0      +356 /   +81 /   119 min 9.0 GiB
                                                                   +733     +35
ugr_track  20,784 6      185.7 x     42 %   19,669 0        0      +527 /   +71 /   116 min 10.1 GiB
                         185.7                                     +788     +18
ugr_out    34,094 28     183.4 x     32.0 % 27,227 0        0      +391 /   +84 /   152 min 14.4 GiB
                         183.4                                     +732     +35
ugr_regs   54,418 5      106.6 x     31 %   n/a    0        0      +410 /   +79 /   121 min 6.8 GiB
                         106.6                                     +735     +8
========== ====== ====== =========== ====== ====== ======== ====== ======== ======= ======= =======

Each run is listed below with its make target, the sources it was made from and the RAM tiling
rule of those sources (RAM wrappers in the timing chapter). A unit without macros is the same
under either rule.

========== ========================================== ============ =============== ===============
Unit       Target                                     Commit       RAM tiling      State
========== ========================================== ============ =============== ===============
ugr_llr    ``make pnr UNIT=ugr_llr``                  not recorded no macros       pass
ugr_llr    ``make pnr UNIT=ugr_llr NUM_CORES=3``      f914837      no macros       pass
ugr_intake ``make pnr UNIT=ugr_intake``               ffe68d3      no macros       pass
ugr_intake ``make pnr UNIT=ugr_intake NUM_CORES=3``   f914837      no macros       pass
ugr_track  ``make pnr UNIT=ugr_track NUM_CORES=5``    8dacb1e      present rule    fails hold at BC
ugr_track  ``make pnr UNIT=ugr_track NUM_CORES=4``    3b00cdb      present rule    cut off in
                                                                                   detailed routing
ugr_track  ``make pnr UNIT=ugr_track NUM_CORES=3``    0b4186b      present rule    pass
ugr_regs   ``make pnr UNIT=ugr_regs``                 not recorded same under both stopped in
                                                                   rules           detailed routing
ugr_regs   ``make pnr UNIT=ugr_regs NUM_CORES=5``     8dacb1e      same under both stopped in
                                                                   rules           floorplan
ugr_regs   ``make pnr UNIT=ugr_regs NUM_CORES=3``     3b00cdb      same under both cut off in
                                                                   rules           detailed routing
ugr_regs   ``make pnr UNIT=ugr_regs NUM_CORES=3``     a18e242      same under both pass
                                                                   rules
ugr_out    ``make pnr UNIT=ugr_out``                  3b00cdb      present rule    fails in clock
                                                                                   tree synthesis
ugr_out    ``make pnr UNIT=ugr_out NUM_CORES=3``      0471570      present rule    stopped in
                                                                                   detailed routing
ugr_out    ``make pnr UNIT=ugr_out NUM_CORES=3``      f914837      present rule    pass
ugr_code   ``make pnr UNIT=ugr_code NUM_CORES=3``     f914837      present rule    stopped in
                                                                                   detailed routing
ugr_xor    ``make pnr UNIT=ugr_xor NUM_CORES=2``      3a34b1e      present rule    fails in macro
                                                                                   placement
ugr_xor    ``make pnr UNIT=ugr_xor NUM_CORES=2``      3a34b1e      present rule    stopped in
                                                                                   detailed routing
ugr_xor    ``make pnr UNIT=ugr_xor NUM_CORES=4``      73e831e      present rule    killed in
                                                                                   detailed routing
========== ========================================== ============ =============== ===============

The ugr_regs layout of commit a18e242 is that of the unit before the stripe registers, with the 6 um
halo, 30 % utilization and the present input delays, and it ran beside a continuous-integration run,
a second layout and several syntheses (load average 10 to 25). Its detailed routing took 107 of the
121 minutes and came down to 273 violations after the first pass and then to none. The routed netlist
passes ``make gate UNIT=ugr_regs NETLIST=<routed 6_final.v> GATE_CYCLES=0`` over the whole testbench
run of 48,674 cycles, all 26 outputs compared. The cell count includes the fill and tap cells of the
finish step, and the routed-net count was not read from that run.

ugr_xor holds 32 fakeregfile_128x64 macros for its accumulators. At the default utilization of 40 %
the macro placer found no solution, because the macros with their halos took 24,497 of the 31,477
um2 of the core. At 20 % (253.0 um die) placement, clock tree synthesis and global routing passed,
with a worst setup slack of -0.89 ps at the slow corner and no hold violation after global routing.
The detailed router then held 17.9 GiB at 30 % of its first pass with 2,102 violations, and the run
was stopped there to leave the memory of the machine to a continuous-integration run. Both attempts
were made on commit 3a34b1e.

The third attempt, on commit 73e831e at 30 % utilization (207.1 um die), which ``syn/config.mk`` now
sets, placed the macros and passed placement, clock tree synthesis and global routing with a worst
setup slack of +9.73 ps at the slow corner, no negative total slack and no hold violation. The
detailed router had no violation at 10 % and 20 % of its first pass, and at 15.4 GiB it was ended by
the kernel for want of memory, 24 minutes into routing, because testbench builds ran beside it. The
three attempts are listed as a miss in the README, with the figures of global routing as the best.

ugr_llr and ugr_intake were laid out again on commit f914837 with the present constraints
(section Input delays), side by side with no other layout running. The table gives these runs.
ugr_llr passes ``make pnr UNIT=ugr_llr NUM_CORES=3``. Its synthesis gave 27,018 cells with +1,090 ps
of setup and +72 ps of hold slack at the slow corner. Global placement and global routing took 4 and
10 minutes, and detailed routing 81 of the 110 minutes. The detailed router converged from 9,628
violations after its first pass to 1,298, 956, 12 and none after its fifth, and it alone reached the
peak memory.

ugr_intake passes ``make pnr UNIT=ugr_intake NUM_CORES=3``. Its synthesis gave 26,593 cells with
+648 ps of setup and +78 ps of hold slack at the slow corner. Global placement and global routing
took 5 and 11 minutes, and detailed routing 85 of the 119 minutes. The detailed router converged
from 7,990 violations after its first pass to 1,189, 769, 23, 1 and none after its sixth, and it
alone reached the peak memory. Its net count is that of the detailed router.

The first layouts of both units, with the former constraints, also passed. ugr_llr (commit not
recorded) had +951 ps of setup and +29 ps of hold slack, and ugr_intake (commit ffe68d3) +557 ps and
+35 ps, each the worse of the two corners.

ugr_track passes ``make pnr UNIT=ugr_track NUM_CORES=3`` on commit 0b4186b, with the hold margin of
20 ps and the present constraints. Synthesis gave 14,601 cells with +919 ps of setup and +75 ps of
hold slack at the slow corner. The hold repair after clock tree synthesis inserted 2,217 buffers.
Detailed routing took 96 of the 116 minutes and converged from 4,093 violations after its first pass
to 634, 329, 2 and none after its fifth, and it alone reached the peak memory. The RTL of ugr_track
has changed since that commit by renames, named widths and the reset of the history response fields
(chapter Formal verification), and the layout has not been repeated on it.

The first ugr_track layout (commit 8dacb1e) routed every net with no DRC violation and met setup at
both corners (+824 ps and +975 ps), but missed hold at the fast corner by 0.4 ps. The violating
path runs from the history walk register ``u_hist.walk_set[9]`` through three gates to the chip enable of one
fakeram7_256x256 of the history RAM. The macro's clock arrives 77 ps after that of the register and
the macro has a hold time of 50 ps. The flow repairs hold after clock tree synthesis with a margin
of 0 ps (2,345 hold buffers in this run), and the parasitics of the detailed route then took what
was left. ``syn/config.mk`` therefore sets ``HOLD_SLACK_MARGIN`` to 20 ps, and the third layout
above, the first with that margin to finish, meets hold at both corners. Synthesis gave 14,601 cells with
+919 ps of setup and +75 ps of hold slack at the slow corner. Detailed routing took 80 of the 133
minutes and converged from 3,979 violations after its first pass to 595, 336, 3 and none after its
fifth. The run shared the machine with other synthesis, simulation and model jobs. ugr_regs was
started after it on the same commit and stopped in its floorplan step, and that run is not counted
as an attempt.

ugr_out passes with ``make pnr UNIT=ugr_out NUM_CORES=3`` on commit f914837, the first finished
layout made with the present constraints (section Input delays). Clock tree synthesis found no
hold violation below the margin of 20 ps and added no hold buffer. Global placement and global
routing took 3 and 9 minutes, and detailed routing 125 of the 152 minutes. The detailed router
converged from 8,025 violations after its first pass to 1,179, 838, 119, 7 and none after its
sixth, and it alone reached the peak memory. The run shared the machine with ugr_code, a run of
``.ci/run`` and synthesis and simulation jobs, with memory swapped out while ugr_code was routing.
The unit had 20,718 cells after synthesis and 118,028 after the finish step, fill cells included.

The second ``make pnr UNIT=ugr_track NUM_CORES=4`` (commit 3b00cdb, the hold margin of 20 ps and
the former constraints) and the second ``make pnr UNIT=ugr_regs NUM_CORES=3`` with the 6 um halo and
30 % (commit 3b00cdb, former constraints) ran side by side with the first ugr_out run and other
jobs. Both were stopped in detailed routing before they finished, and their build folders were not
kept. ugr_track had run for about three hours and was in the second pass of the detailed router,
with 1,555 violations to repair. ugr_regs had run for about 1 hour 45 minutes and was in the third
pass, with 291 violations to repair. Neither reached the finish step, so neither has setup, hold or
DRC figures after routing. ugr_regs has had two attempts and is a listed miss with the best figures
of the global routing of its first attempt (Not run). ugr_track passed in its third layout, above.

ugr_code was run once, on commit f914837 with the present constraints, the halo of 6 um on every
side and 20 %, which give the die of the second placement in section Macro placement. The layout has
53,630 cells after detailed placement besides the 81 macros, 21.8 % utilization after clock tree
synthesis, and 2,418 hold buffers from the repair after clock tree synthesis, which had found 708
endpoints below its 20 ps margin. After global routing (14 minutes, 975,980 um of wire, no overflow
left) the flow reports +263 ps of setup slack and +29.6 ps of hold slack, the worst over both
corners. The detailed router started its first pass at 2.4 GiB, and within 30 minutes, at 10 % of
that pass, it held 24 GiB (13 GiB in memory and 11 GiB swapped out) while a second layout and other
jobs ran beside it. The run was stopped there to free memory for the other layout. ugr_out, with a
die of 183 um, peaked at 14.4 GiB in detailed routing, and the ugr_code die has 3.2 times its area,
so the detailed route of ugr_code needs more memory than the 24 GiB of the machine of these runs
even when it runs alone. A second attempt would need a smaller die, which the congestion at 25 %
(Macro placement) rules out, or a machine with more memory, so ugr_code is a listed miss after one
attempt, with the figures of global routing above as its best.

Macro placement
---------------

Every fakeram7 and fakeregfile macro has all of its signal pins on one side edge, on M4. A
fakeregfile_128x64 has 210 of them along its 33.6 um edge, 0.144 um apart. With the former halo of
2 um on every side, the macro placer set the macros of ugr_regs and ugr_out side by side 4 um apart
and turned most of them so that a pin edge faced the back of a neighbour. In ugr_regs three of the
four RETRY banks stood in a row at the bottom edge, two of them with their pins in a 4 um channel.
The halo does not keep cells out, so placement filled those channels and the strip in front of the
third bank with 582 cells, 233 of them tie cells for the write masks and the unused data pins.
Global routing of that placement reports no overflow on any layer. The detailed routing of the
earlier run, stopped in its second pass with 3,402 violations left after the first, is therefore
most likely held up by pin access in the crowded channels rather than by a shortage of tracks.

A halo of 6 um at the sides keeps macros 12 um apart side by side. With it the placer sets the
ugr_regs banks 12 um apart with every pin edge towards an open channel, and places the 28 macros of
ugr_out in the same way on a die of 183.4 x 183.4 um. Cells still gather at the pin edges (about
1,200 within 4 um of the five edges of ugr_regs with either halo), so the wider halo gives the
router more room beside the pins but does not thin out the cells in front of them. The halos take
more of the core, so ugr_regs, ugr_out and ugr_code are given the lower utilizations above. Global
routing of ugr_regs with the 6 um halo (17,774 cells, 106.4 x 106.4 um, 31.5 %) also reports no
overflow, and uses 9.7 % of the routing resources against 12.3 % with the former halo.

These placements were made by running the flow's own targets (``floorplan`` and ``grt``) with
``syn/config.mk`` by hand, up to global routing for ugr_regs and up to macro placement for ugr_out.
They are not make targets of the project, and the detailed router has not been run on either halo.

ugr_code was placed in the same way on commit 3b00cdb before its first layout, through the targets
``floorplan``, ``place``, ``cts`` and ``grt`` with ``NUM_CORES=2``. Its synthesis gives 18,629
cells, among them 60 fakeregfile_128x64 and 21 fakeram7_64x28 macros. With the halo of ugr_regs and
a utilization of 25 %, every pin edge has at least 12 um in front of it and none faces the die
edge. Nine pairs of pin edges face each other across a 12 um channel (seven pairs of fakeram7_64x28
in ``u_shadow`` and two pairs of list banks), and global routing found no overflow there. The 36
layer banks (``u_layers``) stand in six columns of six, 4 um apart from row to row, with every pin
edge towards the logic on their west side. The nets of the five far columns therefore cross the
first column, where the macros block M1 to M4 and only M6 runs horizontally. Global placement
missed its routability target. After the fifth extra iteration of global routing, 1,977 of the
1,988 overflowed gcells lay over that first column, all of them horizontal, and the router needed
22 extra iterations and 46 minutes to clear the overflow.

``syn/config.mk`` therefore gives ugr_code a halo of 6 um on every side, which opens 12 um streets
with M2 and M4 tracks between the rows of banks, and a utilization of 20 % to make room for them.
The placer again sets the layer banks in six columns of six with their pins towards the logic, and
two pairs of list banks still face each other across 12 um. Global routing then needs five extra
iterations and uses 11.5 % of the routing resources against 17.1 %. The first run was stopped in the
buffer repair after global routing, once its congestion report had been written, and the second ran
to the end of the ``grt`` target. The detailed router was run on neither.

================================================== ================ ================
Figure                                             Halo 6 um at the Halo 6 um on
                                                   sides, 25 %      every side, 20 %
================================================== ================ ================
Die (um)                                           292.4 x 292.4    326.7 x 326.7
Utilization after clock tree synthesis             27 %             22 %
Pairs of pin edges 12 um apart                     9                2
Cells (tie cells) within 4 um of a pin edge        1,509 (1,241)    2,177 (1,848)
Weighted routing congestion of global placement    1.031, above     0.988, within
                                                   target           target
Overflowed gcells after the fifth extra iteration  1,988            1
Extra global routing iterations                    22               5
Overflow at the end of global routing              0                0
Routing resources used                             17.1 %           11.5 %
Global routing wirelength (um)                     1,147,528        987,163
Hold buffers after clock tree synthesis            4,175            5,315
Worst setup slack after clock tree synthesis (ps)  +21.8            +184.4
================================================== ================ ================

===== ========== ================= =================
Layer Direction  Used, halo 6 um   Used, halo 6 um
                 at the sides      on every side
===== ========== ================= =================
M2    horizontal 16.9 %            17.8 %
M3    vertical   26.6 %            15.1 %
M4    horizontal 14.7 %            12.1 %
M5    vertical   17.9 %            6.9 %
M6    horizontal 19.4 %            14.4 %
M7    vertical   3.2 %             0.5 %
===== ========== ================= =================

Tap cells are not counted at the pin edges. The tie cells hold the unused data and mask pins of the
macros (6,731 in the unit). The clock tree delay at the macro clock pins reaches 816 ps in the first
run and 892 ps in the second, far more than the minimum input delay of 222 ps, so hold repair pads
the inputs with chains of buffers. The worst setup path of each run starts at an input and runs
through such a chain. After global routing of the second run the worst setup slack at the slow
corner is +15.0 ps, on a path from the input ``bf_code_load_req`` into the read enable of a list
bank, which the repair brought up from -77.2 ps. The parasitics of the detailed route may take that
margin. Both runs counted the input delays from the ideal clock edge, as the former constraints did
(section Input delays), and neither has been repeated with the present constraints.

Input delays
------------

The first ``make pnr UNIT=ugr_out`` (commit 3b00cdb) stopped in clock tree synthesis. Hold repair
found 2,453 endpoints below its 20 ps margin, added 6,890 buffers and then reached the flow's limit
on inserted buffers. Every one of those paths started at an input port. The constraints then
counted the minimum input delay of 222 ps from the ideal clock edge, while the clock reached the
registers 266 to 360 ps and the macros 277 to 373 ps after it at the fast corner, and 398 to 526 ps
at the slow corner. The 1,633 write data pins of the slot RAMs, loaded straight from the
``verify_out_wr`` port, were the worst (-272 ps at the slow corner). No path from a register or a
macro was below 0. Different clock tree options (buffer distance, sink and macro clustering, level
balancing), each tried on the placed database of that run, moved the worst hold slack by less than
10 ps or made it worse.

The logic that drives the inputs sits on the same clock tree, so its clock carries much the same
insertion delay. ``syn/constraint.sdc`` therefore counts both input delays from the clock arrival
at one register of the unit (``-reference_pin``). On the same placed database this leaves no hold
violation at either corner before repair (+86 ps at the slow corner and +22 ps at the fast one),
and the worst setup slack after clock tree synthesis falls from +304 to +242 ps because the input
paths now also start late. Which register is taken moves the input checks by at most the skew of
the unit's tree, about 130 to 150 ps here. The output delays still count from the ideal edge,
which makes their setup check pessimistic by the insertion delay and leaves their hold check to the
minimum input delay of the unit that receives them.

The second ``make pnr UNIT=ugr_out NUM_CORES=3`` (commit 0471570, with the changed constraints)
found no hold and no setup violation after clock tree synthesis. It was stopped in the first pass
of detailed routing, when three detailed routers on the machine had used up its memory, and it does
not count as an attempt. The ugr_out, ugr_code, ugr_llr and ugr_intake runs of commit f914837 and
the ugr_track run of commit 0b4186b use the present constraints. The first ugr_llr and ugr_intake
layouts, the first two ugr_track layouts and both ugr_regs layouts were made with the former
constraints, in which hold repair padded the input
paths instead, as in the first ugr_track layout.

Large units
-----------

ugr_seq, ugr_sbuf, ugr_verify, ugr_ms and ugr_bf are not laid out. Their synthesis figures are those
of the timing chapter (``make synth UNIT=<unit>``, ugr_ms with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``):

========== ======== ======== ========== =======
Unit       Cells    Macros   Area (um2) Commit
========== ======== ======== ========== =======
ugr_sbuf   114,284  42       105,732    f914837
ugr_seq    162,877  none     21,558     f914837
ugr_verify 159,329  none     21,374     f914837
ugr_ms     452,389  303      119,053    f914837
ugr_bf     882,967  72       128,072    e1f0ec0
========== ======== ======== ========== =======

ugr_llr, with 29,539 cells, reached 8.6 GiB in detailed routing and took almost two hours. The
smallest of these units has nearly four times as many cells, so none of them can be routed in the
24 GiB of the machine of these runs. A layout at reduced size or submodule by submodule has not
been set up. ugr_top, which holds all twelve units, has no layout either.

Not run
-------

The following were not run:

- Detailed routing to the end for ugr_code, as described above.
- A layout of ugr_regs with its stripe registers, and a layout of ugr_track on its present RTL.
- The large units above, at reduced size or submodule by submodule.

Reset from unknown values
-------------------------

``make gate UNIT=<unit>`` synthesizes the unit as ``make synth`` does, which is skipped when the
netlist is up to date, runs the netlist in Icarus on the stimulus of the unit's own testbench and
compares its outputs with those of the RTL in the same run. With ``NETLIST=<path>`` it replays that
netlist instead, without synthesis. The RTL run is the testbench of ``make test`` on seed 1, built
in Verilator with a recorder bound into the unit. The recorder writes the value of every port at
each rising clock edge to a vector file in ``build/gate/<unit>``. That run must pass its own checks,
so the recorded outputs are the values that the testbench has already compared with its expected
results. The netlist is then simulated with the platform's RVT cell models and the macro models in
``dv/macros``, in which every flop and every macro word starts unknown. The replay testbench drives
the recorded inputs from the falling clock edge and compares each output with the RTL value just
before the rising edge. An unknown bit in the netlist counts as a mismatch (the comparison uses
``!==``).

The outputs are compared as follows:

- Comparison starts after the first rising edge with ``rst_n`` low.
- An output whose name ends in ``valid`` or ``ready``, and every output that has no valid output of
  the same stem, is compared in every cycle.
- Any other output is compared only in the cycles in which the RTL asserts the valid output of its
  stem (``llr_ms_col`` while ``llr_ms_col_valid``, ``axi_awaddr`` while ``axi_awvalid``).
- The list outputs of ugr_code hold RAM data and are compared two cycles (``CODE_LIST_LATENCY``)
  after their request input is asserted, ``code_bf_dec_list`` per engine.
- ``xor_llr_rd_data`` of ugr_xor is compared two cycles (``XOR_RD_LATENCY``) after
  ``llr_xor_rd_valid``, as its unit testbench does. Its register has no reset, so it is unknown
  in the netlist until the first read.

The replay is made in windows, and the netlist starts every window from unknown values, because it
cannot be brought to the RTL state of a cycle in mid-run. A window therefore starts either at cycle
0 or at a reset that the testbench asserts. The first window starts at cycle 0 and runs
``GATE_CYCLES`` cycles, which defaults to the value in the table below. With ``GATE_CYCLES`` set
to 0 the first window is the whole run, and the stretch from each later reset of the testbench to
the next one, or to the end, is replayed again as a window of its own. With any other value each
reset that the testbench asserts after the end of the previous window starts a window of
``GATE_CYCLES`` cycles.

The recorder and the replay testbench are generated from the netlist's port list by
``dv/gate/gen_gate.py`` into the build folder. The target fails when the netlist, the testbench or
the vector file is missing, when the RTL run fails, when a vector line cannot be read, when reset is
never asserted, when a window runs past ``GATE_TIMEOUT`` (3,600 s), and on any mismatch. Its result
gives the number of outputs compared in at least one cycle of any window and names every output
that was not compared, with the replay speed of each window.

=========== ============ =============== ==========
Unit        Testbench    ``GATE_CYCLES`` RTL run
                                         (cycles)
=========== ============ =============== ==========
ugr_intake  ``intake``   0 (whole run)   30,002
ugr_regs    ``regs``     0 (whole run)   51,372
ugr_out     ``tb_out``   0 (whole run)   40,763
ugr_code    ``code``     20,000          262,743
ugr_track   ``track``    20,000          630,468
ugr_llr     ``sbuf``     0 (whole run)   81,910
ugr_xor     ``tb_xor``   0 (whole run)   60,177
=========== ============ =============== ==========

The whole runs of ugr_code and ugr_track would take about 40 minutes and between 16 and 65 minutes
at the speeds below, so they are replayed in part.

Synthesized netlists
~~~~~~~~~~~~~~~~~~~~

Every netlist below was synthesized from commit f914837, with the present RAM tiling, by
``make synth UNIT=<unit>`` and then replayed by the make target in the table, which reuses that
netlist and takes the ``GATE_CYCLES`` of the table above. The Icarus speed is the number of
replayed cycles over the run time of each window, on the eight-core machine shared with two
layouts and other jobs (a load average of 4 to 13), with one replay at a time.

=========== ===================== =========== =================== ======== ====== =========
Unit        Make target           Netlist     Replayed cycles     Outputs  Result Cycles a
                                                                  compared        second
=========== ===================== =========== =================== ======== ====== =========
ugr_intake  ``make gate``         26,593      0 to 30,001         11 of 11 pass   65
            ``UNIT=ugr_intake``   cells, no
                                  macro
ugr_regs    ``make gate``         13,649      0 to 48,575 and     26 of 26 pass   69 and
            ``UNIT=ugr_regs``     cells, 5    46,917 to 48,575                    53
                                  macros
ugr_out     ``make gate``         20,718      0 to 40,762         23 of 23 pass   55
            ``UNIT=ugr_out``      cells, 28
                                  macros
ugr_code    ``make gate``         18,629      0 to 19,999 and     11 of 11 pass   113 and
            ``UNIT=ugr_code``     cells, 81   255,904 to 262,742                  112
                                  macros
ugr_track   ``make gate``         14,601      0 to 19,999 and     9 of 9   pass   651 and
            ``UNIT=ugr_track``    cells, 6    624,420 to 630,467                  162
                                  macros
ugr_llr     ``make gate``         27,018      0 to 81,940         8 of 8   pass   117
            ``UNIT=ugr_llr``      cells, no
                                  macro
=========== ===================== =========== =================== ======== ====== =========

The cell counts are those of ``make synth`` and include the macros. The macros are 5
fakeregfile_128x64 in ugr_regs, 24 fakeregfile_128x64 and 4 fakeregfile_32x46 in ugr_out, 60
fakeregfile_128x64 and 21 fakeram7_64x28 in ugr_code, and 4 fakeram7_256x256 and 2 fakeregfile_64x64
in ugr_track. The second window of ugr_regs starts at the reset that its testbench asserts during a
commit, that of ugr_code at the reset in the middle of a compile, and that of ugr_track at the
second reset of its testbench. The same six runs also passed on the netlists of commit 8dacb1e, in
which ugr_code had 18,730 cells and the other units the counts above.

On commit b4c8f09, whose RTL is that of main, the netlists of ugr_regs (13,702 cells), ugr_out
(20,461 cells) and ugr_intake (26,600 cells) were replayed over their whole testbench runs in the
same way and passed, with 26 of 26, 23 of 23 and 11 of 11 outputs compared, beside a
continuous-integration run and a regression. The other three units have not been replayed on that
commit.

Every output of the six units was compared. The whole runs of ugr_regs and ugr_llr reach the first
statistics request of ugr_regs (``regs_verify_stat_req``, from cycle 43,478, 161 requests) and the
soft loads of ugr_llr (``llr_regs_table_req`` from cycle 48,793 and ``llr_ms_col`` from cycle
48,802, 13 table reads and 1,937 columns). Neither testbench asserts a reset between its first one
and these requests, so no shorter window can reach them.

The netlists of ugr_intake, ugr_regs and ugr_xor were synthesized again from commit 619cc05, whose
RTL holds the stripe parity recovery, by ``make gate UNIT=<unit>`` and replayed with the
``GATE_CYCLES`` of the table above. The replays ran two at a time beside other jobs, at a load
average of about 18.

=========== ===================== =========== =================== ======== ====== =========
Unit        Make target           Netlist     Replayed cycles     Outputs  Result Cycles a
                                                                  compared        second
=========== ===================== =========== =================== ======== ====== =========
ugr_intake  ``make gate``         30,927      0 to 30,001         13 of 13 pass   70
            ``UNIT=ugr_intake``   cells
ugr_regs    ``make gate``         15,425      0 to 51,368 and     30 of 30 pass   54 and
            ``UNIT=ugr_regs``     cells, 5    49,604 to 51,368                    49
                                  macros
ugr_xor     ``make gate``         28,098      0 to 60,005 and     8 of 8   pass   56 and
            ``UNIT=ugr_xor``      cells, 32   30,003 to 60,005                    79
                                  macros
=========== ===================== =========== =================== ======== ====== =========

The macros of ugr_regs and ugr_xor are fakeregfile_128x64. The second window of ugr_xor starts at
the reset that its testbench applies in the middle of the traffic. Its run compared 578 check
answers, 944 rebuilt pairs and 54 assisted reads. ugr_llr has not been replayed on this commit.

Commit 88d1f9c adds the bind of a slot to the refusal of STRIPE_OPEN. The netlists of ugr_regs and
ugr_xor from the ``make synth`` runs of that commit (chapter Timing), and that of ugr_llr, which
``make gate`` synthesized on the same commit, were replayed by ``make gate UNIT=<unit>`` with the
``GATE_CYCLES`` of the table above. The three replays ran at the same time beside other jobs, at a
load average of 11 to 18.

=========== ===================== =========== =================== ======== ====== =========
Unit        Make target           Netlist     Replayed cycles     Outputs  Result Cycles a
                                                                  compared        second
=========== ===================== =========== =================== ======== ====== =========
ugr_regs    ``make gate``         15,474      0 to 51,371 and     30 of 30 pass   35 and
            ``UNIT=ugr_regs``     cells, 5    49,607 to 51,371                    24
                                  macros
ugr_xor     ``make gate``         28,114      0 to 60,005 and     8 of 8   pass   33 and
            ``UNIT=ugr_xor``      cells, 32   30,003 to 60,005                    39
                                  macros
ugr_llr     ``make gate``         51,214      0 to 81,909         10 of 10 pass   29
            ``UNIT=ugr_llr``      cells, no
                                  macro
=========== ===================== =========== =================== ======== ====== =========

The macros are those of the table above. The ugr_xor run compared the same 578 check answers, 944
rebuilt pairs and 54 assisted reads, the ugr_regs run 22 stripe opens and the ugr_llr run 1,043
accumulator reads and 1,937 soft columns. The one window of ugr_llr took 2,797 s of the 3,600 s
that ``GATE_TIMEOUT`` allows, so a slower machine needs a larger ``GATE_TIMEOUT``.

Commit 32a3257 adds the input ``seq_xor_unconverged`` to ugr_xor, and tb_xor drives it. The
netlist of ``make gate UNIT=ugr_xor`` on commit baded31 (28,191 cells, 32 macros) passed with 8 of 8
outputs compared over cycles 0 to 60,176 and the windows 171 to 30,173 and 30,174 to 60,176, at 116,
81 and 136 cycles a second.

Routed netlists
~~~~~~~~~~~~~~~

A routed netlist (the routed ``6_final.v`` of ``make pnr``) is replayed with
``make gate UNIT=<unit> NETLIST=<path> GATE_CYCLES=<value in the table>``.

=========== ============= =============== ==================== ======== ====== =========
Unit        Layout        ``GATE_CYCLES`` Replayed cycles      Outputs  Result Cycles a
                                                               compared        second
=========== ============= =============== ==================== ======== ====== =========
ugr_track   ``make pnr``  100,000         0 to 99,999 and      9 of 9   pass   90 and
            at 8dacb1e,                   624,420 to 630,467                   82
            18,174 cells,
            6 macros
ugr_track   the same      60,000          0 to 59,999 and      9 of 9   pass   105 and
                                          624,420 to 630,467                   91
ugr_track   ``make pnr``  100,000         0 to 99,999 and      9 of 9   pass   96 and
            at 0b4186b,                   624,420 to 630,467                   74
            6 macros
ugr_intake  ``make pnr``  3,000           0 to 2,999           11 of 11 pass   not
            at ffe68d3,                                                        recorded
            no macro
ugr_out     ``make pnr``  0 (whole run)   0 to 40,762          23 of 23 pass   50
            at f914837,
            24,940 cells,
            28 macros
ugr_out     the same      10,000          0 to 9,999           23 of 23 pass   57
ugr_llr     ``make pnr``  0 (whole run)   0 to 81,940          8 of 8   pass   100
            at f914837,
            28,673 cells,
            no macro
ugr_intake  ``make pnr``  0 (whole run)   0 to 30,001          11 of 11 pass   60
            at f914837,
            26,179 cells,
            no macro
=========== ============= =============== ==================== ======== ====== =========

The first routed ugr_track netlist is that of ``make pnr UNIT=ugr_track NUM_CORES=5``, which
finished routing with no unrouted net and no router DRC violation but failed hold at the fast corner
(Results), and the second that of the passing layout of commit 0b4186b, replayed from the same
commit. Its cell count is that of the netlist, macros included, whose buffers and resized
cells come from the layout and which holds no fill or tap cell. The first routed ugr_intake
netlist is that of its layout on commit ffe68d3, made with the former constraints. The routed
ugr_out, ugr_llr and ugr_intake netlists of commit f914837 are those of the passing layouts under
Results, and their cell counts are counted in the same way. The ugr_out runs were replayed side by
side on the same machine as a run of ``.ci/run``, and the ugr_llr and ugr_intake runs side by side
with each other. ugr_regs and ugr_code have no routed netlist.
