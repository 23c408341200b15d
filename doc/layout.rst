Layout
======

ugr_intake, ugr_regs, ugr_llr, ugr_track and ugr_out are placed and routed one at a time for ASAP7
by ``make pnr UNIT=<unit>``, from the configuration (``syn/config.mk``) and constraints
(``syn/constraint.sdc``) that ``make synth`` uses. A unit passes when every net is routed, the
detailed router reports no DRC violation, and neither setup nor hold slack is negative at the slow
(WC, SS libraries) or the fast (BC, FF libraries) corner. ugr_code and ugr_xor have been tried and
have no finished layout (Units without a layout). The other units are too large to be routed on the
24 GiB machine of these runs, and ugr_top has no layout.

Method
------

``make pnr`` runs ``syn/flow.sh pnr``, which synthesizes the unit as ``make synth`` does and then
runs the OpenROAD flow scripts through floorplan, placement, clock tree synthesis, global and
detailed routing and the finish step. ``syn/sta.tcl`` then loads the final database with its SPEF
and reports both corners with the clock propagated. The constraints are those of the chapter
Timing, section Method, except that ``rst_n`` is timed, because the reset net is buffered by then.
The script fails when any of the three conditions above is not met, and also when a timing report
or one of its slack lines is missing.

Hold is repaired after clock tree synthesis and again after global routing, up to a slack of 20 ps
(``HOLD_SLACK_MARGIN``) rather than 0. The parasitics of the detailed route take a few picoseconds
from every path, and a path that the repair leaves at exactly 0 fails after routing. Paths into
macro pins are the usual case, such as the chip enable of a fakeram7_256x256 in ugr_track, which
has a hold time of 50 ps and a clock that arrives 77 ps after that of the launching register.

The floorplan is sized from a core utilization of 40 % at an aspect ratio of 1, with a global
placement density of 0.60. Units whose macros and halos take most of the core are given a lower
utilization in ``syn/config.mk``: 30 % for ugr_regs, ugr_out and ugr_xor and 20 % for ugr_code
(Macro placement). Flow variables given on the make command line override these values.

Cells are counted after global routing and include the tap, tie and buffer cells that the flow
adds, but no fill cells. The die area includes a 1 um margin around the core. Utilization is the
cell and macro area over the core area at the same step. A net is counted as routed when it has two
or more pins and a wire. The run time is the sum of the steps of ``make pnr``, synthesis included,
and the peak memory is the largest of any step.

Hold budget between units
-------------------------

Every unit is signed off alone, so a path from a register of one unit to a register of another is
timed in two halves, one in each unit, and the minimum port delays join them. Both count from the
clock arrival at the reference register of the unit, the first register that ``all_registers``
returns (``-reference_pin``). After clock tree synthesis that arrival includes the insertion delay
of the unit's own clock tree. The reference register can change with a new synthesis, so the
budget below holds for the netlists of the layouts in Results and for units assembled with the
clock trees of those layouts.

=============== ========================================= =========================================
Side            Constraint                                Check
=============== ========================================= =========================================
receiving unit  ``set_input_delay -min 44.4``             every input is taken to change no earlier
                                                          than 44.4 ps after the clock arrives at
                                                          the reference register, and each register
                                                          and macro pin that it reaches must meet
                                                          hold against that
sending unit    ``set_output_delay -min -44.4``           every output must keep its old value until
                                                          44.4 ps after the clock arrives at the
                                                          reference register
=============== ========================================= =========================================

Both checks place the change at the same instant after the clock arrival at the reference register,
so a connection between units holds when the clock reaches the reference register of the receiving
unit no later than that of the sending unit plus the output hold slack of the sender and the input
hold slack of the receiver. That sum is the skew that the clock tree of the joined design may have
between the reference registers of two units. The repair aims at 20 ps on each side, and the slacks
after routing are given in Results. Skew between the reference register and the other registers of a
unit is already in the checks of that unit, because every path is timed from the clock pin of its
own launching or capturing register.

A flop-to-flop connection between units is the case that this budget protects. For example
``intake_seq_admit_valid`` and its tag are registered in ugr_intake and written into a flop RAM of
ugr_seq through its write-enable multiplexer, so only the clock-to-output and wire delay stand
against the skew between the clock pins of the two units.

The minimum delay is 0.02 of the period (44.4 ps) rather than a tenth (222 ps), which would make the
hold repair pad every output bit with a chain of buffers (ugr_llr has 2,914). A flop's
clock-to-output delay covers most of 44.4 ps, and the repair pads an output whose flop falls short
with a few buffers (Results). The maximum output delay counts from the same register clock pin,
because OpenSTA keeps one reference pin for both delays of a port.

No run times the joined design with a propagated clock. The synthesis of ugr_top (chapter Timing,
section Whole design) has no timing figure, and ugr_top has no layout, so the skew between the units
of the joined design has not been checked against this budget.

Results
-------

Each row gives the commit of the layout, made on an eight-core machine shared with other layouts and
with synthesis and simulation jobs. The RTL of each unit at that commit is that of the present main,
and every layout uses the present constraints. The detailed routers of ugr_llr and ugr_out ran with
eight threads and those of the other units with two or three, which accounts for most of the
difference in peak memory.

========== ======= ====== ====== =========== ====== ======== ====== ======== ======= ======= =======
Unit       Commit  Cells  Macros Die (um)    Util.  Unrouted Router Setup WC Hold WC Run     Peak
                                                    nets     DRC    / BC     / BC    time    memory
                                                             errors (ps)     (ps)
========== ======= ====== ====== =========== ====== ======== ====== ======== ======= ======= =======
ugr_regs   fca8906 22,852 5      111.8 x     33 %   0        0      +443 /   +32.5 / 73 min  7.4 GiB
                                 111.8                              +773     +13.6
ugr_intake fca8906 31,876 none   106.5 x     42 %   0        0      +346 /   +33.6 / 70 min  9.9 GiB
                                 106.5                              +852     +14.4
ugr_track  fca8906 23,298 6      185.6 x     41 %   0        0      +826 /   +42.4 / 53 min  12.0 GiB
                                 185.6                              +997     +11.2
ugr_llr    fca8906 60,175 none   136.1 x     43 %   0        0      +825 /   +31.7 / 81 min  18.4 GiB
                                 136.1                              +975     +13.2
ugr_out    078cabb 35,316 28     183.3 x     32 %   0        0      +715 /   +52.2 / 42 min  16.1 GiB
                                 183.3                              +935     +17.3
========== ======= ====== ====== =========== ====== ======== ====== ======== ======= ======= =======

Every layout passes. The detailed router of ugr_regs converged from 4,165 violations after its first
pass to 418, 243, 4 and none after its fifth, that of ugr_intake from 8,375 to 1,018, 679, 18, 3, 3
and none after its seventh, that of ugr_track from 4,020 to 464, 299, 5 and none after its fifth,
that of ugr_llr from 16,275 to 1,561, 807, 11, 2, 2 and none after its seventh, and that of ugr_out
from 6,867 to 809, 561, 55, 8, 8 and none after its seventh. In every run the detailed router alone
reached the peak memory.

The hold repair after clock tree synthesis and after global routing gives the figures below. The
slacks are those of the fast corner, and the buffers on output paths are counted in the routed
netlist by the fan-in of the output ports.

========== ============ ============== ============ ============= ===============
Unit       Hold buffers Hold buffers   Output bits  Worst hold at Worst hold at a
           after clock  on register-   padded       an output     register fed by
           tree / after to-output                   (ps)          an input (ps)
           global route paths
========== ============ ============== ============ ============= ===============
ugr_regs   1,228 / 0    1,019          624 of 846   +13.6         +35.4
ugr_intake 82 / 6       56             74 of 203    +14.4         +35.6
ugr_track  1,733 / 586  2              1 of 84      +22.8         +31.3
ugr_llr    936 / 34     923            1,068 of     +13.2         +36.7
                                       2,914
ugr_out    1,121 / 14   324            298 of 806   +17.3         +22.6
========== ============ ============== ============ ============= ===============

The worst output of ugr_regs is ``regs_track_est_cfg[191]``, which its flop drives through an
inverter and the output buffer. At the fast corner the clock-to-output delay of that flop is 38 ps,
and its clock arrives 9 ps before that of the reference register. An output path must cover such a
lead as well as the 44.4 ps, so the repair, which aims at 20 ps of slack, pads most outputs of
ugr_regs (1,019 of its 1,228 hold buffers, 526 of them on paths that also end at a register). In
ugr_intake the worst output is ``intake_seq_admit_job[62]``, from ``u_fields.rd_data[32]``, and
another 32 hold buffers lie on its paths from ``regs_epoch_active`` straight to
``intake_seq_admit_job``. In ugr_track all but two of the 2,319 hold buffers lie only on paths that
end at registers and macros, and its worst hold path (+11.2 ps at the fast corner) runs from
``u_est.obs_record_s3`` into a fakeregfile_64x64 of ``u_est.u_records``. Its worst output is
``track_seq_est_rsp[36]``. The worst registers fed by an input are ``u_epoch.admit_s1_q`` of
ugr_regs (from ``intake_regs_admit_valid``), ``intake_seq_flush[3]`` of ugr_intake (from
``regs_intake_chan_cmd[3]``) and a fakeregfile_64x64 of ``u_est.u_records`` in ugr_track (from
``seq_track_est``).

In ugr_llr the worst output is ``llr_ms_col[225]``, and its flop ``llr_cal_col[737]`` drives two
outputs, so the padded outputs outnumber the 923 buffers on register-to-output paths. Another 18
hold buffers lie on the paths from ``ms_llr_table_req`` straight to ``llr_regs_table_req``, and the
worst register fed by an input is ``table_pending_q[0]`` (from ``ms_llr_table_valid``). In ugr_out
the worst output is ``cpl_data[226]``, and the worst pin fed by an input is a data pin of a
fakeregfile_128x64 of ``u_slot_even`` (from ``verify_out_wr[5]``), against the 50 ps hold time of
the macro. The 62 constant outputs of ugr_out (AXI write attributes and strobes) and 17 of ugr_regs
(the low bits of the data and metadata bases) are driven by tie cells and have no hold check.

For each pair of units that ugr_top connects, the clock may reach the reference register of the
receiving unit later than that of the sending unit by the allowance below, which is the worst hold
slack of the sender's outputs that feed the receiver plus the worst hold slack of the receiver's
inputs that come from the sender. Wire delay between the units only adds to it.

=================== ================================================ ========= =========
Sender to receiver  Worst ports at the fast corner (ps)              Fast      Slow
                                                                     corner    corner
                                                                     (ps)      (ps)
=================== ================================================ ========= =========
ugr_intake to       +20.3 ``intake_regs_stripe_held[1]``,            55.6      124.7
ugr_regs            +35.4 ``intake_regs_admit_valid``
ugr_regs to         +23.9 ``regs_intake_chan_cmd[2]``,               59.5      136.2
ugr_intake          +35.6 ``regs_intake_chan_cmd[3]``
ugr_regs to ugr_llr +21.0 ``regs_llr_erased_thresh[4]``,             63.7      153.3
                    +42.7 ``regs_llr_table_row[15]``
ugr_regs to ugr_out +20.1 ``regs_out_meta_base[36]``,                84.6      184.3
                    +64.5 ``regs_out_meta_base[32]``
ugr_regs to         +13.6 ``regs_track_est_cfg[191]``,               88.9      205.2
ugr_track           +75.3 ``regs_track_est_cfg[100]``
ugr_out to          +58.4 ``out_intake_tag_free[16]``,               94.9      231.5
ugr_intake          +36.5 ``out_intake_tag_free[49]``
ugr_out to ugr_regs +71.7 ``out_regs_live_dec_slot[0]``,             107.5     249.3
                    +35.8 ``out_regs_live_dec_valid``
ugr_track to        +36.0 ``track_init_done``, then the reset-done   131.4 to  264.3 to
ugr_out, ugr_regs   input of the receiver (``top_init_done``)        152.7     335.1
and ugr_intake
=================== ================================================ ========= =========

The smallest allowance is 55.6 ps at the fast corner and 124.7 ps at the slow corner, both from
ugr_intake to ugr_regs. The clock trees of the units already take part of it. With the ``clk`` ports
fed at the same instant, the reference register of ugr_out sees the clock 38.1 ps after that of
ugr_regs at the fast corner, and that of ugr_intake 10.3 ps before that of ugr_regs, both within
their allowances. A path that
crosses a unit from an input to an output, such as ``regs_epoch_active`` through ugr_intake, adds
the input-to-output slack of that unit (+20.3 ps at the fast corner and +40.0 ps at the slow corner
in ugr_intake) and counts the skew between the first sending and the last receiving unit. The
outputs ``llr_regs_table_valid`` and ``llr_regs_table_req`` of ugr_llr pass straight through from
ugr_ms (+20.4 ps and +40.1 ps), so their budget starts in ugr_ms. A connection with a unit that has
no layout has no known side of the budget.

Macro placement
---------------

Every fakeram7 and fakeregfile macro has all of its signal pins on one side edge, on M4. A
fakeregfile_128x64 has 210 of them along its 33.6 um edge, 0.144 um apart. The macro placer may turn
a pin edge towards a neighbour, and placement fills the space in front of it with the tie cells of
the unused data and mask pins. With a halo of 2 um on every side, two RETRY banks of ugr_regs had
their pins in a 4 um channel that placement filled with cells, which left 3,402 violations in the
second pass of the detailed router. A halo of 6 um at the sides and 2 um above and below keeps
macros 12 um apart side by side, which leaves every pin edge room for its escapes and its tie cells.
The halos take more of the core, hence the lower utilizations in Method.

ugr_code holds 60 fakeregfile_128x64 and 21 fakeram7_64x28. The placer stands its 36 layer banks
(``u_layers``) in six columns of six with every pin edge towards the logic, so the nets of the five
far columns cross the first one, where the macros block M1 to M4 and only M6 runs horizontally. With
4 um between rows, global routing needed 22 extra iterations to clear 1,988 overflowed gcells,
nearly all of them over that first column. ugr_code is therefore given a halo of 6 um on every side,
which opens 12 um streets with M2 and M4 tracks between the rows of banks, and a utilization of 20 %
to make room for them. Global routing then needs five extra iterations and uses 11.5 % of the
routing resources instead of 17.1 %.

Units without a layout
----------------------

ugr_code was laid out once, on commit f914837, under the former minimum port delays. At 326.7 x
326.7 um and 21.8 % utilization after clock tree synthesis, global routing left no overflow and
reported +263 ps of setup and +29.6 ps of hold slack, the worst over both corners, after 2,418 hold
buffers from the repair after clock tree synthesis. The detailed router held 24 GiB at 10 % of its
first pass and was stopped there, so it does not fit in 24 GiB even alone. The global routing
figures are its best.

ugr_xor holds 32 fakeregfile_128x64 for its stripe accumulators. At the default utilization of 40 %
the macros and their halos take 78 % of the core and the macro placer finds no solution, hence the
30 % of Method. On commit 73e831e (207.1 x 207.1 um), under the former minimum port delays,
placement, clock tree synthesis and global routing passed with +9.73 ps of setup slack at the slow
corner and no hold violation. The detailed router had no violation at 20 % of its first pass when
the kernel ended it for want of memory at 15.4 GiB, with testbench builds running beside it. The
global routing figures are its best.

ugr_cal, ugr_seq, ugr_sbuf, ugr_verify, ugr_ms and ugr_bf are not laid out. Each has more than
95,000 cells after synthesis (chapter Timing, section Results), while the detailed router of
ugr_llr, with 60,175 cells after buffering, peaked at 18.4 GiB (Results). A layout at reduced size or submodule by submodule has not been set up.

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
ugr_intake  ``intake``   0 (whole run)   30,035
ugr_regs    ``regs``     0 (whole run)   57,056
ugr_out     ``tb_out``   0 (whole run)   40,763
ugr_code    ``code``     20,000          262,743
ugr_track   ``track``    20,000          630,468
ugr_llr     ``sbuf``     0 (whole run)   81,910
ugr_xor     ``tb_xor``   0 (whole run)   60,177
ugr_cal     ``tb_cal``   20,000          1,843,759
=========== ============ =============== ==========

The run lengths are those of the last replay of each unit and change with its testbench. The whole
runs of ugr_code, ugr_track and ugr_cal would take from 40 minutes to several hours, so they are
replayed in part.

Synthesized netlists
~~~~~~~~~~~~~~~~~~~~

Each row below is the last replay of the unit's synthesized netlist, by ``make gate UNIT=<unit>``
with the ``GATE_CYCLES`` of the table above, on the commit in the table. Only the row of ugr_cal is
of the present RTL of its unit, and the other netlists have not been replayed since their RTL
changed. The speed is the number of replayed cycles over the run time of each window, on the shared
machine.

=========== ======= ================ ======================== ======== ====== =============
Unit        Commit  Netlist          Replayed cycles          Outputs  Result Cycles a
                                                              compared        second
=========== ======= ================ ======================== ======== ====== =============
ugr_intake  619cc05 30,927 cells     0 to 30,001              13 of 13 pass   70
ugr_regs    88d1f9c 15,474 cells,    0 to 51,371 and          30 of 30 pass   35 and 24
                    5 macros         49,607 to 51,371
ugr_llr     88d1f9c 51,214 cells     0 to 81,909              10 of 10 pass   29
ugr_xor     baded31 28,191 cells,    0 to 60,176, 171 to      8 of 8   pass   116, 81 and
                    32 macros        30,173 and 30,174 to                     136
                                     60,176
ugr_out     b4c8f09 20,461 cells,    the whole run            23 of 23 pass   not recorded
                    28 macros
ugr_code    f914837 18,629 cells,    0 to 19,999 and          11 of 11 pass   113 and 112
                    81 macros        255,904 to 262,742
ugr_track   f914837 14,601 cells,    0 to 19,999 and          9 of 9   pass   651 and 162
                    6 macros         624,420 to 630,467
ugr_cal     e4a46f5 97,048 cells,    0 to 19,999 and          10 of 10 pass   not recorded
                    36 macros        1,835,216 to 1,843,758
=========== ======= ================ ======================== ======== ====== =============

The cell counts are those of synthesis and include the macros. A later window starts at a reset that
the testbench asserts: in ugr_regs during a commit, in ugr_code in the middle of a compile, in
ugr_track at the second reset of its testbench and in ugr_xor in the middle of its traffic. The
whole runs of ugr_regs and ugr_llr are needed to reach the statistics requests of ugr_regs and the
soft loads of ugr_llr, because neither testbench asserts a reset before them. The ugr_xor run
compared 578 check answers, 944 rebuilt pairs and 54 assisted reads, the ugr_regs run 22 stripe
opens and the ugr_llr run 1,043 accumulator reads and 1,937 soft columns. The one window of ugr_llr
took 2,797 s of the 3,600 s that ``GATE_TIMEOUT`` allows, so a slower machine needs a larger
``GATE_TIMEOUT``.

Routed netlists
~~~~~~~~~~~~~~~

A routed netlist (the ``6_final.v`` of ``make pnr``) is replayed with
``make gate UNIT=<unit> NETLIST=<path> GATE_CYCLES=<value in the table>``.

=========== ============= =============== ==================== ======== ====== =========
Unit        Layout        ``GATE_CYCLES`` Replayed cycles      Outputs  Result Cycles a
                                                               compared        second
=========== ============= =============== ==================== ======== ====== =========
ugr_regs    fca8906       0 (whole run)   0 to 57,055 and      39 of 39 pass   125 and
                                          55,269 to 57,055                     165
ugr_intake  fca8906       0 (whole run)   0 to 30,034 and      14 of 14 pass   54 and 10
                                          30,003 to 30,034
ugr_track   fca8906       0 (whole run)   0 to 630,467 and     9 of 9   pass   225 and
                                          624,420 to 630,467                   263
ugr_llr     fca8906       0 (whole run)   0 to 81,909          12 of 12 pass   76
ugr_out     078cabb       0 (whole run)   0 to 40,762          23 of 23 pass   193
=========== ============= =============== ==================== ======== ====== =========

Each row replays the routed netlist of the layout of the same commit in Results. The second
window of ugr_regs starts at the reset that its testbench asserts during a commit, that of
ugr_intake at the reset at the end of its run, and that of ugr_track at the second reset of its
testbench.
