Layout
======

Units under 40,000 cells are placed and routed one at a time for ASAP7 by
``make pnr UNIT=<unit>``, from the same configuration (``syn/config.mk``) and constraints
(``syn/constraint.sdc``) that ``make synth`` uses. A unit passes when every net is routed, the
detailed router reports no DRC violation, and neither setup nor hold slack is negative at the slow
(WC, SS libraries) or the fast (BC, FF libraries) corner. Units past 40,000 cells are laid out at
reduced size or unit by unit, and none of them has been run.

Method
------

``make pnr`` runs ``syn/flow.sh pnr``, which synthesizes the unit as ``make synth`` does and then
runs the OpenROAD flow scripts through floorplan, placement, clock tree synthesis, global and
detailed routing and the finish step. ``syn/sta.tcl`` then loads the final database with its SPEF
and reports both corners with the clock propagated. The constraints are those of the synthesis
figures in the timing chapter (2,222 ps clock, separate minimum and maximum delays on every input
and output), except that ``rst_n`` is timed, because the reset net is buffered by then. The script
fails when any of the three conditions above is not met.

The floorplan is sized from a core utilization of 40 % at an aspect ratio of 1, with a global
placement density of 0.60. Macros are placed by the flow's macro placer with a 2 um halo. Flow
variables given on the make command line override these values, and the results below list every
one that was set.

Cells are counted after detailed placement and include the tap, tie and buffer cells that the flow
adds. The die area includes a 1 um margin around the core. Utilization is the cell and macro area
over the core area at the last step that finished. A net is counted as routed when it has two or
more pins and a wire.

Results
-------

The runs below were made from one snapshot of the sources, on an eight-core machine shared with
other jobs (a load average of about 40), so the run times are long. The run time and peak memory
are those of the whole ``make pnr``, synthesis included.

======= ====== ====== =========== ====== ======= ======== ====== ======== ======= ======= =======
Unit    Cells  Macros Die (um)    Util.  Routed  Unrouted Router Setup WC Hold WC Run     Peak
                                         nets    nets     DRC    / BC     / BC    time    memory
                                                          errors (ps)     (ps)
======= ====== ====== =========== ====== ======= ======== ====== ======== ======= ======= =======
ugr_llr 29,539 none   91.8 x 91.8 43.1 % 29,926  0        0      +951 /   +58 /   114 min 9.8 GiB
                                                                 +1,076   +29
======= ====== ====== =========== ====== ======= ======== ====== ======== ======= ======= =======

ugr_llr passes with ``make pnr UNIT=ugr_llr`` and no other variable. Detailed routing took 80 of
the 114 minutes and converged from 9,345 violations after its first pass to none after its fifth.
Global placement and global routing took 11 and 12 minutes, and the detailed router alone reached
the peak memory. The worst setup path is ``sbuf_llr_soft_rsp_valid`` into the soft column register
``llr_ms_col`` at the slow corner, and the worst hold path runs between two stages of the count
metadata (``meta``) at the fast corner. Note that the unit has 27,018 cells after synthesis, against
6,197 in the timing chapter, because the soft column path was added after that figure was taken.

Not run
-------

The following were not run, because the run above took the time available:

- ``make pnr`` of ugr_track, ugr_code, ugr_intake and ugr_out.
- ``make pnr`` of ugr_regs to the end. It was stopped in the second pass of detailed routing
  (3,402 violations after the first) and has no result. By then its five macros had been placed at
  the defaults (16,149 cells, 92.4 x 92.4 um, 41.5 %), and after global routing the flow reported
  +454 ps of setup slack and +0.14 ps of hold slack.
- The units past 40,000 cells (ugr_seq, ugr_sbuf, ugr_verify, ugr_bf and ugr_ms), at reduced size or
  unit by unit.
- Placement settings for the units with macros. None has been tried, and only ugr_regs has been
  placed with the defaults.

Reset from unknown values
-------------------------

``make gate UNIT=<unit>`` runs the netlist of ``make synth`` in Icarus on the stimulus of the unit's
own testbench and compares its outputs with those of the RTL in the same run. The RTL run is the
testbench of ``make test`` on seed 1, built in Verilator with a recorder bound into the unit. The
recorder writes the value of every port at each rising clock edge to a vector file in
``build/gate/<unit>``. That run must pass its own checks, so the recorded outputs are the values
that the testbench has already compared with its expected results. The netlist is then simulated
with the platform's RVT cell models and the macro models in ``dv/macros``, in which every flop and
every macro word starts unknown. The replay testbench drives the recorded inputs from the falling
clock edge and compares each output with the RTL value just before the rising edge. An unknown bit
in the netlist counts as a mismatch (the comparison uses ``!==``).

The outputs are compared as follows:

- Comparison starts after the first rising edge with ``rst_n`` low.
- An output whose name ends in ``valid`` or ``ready``, and every output that has no valid output of
  the same stem, is compared in every cycle.
- Any other output is compared only in the cycles in which the RTL asserts the valid output of its
  stem (``llr_ms_col`` while ``llr_ms_col_valid``, ``axi_awaddr`` while ``axi_awvalid``).
- The list outputs of ugr_code hold RAM data and are compared two cycles (``CODE_LIST_LATENCY``)
  after their request input is asserted, ``code_bf_dec_list`` per engine.

The replay starts at cycle 0 and runs ``GATE_CYCLES`` cycles (0 for the whole run), which defaults
to the value in the table below. A reset that the testbench asserts after that window starts a window of its own of the same length.
In that window the netlist starts from unknown values again, because it cannot be brought to the
RTL state of that cycle. ``NETLIST=<path>`` replays another netlist of the unit, such as the routed
``6_final.v``. The recorder and the replay testbench are generated from the netlist's port list by
``dv/gate/gen_gate.py`` into the build folder. The target fails when the netlist, the testbench or
the vector file is missing, when the RTL run fails, when a vector line cannot be read, when reset is
never asserted, and on any mismatch.

=========== ============ ===============
Unit        Testbench    ``GATE_CYCLES``
=========== ============ ===============
ugr_intake  ``intake``   12,000
ugr_regs    ``regs``     20,000
ugr_out     ``tb_out``   10,000
ugr_code    ``code``     10,000
ugr_track   ``track``    20,000
ugr_llr     ``sbuf``     12,000
=========== ============ ===============

Icarus replayed these netlists at 12 (ugr_intake) to 180 (ugr_track) cycles a second on the shared
machine, so the whole run of a testbench is not replayed. The table gives the replayed cycles of each unit, as the range of
recorded cycles of each window, out of the length of the RTL run. Every run below passes with
``make gate UNIT=<unit>`` and its default ``GATE_CYCLES``. An output counts as compared when it was
compared in at least one cycle.

=========== ========================== ============================ ======== ======
Unit        Netlist                    Replayed cycles              Outputs  Result
                                                                    compared
=========== ========================== ============================ ======== ======
ugr_intake  ``make synth``, 26,593     0 to 11,999 of 30,002        11 of 11 pass
            cells, no macro
ugr_regs    ``make synth``, 13,547     0 to 19,999 and 46,917 to    25 of 26 pass
            cells, 5 macros            48,575 of 48,576
ugr_out     ``make synth``, 20,718     0 to 9,999 of 40,763         23 of 23 pass
            cells, 28 macros
ugr_code    ``make synth``, 18,889     0 to 9,999 and 255,904 to    11 of 11 pass
            cells, 87 macros           262,742 of 262,743
ugr_track   ``make synth``, 16,789     0 to 19,999 and 624,420 to   9 of 9   pass
            cells, 34 macros           630,467 of 630,468
ugr_llr     ``make synth``, 27,018     0 to 11,999 of 81,941        6 of 8   pass
            cells, no macro
=========== ========================== ============================ ======== ======

The second window of ugr_regs starts at the reset during a commit, that of ugr_code at the reset in
the middle of a compile, and that of ugr_track at the second reset of its testbench. The following
outputs were not compared, because the replayed cycles contain no valid cycle for them:

- ``regs_verify_stat_req`` of ugr_regs.
- ``llr_regs_table_req`` and ``llr_ms_col`` of ugr_llr. The soft loads of the ``sbuf`` testbench start
  at cycle 48,794.

The ugr_code list outputs were compared in the second window only, because the first 10,000 cycles
contain no list read. No routed netlist of these units has been replayed.
