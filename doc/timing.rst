Timing
======

The design is synthesized for ASAP7 and timed at the slow corner against one clock of 2,222 ps (450
MHz), unit by unit and as a whole (ugr_top). Every figure in this chapter names the commit of the
RTL it was taken on, or says that it was taken on earlier RTL. Every unit in Results was
synthesized on commit f914837 except ugr_bf, whose row is from commit e1f0ec0 (see Not run). Every
unit synthesized on commit f914837 meets 450 MHz, and ugr_bf met it on commit e1f0ec0. The smallest
margin is that of ugr_ms, on a register path from the issue window into phase 1, followed by those
of ugr_intake and ugr_seq. The whole design has been joined from the unit netlists of commit
e1f0ec0 and timed without buffering, but its timing after buffering did not finish (see Not run).

Method
------

``make synth UNIT=<unit>`` runs the OpenROAD flow scripts through synthesis with the configuration
and constraints in ``syn/`` and then ``syn/sta.tcl``. Synthesis reads the file list ``rtl/<unit>.f``
where one exists and ``rtl/ugr_top.f`` otherwise, elaborates with slang, maps to the RVT cells of
the slow corner (WC, SS libraries) with the flow's ABC speed script and leaves every array over
4,096 bits to the fakeram7 and fakeregfile macros that the RAM wrappers name. ``SYN_F`` names
another file list, and flow variables such as ``SYNTH_HIERARCHICAL`` and ``ABC_AREA`` pass through
to the flow. A second ``make synth`` of an unchanged unit takes its figures from the last timing
report and does not time the unit again.

The constraints are the same for every unit and for ugr_top:

================================  ===============================================================
Constraint                        Value
================================  ===============================================================
clock ``clk``                     2,222 ps, ideal before placement
input delay, every input          555.5 ps maximum (a quarter period) and 44.4 ps minimum (0.02
                                  of the period), both from the clock arrival at one register of
                                  the unit
output delay, every output        555.5 ps maximum from the clock edge, and -44.4 ps minimum
                                  from the clock arrival at the same register
``rst_n``                         false path before placement, because the reset is not buffered
``sync_rst_n`` in ugr_top         false path before placement, for the same reason (it is the
                                  reset synchronizer output that resets every unit)
================================  ===============================================================

Each unit may therefore take three quarters of the period from a register to an output or from an
input to a register, and half the period from an input to an output. The inputs are driven by flops
on the same clock tree, so both input delays count from the clock arrival at a register of the unit
(``-reference_pin``), and after clock tree synthesis that arrival carries the insertion delay. The
minimum output delay counts from the same pin, so every output must hold its old value until 44.4
ps after that arrival, which is the minimum delay that the receiving unit assumes at its inputs.
The two minimum delays make up the hold budget between units (chapter Layout, section Hold budget
between units). Before placement the clock is ideal and the arrival is the clock edge. In ugr_top
the paths between units are timed as they are, and only the ports of ugr_top carry these delays.

Before the figure is taken, ``syn/sta.tcl`` runs ``repair_design -pre_placement``, which buffers
nets with high fanout and resizes their drivers. This is needed because Yosys leaves nets into macro
pins unbuffered. Without it, on earlier RTL, one adder output drove 108 write address pins of
fakeregfile macros in ugr_out and another drove 128 in ugr_code, nets that placement would buffer in
any case. The figures include pin loads but no wire parasitics, and the clock is ideal. Paths are
reported in four groups: input to register, register to register, register to output and input to
output.

RAM wrappers
~~~~~~~~~~~~

Every RAM is an instance of ``ugr_ram_sp`` (one port) or ``ugr_ram_1r1w`` (one read and one write
port). An array of 4,096 bits or fewer is built from flops. A larger one is tiled from one kind of
macro, a fakeram7 for ``ugr_ram_sp`` and a fakeregfile for ``ugr_ram_1r1w``, in columns of the macro
width and banks of the macro depth. The upper address bits select the bank and are registered with
the read, so the output multiplexer follows the macro by one cycle. The fakeregfile write mask is
tied high.

The kind is picked at elaboration by the function ``pick_macro`` of ``ugr_ram_pkg``, which both
wrappers call with their own macro table (``SP_MACROS`` or ``RF_MACROS``). Each table gives the
depth, width and liberty area of every macro, the area in thousandths of a square micron:

1. The area of a tiling is its number of macros times the area of one macro.
2. A kind is a candidate when the area of its tiling is at most 5 % above the least tiling area
   (``AREA_MARGIN_PERCENT``).
3. Of the candidates, the kind with the fewest macros is taken, then the one with less area, then
   the lowest index in the table.

Fewer and larger macros are preferred because every macro adds a halo and a pin edge that the placer
and router must work around, while the platform's macros differ little in area per bit. Under the
former rule (least area, then fewest macros) a 256 x 256 array took eight fakeram7_128x64 in place
of one fakeram7_256x256, for 3 thousandths of a square micron less. Three arrays are tiled
differently under the present rule, and no fakeregfile tiling has changed:

========= ============ ===== ===== ========================= ========================= =========
Unit      RAM          Width Depth Least area                Present rule              Area
========= ============ ===== ===== ========================= ========================= =========
ugr_sbuf  bank (x32)   256   256   8 fakeram7_128x64         1 fakeram7_256x256        +0.0001 %
ugr_track history      256   1024  32 fakeram7_128x64        4 fakeram7_256x256        +0.0001 %
ugr_code  shadow       180   149   27 fakeram7_64x21         21 fakeram7_64x28         +3.7 %
========= ============ ===== ===== ========================= ========================= =========

The macro counts of each unit are below. Those of the former rule are the ``make synth`` counts on
commit e1f0ec0. Those of the present rule were counted with ``make elab``, which elaborates ugr_top
with Yosys and its slang frontend, keeps every macro as a black box and reports each macro cell with
``stat``. On the former rule that count agreed with ``make synth`` for every unit and for ugr_top
(Whole design, results). Units without a macro are left out.

=========== ======================================= =======================================
Unit        Least area                              Present rule
=========== ======================================= =======================================
ugr_regs    5 fakeregfile_128x64                    5 fakeregfile_128x64
ugr_track   34: 32 fakeram7_128x64,                 6: 4 fakeram7_256x256,
            2 fakeregfile_64x64                     2 fakeregfile_64x64
ugr_ms      315: 160 fakeregfile_128x64,            315, unchanged
            90 fakeregfile_32x46,
            65 fakeregfile_64x64
ugr_sbuf    266: 256 fakeram7_128x64,               42: 32 fakeram7_256x256,
            1 fakeregfile_128x64,                   1 fakeregfile_128x64,
            9 fakeregfile_64x64                     9 fakeregfile_64x64
ugr_code    87: 60 fakeregfile_128x64,              81: 60 fakeregfile_128x64,
            27 fakeram7_64x21                       21 fakeram7_64x28
ugr_bf      72: 40 fakeregfile_128x64,              72, unchanged
            32 fakeram7_128x64
ugr_out     28: 24 fakeregfile_128x64,              28, unchanged
            4 fakeregfile_32x46
ugr_top     807                                     549
=========== ======================================= =======================================

The liberty area of all macros of ugr_top, from these counts and the areas in the macro
liberty files, rises from 216,579 to 216,635 um2 (+0.03 %).

Both columns were counted on the RTL before the min-sum magnitude cap, which narrows the check
memory of ugr_ms from 4,096 to 3,584 bits per word and maps it to 78 fakeregfile_32x46 instead of
90 (chapter ugr_ms, section Timing). ``make elab`` on commit 8dacb1e, which has the cap, counts 537
macros in ugr_top (290 fakeregfile_128x64, 82 fakeregfile_32x46, 76 fakeregfile_64x64, 36
fakeram7_256x256, 32 fakeram7_128x64 and 21 fakeram7_64x28), so ugr_ms holds 303.
``make elab`` on commits 3b00cdb and f914837 counts the same 537. Counted by unit from the instance
names of the netlist of f914837, they agree kind by kind with the ``make synth`` runs of that commit
in Results (ugr_ms holds 303), and ugr_bf holds the 72 macros of its row of commit e1f0ec0.

Whole design
~~~~~~~~~~~~

``make synth UNIT=ugr_top`` (``syn/top.sh``) builds the design from the bottom up, because one Yosys
run over the whole design does not fit in 24 GiB. On earlier RTL, a hierarchical run with the area
script (``make synth UNIT=ugr_top SYNTH_HIERARCHICAL=1 ABC_AREA=1``) was stopped by the
out-of-memory killer after 75 minutes, while ABC mapped the first decode engine of ugr_bf. The
script works in three steps:

1. Every unit that ugr_top instantiates is synthesized and timed by ``syn/flow.sh``, one after the
   other, in the folder that ``make synth UNIT=<unit>`` uses. A unit that is up to date is not run
   again. ugr_ms is synthesized with ``SYNTH_HIERARCHICAL=1 ABC_AREA=1`` and every other unit flat.
2. ugr_top is synthesized with every unit as a black box (``SYNTH_BLACKBOXES``), which leaves the
   glue logic between the units.
3. The glue netlist and the twelve unit netlists are joined through ``SYNTH_NETLIST_FILES`` into
   one ``1_synth.odb``, which ``syn/sta.tcl`` times exactly as it times a unit.

The flow keeps the first of two modules with the same name and drops the other without a warning,
so the script stops if a module name occurs in more than one netlist. Slang writes the parameters
of every black box onto its instance, and the Verilog reader of OpenROAD does not accept parameter
values, so the script removes them from the glue netlist. No instance in ugr_top overrides a
parameter, and the unit netlists have none.

Logic is not optimized across a unit boundary. As a check of the method, ugr_track of commit
9428f6c was joined by hand in the same way from its two submodules and gave 16,792 cells and
+886 ps, against 16,789 cells and +924 ps for the flat synthesis of the unit.

Results
-------

Cells are counted after mapping and before buffering. Area is the cell and macro area that Yosys
reports from the liberty files, also before buffering. The LEF footprint that ``syn/sta.tcl`` prints
is the same for standard cells and larger for macros (107,096 against 105,732 um2 in ugr_sbuf on
commit 8dacb1e).
Setup and hold slack are the worst at the slow corner, after the buffering step of ``syn/sta.tcl``.
The run time is that of the whole make target and peak memory is the largest resident size of one
process (Yosys, ABC or OpenROAD), both as GNU time reports them.

The stripe parity recovery added ugr_xor and changed ugr_regs, ugr_intake, ugr_seq, ugr_llr, ugr_bf,
ugr_ms and ugr_verify, and ugr_out carries the two new completion flags. Each of these units was
synthesized again on its RTL of commit bbb744e, beside other jobs at a load average of 10 to 20.
Commit 88d1f9c adds the bind of a slot to the refusal of STRIPE_OPEN, which changes ugr_regs and
ugr_xor and the slot status that ugr_intake and ugr_seq take. These four units were synthesized on
that commit, beside other jobs at a load average of 4 to 18. Neither ugr_intake nor ugr_seq reads
the new field. ugr_intake gives exactly its figures of commit bbb744e, and so does ugr_llr, whose
netlist ``make gate`` made on the same commit. ugr_seq maps to 183 more cells, and its worst path,
from ``intake_abort_vec`` to ``seq_sbuf_read_valid``, has +545 ps against +623 ps on commit
bbb744e.

Commit 32a3257 gives ugr_xor the flags of non-converged drains from ugr_seq (``seq_xor_unconverged``),
so ugr_xor and ugr_seq were synthesized again on commit baded31, whose RTL of both is that of the
present main. ugr_xor has 28,191 cells and +676 ps, its worst path now from ``verify_xor_pair`` into
the stage-1 registers of the accumulation (``acc_slot_s1``). ugr_seq has 169,835 cells and +634 ps,
from ``intake_abort_vec`` to the cancel flags of ``u_ctx``. The spread of these two against their
figures of commit 88d1f9c (+629 and +545 ps) is that of the synthesis runs, since the change adds
one gate to a count of ugr_xor and a port to ugr_seq.

Every unit meets 450 MHz. The smallest margin is now that of ugr_regs, whose worst path runs from
``apb_pwdata`` through the refusal check of STRIPE_OPEN to ``regs_xor_open_valid`` (+499 ps). The
same check ends at ``regs_xor_close`` with +505 ps. ugr_llr nearly doubles because two stages of
256 LLRs wait for the accumulator read. The path from the input multiplexer of ugr_verify into the
member check of ugr_xor is timed as one path in section Paths between units, with +436.6 ps, on
commit baded31.

============== ========================= ======= ======================= ====== =====
Unit           make target               Cells   Macros                  Setup  Hold
                                                                         slack  slack
                                                                         (ps)   (ps)
============== ========================= ======= ======================= ====== =====
ugr_xor        ``synth UNIT=ugr_xor``    28,191  32 fakeregfile_128x64   +676   +75
ugr_regs       ``synth UNIT=ugr_regs``   15,474  5 fakeregfile_128x64    +499   +70
ugr_intake     ``synth UNIT=ugr_intake`` 30,927  none                    +649   +76
ugr_seq        ``synth UNIT=ugr_seq``    169,835 none                    +634   +74
ugr_llr        ``synth UNIT=ugr_llr``    51,214  none                    +877   +77
ugr_verify     ``synth UNIT=ugr_verify`` 160,088 none                    +658   +72
ugr_ms         ``synth UNIT=ugr_ms``,    452,936 303 as before           +619   +76
               hierarchical, area
ugr_bf         ``synth UNIT=ugr_bf``,    913,178 40 fakeregfile_128x64,  +941   +76
               hierarchical, area                32 fakeram7_128x64
ugr_out        ``synth UNIT=ugr_out``    20,528  24 fakeregfile_128x64,  +888   +76
                                                 4 fakeregfile_32x46
============== ========================= ======= ======================= ====== =====

The table below gives the runs of commit b4c8f09, before the stripe parity recovery.

The RTL changed after release 1.0 (chapter Release notes), and every unit except ugr_reset_sync
was synthesized again on commit b4c8f09, whose RTL is that of main. The runs were made two at a
time, held to one or two cores, beside a continuous-integration run and a regression on the other
cores (a load average of about 10). ugr_ms and ugr_bf were run with ``SYNTH_HIERARCHICAL=1
ABC_AREA=1``, as ``syn/top.sh`` runs them, and ugr_bf with ``NUM_CORES=2`` under ``nice -n 5``. Every unit meets 450 MHz, and the smallest margin is now that of
ugr_seq, whose worst path runs from its abort-vector input, which ugr_intake now drives from the
channel command of the same cycle, to the cancel registers of a read port.

============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======
Unit           make target               Commit  Cells   Macros                  Area    Setup  Hold  Run   Peak
                                                                                 (um2)   slack  slack time  memory
                                                                                         (ps)   (ps)  (min) (GiB)
============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======
ugr_regs       ``synth UNIT=ugr_regs``   b4c8f09 13,702  5 fakeregfile_128x64    3,285   +798   +75   1.5   0.3
ugr_intake     ``synth UNIT=ugr_intake`` b4c8f09 26,600  none                    3,689   +652   +78   2.1   0.4
ugr_seq        ``synth UNIT=ugr_seq``    b4c8f09 162,043 none                    21,459  +600   +74   15    0.8
ugr_track      ``synth UNIT=ugr_track``  b4c8f09 14,466  4 fakeram7_256x256,     13,487  +1,063 +75   1.4   0.3
                                                         2 fakeregfile_64x64
ugr_ms         ``synth UNIT=ugr_ms``     b4c8f09 452,474 160 fakeregfile_128x64, 121,757 +653   +76   21    3.0
               ``SYNTH_HIERARCHICAL=1``                  78 fakeregfile_32x46,
               ``ABC_AREA=1``                            65 fakeregfile_64x64
ugr_sbuf       ``synth UNIT=ugr_sbuf``   b4c8f09 114,169 32 fakeram7_256x256,    107,071 +747   +58   8.0   0.7
                                                         1 fakeregfile_128x64,
                                                         9 fakeregfile_64x64
ugr_llr        ``synth UNIT=ugr_llr``    b4c8f09 27,018  none                    3,226   +1,090 +72   1.8   0.4
ugr_code       ``synth UNIT=ugr_code``   b4c8f09 19,287  60 fakeregfile_128x64,  21,170  +1,014 +75   1.9   0.4
                                                         21 fakeram7_64x28
ugr_verify     ``synth UNIT=ugr_verify`` b4c8f09 155,823 none                    20,931  +672   +72   13    0.9
ugr_out        ``synth UNIT=ugr_out``    b4c8f09 20,461  24 fakeregfile_128x64,  9,852   +859   +76   1.7   0.4
                                                         4 fakeregfile_32x46
ugr_bf         ``synth UNIT=ugr_bf``     b4c8f09 913,144 40 fakeregfile_128x64,  129,254 +941   +76   59    4.4
               ``SYNTH_HIERARCHICAL=1``                  32 fakeram7_128x64
               ``ABC_AREA=1``
============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======

The table below, and the sections after it, give the runs of release 1.0.

The runs on commit f914837 were made one at a time under ``nice -n 10``, with the default
``NUM_CORES`` and no address-space limit, on an eight-core machine shared with two layouts, a
continuous-integration run and model jobs (a load average of 4 to 15). ugr_ms was run with
``SYNTH_HIERARCHICAL=1 ABC_AREA=1``, as ``syn/top.sh`` runs it. The ugr_bf row is the flat
synthesis of commit e1f0ec0, made under a load average of 15 to 50, and its hold slack was not
kept.

============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======
Unit           make target               Commit  Cells   Macros                  Area    Setup  Hold  Run   Peak
                                                                                 (um2)   slack  slack time  memory
                                                                                         (ps)   (ps)  (min) (GiB)
============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======
ugr_reset_sync ``synth``                 f914837 5       none                    1       +1,565 +72   0.5   0.3
               ``UNIT=ugr_reset_sync``
ugr_regs       ``synth UNIT=ugr_regs``   f914837 13,649  5 fakeregfile_128x64    3,243   +764   +70   1.4   0.4
ugr_intake     ``synth UNIT=ugr_intake`` f914837 26,593  none                    3,697   +648   +78   2.5   0.4
ugr_seq        ``synth UNIT=ugr_seq``    f914837 162,877 none                    21,558  +666   +74   16    1.1
ugr_track      ``synth UNIT=ugr_track``  f914837 14,601  4 fakeram7_256x256,     13,320  +919   +75   1.4   0.4
                                                         2 fakeregfile_64x64
ugr_ms         ``synth UNIT=ugr_ms``     f914837 452,389 160 fakeregfile_128x64, 119,053 +592   +76   25    3.1
               ``SYNTH_HIERARCHICAL=1``                  78 fakeregfile_32x46,
               ``ABC_AREA=1``                            65 fakeregfile_64x64
ugr_sbuf       ``synth UNIT=ugr_sbuf``   f914837 114,284 32 fakeram7_256x256,    105,732 +762   +54   7.0   0.9
                                                         1 fakeregfile_128x64,
                                                         9 fakeregfile_64x64
ugr_llr        ``synth UNIT=ugr_llr``    f914837 27,018  none                    3,225   +1,090 +72   1.5   0.4
ugr_code       ``synth UNIT=ugr_code``   f914837 18,629  60 fakeregfile_128x64,  20,479  +977   +75   1.7   0.4
                                                         21 fakeram7_64x28
ugr_bf         ``synth UNIT=ugr_bf``     e1f0ec0 882,967 40 fakeregfile_128x64,  128,072 +967   n/a   83    4.1
                                                         32 fakeram7_128x64
ugr_verify     ``synth UNIT=ugr_verify`` f914837 159,329 none                    21,374  +693   +72   11    1.1
ugr_out        ``synth UNIT=ugr_out``    f914837 20,718  24 fakeregfile_128x64,  9,653   +801   +76   1.4   0.4
                                                         4 fakeregfile_32x46
============== ========================= ======= ======= ======================= ======= ====== ===== ===== ======

Commit f914837 has the RTL of commit 3b00cdb, and its constraints count the input delays from the
clock arrival at a register of the unit instead of the clock edge. Before placement the clock is
ideal, so that arrival is the edge, and every unit synthesized on both commits gave exactly the
cells, macros, area, setup and hold slack of its row on commit 3b00cdb, with the same worst path in
each group (Worst paths). The run times are about 15 to 50 % shorter than on commit 3b00cdb (ugr_ms
25 against 36 minutes), because the runs were made one at a time on a less loaded machine. Peak
memory is the same to within 0.1 GiB.

On commit 3b00cdb, ugr_reset_sync, ugr_regs, ugr_intake, ugr_seq, ugr_track, ugr_ms, ugr_sbuf,
ugr_llr and ugr_out gave exactly the cells, macros and setup slack of their former rows, each taken
on commit 8dacb1e or e1f0ec0. The explicit enables of the flops changed two units. ugr_code has
18,629 cells and +977 ps, against 18,730 cells and +996 ps on commit 6592627, and ugr_verify has
159,329 cells, 21,374 um2 and +693 ps, against 164,524 cells, 21,986 um2 and +656 ps on commit
8dacb1e. An older row of ugr_out gave the LEF footprint (9,869 um2) as its area, which
``syn/sta.tcl`` also prints for this netlist. ugr_ms has 12 fewer fakeregfile_32x46 than on commit
e1f0ec0, because the magnitude cap narrowed its check memory, and its worst path is still the one
from the issue window into phase 1.

The runs below synthesize a unit in another way or one module of it alone, under the same
constraints, which give every port of the module a quarter of the period. Only ugr_ms_phase2 has
been run on commit f914837 (hold slack +84 ps, 1.0 GiB), where its worst path runs from ``q_head``
to the posterior write data register, and ``q_head`` to ``phase2_q_pop`` follows with +575 ps. It
gave the cells and slacks of commits 8dacb1e and 3b00cdb, in 15 minutes against 23 on commit
3b00cdb. The ugr_ms_phase1 row was taken with the magnitude cap, after commit efe85ce and before
8dacb1e. The others were taken on RTL older than commit e1f0ec0, and their run times on a machine
with less load.

============= ============================ ======= ======= ===================== ====== =====
Module        make target                  Commit  Cells   Macros                Setup  Run
                                                                                 slack  time
                                                                                 (ps)   (min)
============= ============================ ======= ======= ===================== ====== =====
ugr_bf        ``synth UNIT=ugr_bf``        before  910,358 32 fakeram7_128x64,   +941   24
              ``SYNTH_HIERARCHICAL=1``     e1f0ec0         40 fakeregfile_128x64
              ``ABC_AREA=1``
ugr_bf_load   ``synth UNIT=ugr_bf_load``   before  196,482 none                  +800   6
              ``SYN_F=rtl/ugr_bf.f``       e1f0ec0
ugr_bf_dec    ``synth UNIT=ugr_bf_dec``    before  323,271 none                  +1,232 13
              ``SYN_F=rtl/ugr_bf.f``       e1f0ec0
ugr_ms_phase1 ``synth UNIT=ugr_ms_phase1`` after   236,210 not listed            +528   n/a
              ``SYN_F=rtl/ugr_ms.f``       efe85ce
ugr_ms_phase2 ``synth UNIT=ugr_ms_phase2`` f914837 118,891 none                  +501   15
              ``SYN_F=rtl/ugr_ms.f``
ugr_ms_phase2 ``synth UNIT=ugr_ms_phase2`` b4c8f09 118,891 none                  +501   13
              ``SYN_F=rtl/ugr_ms.f``
ugr_ms_issue  ``synth UNIT=ugr_ms_issue``  before  7,292   none                  +547   n/a
              ``SYN_F=rtl/ugr_ms.f``       e1f0ec0
============= ============================ ======= ======= ===================== ====== =====

Whole design, results
~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=ugr_top`` on commit e1f0ec0 joined the twelve unit netlists of that commit and
the glue into one netlist. It holds 1,977,873 cells and 807 macros (320 fakeram7_128x64, 27
fakeram7_64x21, 290 fakeregfile_128x64, 76 fakeregfile_64x64 and 94 fakeregfile_32x46), with a
footprint of 468,137 um2 before buffering. These counts are the sums of the unit runs, so no cell
was lost in the join. That netlist predates the present tiling rule and the magnitude cap, which
lower the macro count of commit f914837 (RAM wrappers above), and it has not been built again.

The joined netlist of commit e1f0ec0 was timed by hand with ``syn/sta.tcl`` with its
``repair_design`` step left out, in 2.6 minutes at 9.3 GiB. That run is not a make target, and its
figures are not the specification's figure, which needs the buffering step:

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +755       ``apb_pwdata`` through the refusal check of ugr_regs to ``apb_pready``
in to reg       +853       ``sense_tid`` through the read-table lookup of ugr_sbuf to a line slot
reg to out      +993       ``addr_q`` of ugr_regs through the read multiplexer to ``apb_prdata``
reg to reg      -2,022     ``valid_q`` of the ugr_ms phase 1 through an unbuffered net of fanout
                           90 to the write enables of its row RAMs (a slew of 4.7 ns)
==============  =========  ===================================================================

The negative register path is the unbuffered macro-pin net that the Method section describes. In the
ugr_ms unit run ``repair_design`` buffers it, and the unit meets 450 MHz (Results). The hand run of
the joined netlist gives +48 ps of hold slack. In the same hand run, the worst register-to-register
path from each unit to each other unit was reported separately. Every such path has +880 ps or more,
and the smallest is from the fetch index of the ugr_ms issue window to the read address of the
layer-list RAMs in ugr_code, which is again a macro-pin net without buffers.

One success bit in the verdict, the STRIPE_OPEN refusal by a held request and the online
calibration changed ugr_regs, ugr_intake, ugr_seq, ugr_verify, ugr_xor, ugr_llr, ugr_bf, ugr_ms and
ugr_out, and added ugr_cal. The units below were synthesized again with ``make synth UNIT=<unit>``
beside other jobs, ugr_cal and ugr_llr on commit e4a46f5 and the others on commit 0dcdf0e, whose
RTL of those units is the same. ugr_bf and ugr_ms, whose drains now carry the converged bit, and
ugr_out, whose completion record is one bit wider, were not synthesized again.

==========  =========  =======  =======
Unit        Cells      Setup    Hold
==========  =========  =======  =======
ugr_regs    16,210     +553 ps  +70 ps
ugr_intake  30,424     +655 ps  +76 ps
ugr_seq     169,886    +586 ps  +74 ps
ugr_verify  160,703    +569 ps  +72 ps
ugr_xor     28,155     +615 ps  +77 ps
ugr_llr     55,847     +874 ps  +77 ps
ugr_cal     97,048     +765 ps  +75 ps
==========  =========  =======  =======

Synthesis of ugr_llr first stopped at the flow's memory limit, because its soft-path stages were an
unpacked array that Yosys collected into a memory of 4,136 bits once the d word for ugr_cal joined
them. They are now a packed array of flops. Most of the cells of ugr_cal are its 16 population
counts of 512 lanes, in three register stages.

Worst paths
-----------

The tables give the worst setup path of each group at the slow corner. Register names are those of
the RTL. Each table names the run it comes from.

ugr_intake
~~~~~~~~~~

``make synth UNIT=ugr_intake`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +648       ``regs_intake_chan_cmd`` (quiesce, abort) through the accepting
                           mask and the round-robin grant to ``req_ready``
in to reg       +910       ``regs_epoch_valid`` through the admission decision and the queue
                           pop to the bypass register of a channel queue
reg to out      +1,082     ``s1_req`` tag through the duplicate check to ``intake_regs_dup_tag``
reg to reg      +1,251     the entry count of a channel queue to the arrival order
                           ``order_chan_q``
==============  =========  ===================================================================

ugr_regs
~~~~~~~~

The RETRY and LLR slots and the RETRY shadow are held in two 1R1W RAMs (four and one
fakeregfile_128x64). With the tables in flops the unit had 123,679 cells, no macro and 16,993 um2 of
area (``make synth UNIT=ugr_regs`` on earlier RTL). The table is from ``make synth UNIT=ugr_regs``
on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +764       ``apb_pwdata`` through the refusal check of the access phase to
                           ``apb_pready``
in to reg       +895       ``apb_pwdata`` through the write decode to the clear of an error
                           counter
reg to out      +940       ``addr_q`` through the read multiplexer to ``apb_prdata``
reg to reg      +1,321     ``addr_q`` through the write decode to the clear of an error counter
==============  =========  ===================================================================

ugr_seq
~~~~~~~

``make synth UNIT=ugr_seq`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +666       ``intake_abort_vec`` through the per-channel first-set pick of a
                           tag to cancel (64 tags) to the tag's cancel state ``cancel_q``
in to out       +780       ``top_init_done`` through the first flush after reset to
                           ``seq_sbuf_flush``
reg to out      +781       ``fire_tag`` of the read stage through the tag's read fields to
                           ``seq_sbuf_read``
reg to reg      +1,036     ``r1_tag`` through the escalation step of the tag to its escalation
                           state ``esc_q``
==============  =========  ===================================================================

ugr_sbuf
~~~~~~~~

``make synth UNIT=ugr_sbuf`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +762       ``sense_tid`` of a first beat through the read-table lookup and the
                           packet classification to the line-slot control
in to out       +969       ``top_init_done`` to ``sense_tready``
reg to reg      +1,217     ``head_data`` of the segment release queue to an entry of its own flop
                           RAM
reg to out      +1,302     ``in_packet`` of a port to ``sense_tready``
==============  =========  ===================================================================

ugr_llr
~~~~~~~

``make synth UNIT=ugr_llr`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +1,090     ``ms_llr_table_req`` to ``llr_regs_table_req``
in to reg       +1,171     ``regs_llr_erased_thresh`` through the erased compare to
                           ``llr_bf_count``
reg to out      +1,383     output registers to ``llr_bf_pair_valid``
reg to reg      +1,413     chunk counts to the group sums
==============  =========  ===================================================================

ugr_out
~~~~~~~

``make synth UNIT=ugr_out`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +801       ``seq_out_cmd_valid`` to ``out_regs_live_dec_valid``
in to reg       +1,012     ``seq_out_cmd_valid`` to a completion queue entry
reg to out      +1,083     write response pointer to ``out_regs_live_dec_slot``
reg to reg      +1,466     ``aw_ptr_q`` to ``axi_awaddr``
==============  =========  ===================================================================

ugr_code
~~~~~~~~

``make synth UNIT=ugr_code`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +977       ``verify_code_req`` to the read address pins of a list macro of the
                           verify copy
reg to reg      +1,094     ``init_col_q`` to the address pins of the CODE shadow macros
reg to out      +1,459     ``state_q`` to ``code_regs_shadow_ready``
==============  =========  ===================================================================

ugr_verify
~~~~~~~~~~

``make synth UNIT=ugr_verify`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +693       ``bf_verify_dec`` through the stream pick to
                           ``verify_out_alloc_valid``
reg to out      +761       ``s1_pair_q`` to ``verify_out_wr_valid``
in to reg       +1,063     ``code_verify_list`` shift through the rotator to ``r1_rotated_q``
reg to reg      +1,211     ``s1_pair_q`` to the first-beat flag ``c2_first_q`` of the CRC
==============  =========  ===================================================================

ugr_ms
~~~~~~

``make synth UNIT=ugr_ms SYNTH_HIERARCHICAL=1 ABC_AREA=1`` on commit f914837. Each group has the
worst path that it had on commit e1f0ec0, before the magnitude cap, and the unit has no path from an
input to an output.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
reg to reg      +592       ``window_q`` of the issue stage to ``token_s1_q`` of phase 1
reg to out      +1,109     the iteration count of a phase-2 verdict to ``ms_code_layer_valid``
in to reg       +1,121     ``verify_ms_dec_ready`` to the pins of a post-processing RAM macro
==============  =========  ===================================================================

ugr_track
~~~~~~~~~

``make synth UNIT=ugr_track`` on commit f914837.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +919       ``seq_track_update_valid`` to ``track_seq_lookup_ready``, because an
                           update takes the history ahead of a lookup
in to reg       +1,187     ``seq_track_update_valid`` to the first operation register ``op_s1``
                           of the history
reg to reg      +1,253     ``forward_s5_s3`` through the forwarding select and the set update
                           to ``word_s4``
reg to out      +1,286     ``op_s1`` to ``track_seq_lookup_ready``
==============  =========  ===================================================================

The magnitude cap of 7 changes phase 1 and phase 2 only. The second table in Results gives the
setup slack of both modules alone with the cap, and the chapter ugr_ms gives their cells and paths.

ugr_bf
~~~~~~

``make synth UNIT=ugr_bf`` on commit e1f0ec0. That flat synthesis spent 69 minutes in Yosys (35
minutes of processor time, most of it in ABC, and 3.0 GiB at most), and its timing analysis took
another 12 minutes. The later runs of ugr_bf were stopped before they finished (see Not run). On
earlier RTL and a less loaded machine, hierarchical synthesis with the speed script mapped the two
decode engines one after the other and had not finished the second engine after 30 minutes, while
hierarchical synthesis with the area script (``ABC_AREA=1``) finished, with the figures of the
ugr_bf row in the second table of Results.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +967       ``code_bf_load_list`` shift through the load engine's rotator to
                           ``rot_s3_q``
reg to reg      +1,009     the buffer state ``buf_state_q`` to ``last_pair_q`` of a drain
                           stream
in to out       +1,090     ``llr_bf_pair`` pair index to ``bf_code_load_req``
reg to out      +1,183     ``pair_q`` of a decode engine to ``bf_code_dec_valid``
==============  =========  ===================================================================

The decode engine alone (``make synth UNIT=ugr_bf_dec SYN_F=rtl/ugr_bf.f``, speed script, earlier
RTL) has the slack below in each stage of its slot pipeline, taken as the worst path into the
registers that the stage writes. Stage 6 closes the loop through the syndrome register that sets
the flip delay, and it has more than half a period to spare.

=====  ==========================================================  =========
Stage  Work                                                        Slack
=====  ==========================================================  =========
3      row select, rotate by shift bits 7 to 5                     +1,516
3      zero flag of the syndrome register, for the stop rule       +1,604
4      rotate by shift bits 4 to 0, unsatisfied counts             +1,370
5      weight add, threshold compare, flips, first back rotation   +1,333
6      second back rotation, row scatter, syndrome update          +1,332
8      sum of the ones groups of the new decisions                 +1,294
=====  ==========================================================  =========

The load engine's worst register path is the sum of the syndrome weight groups (+1,098 ps), and its
worst port path is ``llr_bf_pair_valid`` to the page RAM write enable (+800 ps), both from
``make synth UNIT=ugr_bf_load SYN_F=rtl/ugr_bf.f`` on earlier RTL.

Paths between units
-------------------

``syn/sta.tcl`` also writes the worst slack of every port into ``ugr_synth_ports.rpt`` beside the
timing report. On earlier RTL, a path between two units was estimated by adding the slacks of an
output and of the input of the same name and taking away the 1,111 ps that the two port delays
reserve. Over the 4,432 bit connections between the units, with ugr_bf from its flat synthesis, the
worst estimate was +775 ps, from ``intake_seq_flush`` through ugr_seq to the flush input of
ugr_sbuf. The estimate ignores wires between units, and it checks a path that crosses three units,
through the input-to-output path of the middle one, only as two separate pairs. The timing of
ugr_top replaces it.

ugr_verify and ugr_xor
~~~~~~~~~~~~~~~~~~~~~~

A member pair leaves the input multiplexer of ugr_verify without a register and is checked by
ugr_xor in the same cycle. ``make synth UNIT=ugr_verify_xor`` synthesizes both units flat in one
netlist, joined as in ugr_top by the synthesis wrapper ``syn/ugr_verify_xor.sv`` (file list
``syn/ugr_verify_xor.f``). Every other port of the two units is a pin of the wrapper under the
constraints of every unit. ``syn/ugr_verify_xor.tcl`` then reports the worst path of each crossing
from the same netlist, after the same buffering as ``syn/sta.tcl``.

===========================  ==========================  ==========================================
Signal                       Start                       End
===========================  ==========================  ==========================================
``verify_xor_pair_*``        ``active_q`` and            member check, drain, stage-1, job table and
                             ``source_q`` (flops), and   slot registers of ugr_xor (flops)
                             the selected input pair
``verify_seq_verdict_*``     verdict queue (flops)       counts and job table (flops)
``verify_xor_dec_ready``     ``active_q`` and            rebuild output buffer and stream registers
                             ``source_q`` (flops)        (flops)
``xor_verify_dec_*``         rebuild output buffer and   pick, start and stage-1 registers of
                             request (flops)             ugr_verify (flops), and the
                                                         ``verify_out_alloc_*`` and
                                                         ``verify_code_*`` pins
===========================  ==========================  ==========================================

The selected input pair is a wrapper pin for the drains of ugr_bf and ugr_ms, with the input delay
of a quarter period, and the rebuild output buffer for the rebuild stream, which therefore returns
through ugr_verify into the member check of ugr_xor.

The figures below are from ``make synth UNIT=ugr_verify_xor`` on the RTL of commit baded31 (190,839
cells, 32 fakeregfile_128x64), which counts a member that did not converge as failed. The worst path
of the wrapper is a crossing path. Setup slack is +436.6 ps and hold slack +71.9 ps at the slow
corner, so the joined path meets 450 MHz. On commit ea66e7e, before that change, the same run gave
+537.7 ps on the same crossing.

================================  =========  ==========================================================
Crossing                          Slack      Path
================================  =========  ==========================================================
decoder drain to ugr_xor          +436.6     ``bf_verify_dec`` tag bit through the input multiplexer,
                                             the job table and the member check to ``slot_q`` of
                                             ugr_xor
ugr_verify flops to ugr_xor       +835.9     ``source_q`` through the multiplexer and the member check
                                             to ``slot_q``
verdict to ugr_xor                +1,195.9   verdict queue entry to the slot status of ugr_xor
ready to the rebuild              +1,337.8   ``source_q`` to a read address pin of an accumulator
                                             macro
rebuild back into the check       +913.7     rebuild output pair through ugr_verify to ``slot_q``
ugr_xor flops to ugr_verify pins  +1,290.4   rebuild output count to ``verify_code_valid``
ugr_xor flops to ugr_verify       +1,619.5   rebuild output entry to ``verify_out_wr``
================================  =========  ==========================================================

The drain pins carry the quarter-period input delay, while the drains of ugr_bf
and ugr_ms leave a drain FIFO of flops, so the first row does not include the path inside those
units.

Placement
---------

Two units were placed on earlier RTL with the flow's own place step, run by hand rather than by a
make target, and the same configuration, which repairs setup by resizing and buffering, to see what
wires take. ugr_intake, after detailed placement, has +435 ps (+745 ps after synthesis), and its
register to register slack falls from +1,184 to +726 ps. ugr_seq, after global placement and
resizing (its detailed placement did not finish within 30 minutes), has +280 ps (+618 ps after
synthesis), on a path from ``intake_abort_vec`` into the read issue stage. Both still meet 450 MHz
without a clock tree.

Not run
-------

Placement and routing (``make pnr``) are described in the chapter Layout, in which ugr_out, ugr_llr
and ugr_intake pass on commit f914837, ugr_track on commit 0b4186b, and ugr_regs and ugr_code are
misses. The fast corner and hold after
clock tree synthesis were not run for the figures of this chapter. Every figure in this
chapter is taken without wire parasitics and with an ideal clock. No timing exception is set other
than the two reset false paths before placement.

The timing of ugr_top after buffering has no figure. ``syn/sta.tcl`` spends nearly all of its time
in ``repair_design`` on the joined netlist, and a run of ``make synth UNIT=ugr_top`` on commit
e1f0ec0 was still in that step after 80 minutes at 9.3 GiB, with no result recorded. The figures
of the whole design are therefore without buffering (see Whole design, results).

On commit f914837 every unit has been synthesized for this chapter except ugr_bf, whose row in
Results is that of commit e1f0ec0. ``make synth UNIT=ugr_bf`` was not run on commit f914837. On
commit 8dacb1e the same target was stopped after 41 minutes, while ABC was still mapping the flat
netlist after 33 minutes of processor time, and the flat synthesis has not been tried on commit
3b00cdb. On commit 3b00cdb, ``make synth UNIT=ugr_bf SYNTH_HIERARCHICAL=1 ABC_AREA=1`` was stopped
after 15 minutes to keep memory free for a layout that was routing on the same machine. By then ABC
had mapped the logic of ugr_bf outside the decode engines and had spent 5 minutes on the first
engine (``ugr_bf_dec``), and its process had grown to 4.5 GiB at more than 1 GiB a minute, with
4.1 GiB of the machine left available. The same hierarchical run finished on commit b4c8f09
(Results). ``make synth UNIT=ugr_ms_phase1 SYN_F=rtl/ugr_ms.f`` was not
run on commit f914837, and neither were the other module runs of the second table in Results apart
from ugr_ms_phase2. ugr_top has not been joined again since commit e1f0ec0.
