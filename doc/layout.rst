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

``make gate UNIT=<unit>`` simulates the netlist of ``make synth`` in Icarus with the platform's RVT
cell models and the macro models in ``dv/macros``. ``dv/gate/run.sh`` takes the routed netlist
(``6_final.v``) in the same way. Every flop starts unknown, the valid inputs
are held low and every data input is unknown. The testbench ``dv/gate/tb_gate_<name>.sv`` checks
that every control output is known in the last cycle of reset and in each of the 32 cycles after it.
The target fails for a unit without a testbench or without a netlist.

=========  =============================  ======================================================
Unit       Netlist                        Result
=========  =============================  ======================================================
ugr_llr    ``make synth``, 27,018 cells   pass, the four valid outputs known in the last reset
                                          cycle and in the 32 cycles after it
ugr_llr    routed, 29,845 cells           pass, as above
=========  =============================  ======================================================

The check was run on ugr_llr only, which has no macros. No other unit has a testbench yet.
