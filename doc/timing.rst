Timing
======

The design is synthesized for ASAP7 and timed at the slow corner against one clock of 2,222 ps (450
MHz), unit by unit and as a whole (ugr_top). On the present RTL every unit meets 450 MHz after
synthesis, with +553 ps of setup slack or more (Results). The joined design has been synthesized but
has no timing figure (Whole design). Every figure names the run and the commit that it comes from.

Method
------

``make synth UNIT=<unit>`` runs the OpenROAD flow scripts through synthesis with the configuration
and constraints in ``syn/`` and then ``syn/sta.tcl``. Synthesis reads the file list ``rtl/<unit>.f``
where one exists, ``syn/<unit>.f`` for a synthesis wrapper and ``rtl/ugr_top.f`` otherwise,
elaborates with slang, maps to the RVT cells of the slow corner (WC, SS libraries) with the flow's
ABC speed script and leaves every array over 4,096 bits to the fakeram7 and fakeregfile macros that
the RAM wrappers name. ``SYN_F`` names another file list, and flow variables such as
``SYNTH_HIERARCHICAL`` and ``ABC_AREA`` pass through to the flow. A second ``make synth`` of an
unchanged unit takes its figures from the last timing report and does not time the unit again.

The constraints are the same for every unit and for ugr_top:

================================  ===============================================================
Constraint                        Value
================================  ===============================================================
clock ``clk``                     2,222 ps, ideal before placement
input delay, every input          555.5 ps maximum (a quarter period) and 44.4 ps minimum (0.02
                                  of the period), both from the clock arrival at one register of
                                  the unit
output delay, every output        555.5 ps maximum and -44.4 ps minimum, both from the clock
                                  arrival at the same register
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
nets with high fanout and resizes their drivers. Yosys leaves nets into macro pins unbuffered, and
one gate can drive more than 100 address pins of register-file macros, a net that placement would
buffer in any case. The figures include pin loads but no wire parasitics, and the clock is ideal.
Paths are reported in four groups: input to register, register to register, register to output and
input to output. No timing exception is set other than the two reset false paths before placement.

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
and router must work around, while the platform's macros differ little in area per bit. The rule
tiles three arrays differently from the tiling of least area, and no fakeregfile array:

========= ============ ===== ===== ========================= ========================= =========
Unit      RAM          Width Depth Least area                Present rule              Area
========= ============ ===== ===== ========================= ========================= =========
ugr_sbuf  bank (x32)   256   256   8 fakeram7_128x64         1 fakeram7_256x256        +0.0001 %
ugr_track history      256   1024  32 fakeram7_128x64        4 fakeram7_256x256        +0.0001 %
ugr_code  shadow       180   149   27 fakeram7_64x21         21 fakeram7_64x28         +3.7 %
========= ============ ===== ===== ========================= ========================= =========

The macros of each unit are those of its row in Results.

Whole design
~~~~~~~~~~~~

``make synth UNIT=ugr_top`` (``syn/top.sh``) builds the design from the bottom up, because one Yosys
run over the whole design does not fit in 24 GiB. The script works in three steps:

1. Each of the 14 units that ugr_top instantiates is synthesized and timed by ``syn/flow.sh``, one
   after the other, in the folder and with the file list that ``make synth UNIT=<unit>`` uses. A
   unit that is up to date is not run again. ugr_ms and ugr_bf are synthesized with
   ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``, as their unit figures are made, and every other unit flat.
2. ugr_top is synthesized with every unit as a black box (``SYNTH_BLACKBOXES``), which leaves the
   glue logic between the units.
3. The glue netlist and the 14 unit netlists are joined through ``SYNTH_NETLIST_FILES`` into one
   ``1_synth.odb``, which ``syn/sta.tcl`` times exactly as it times a unit.

The units are ugr_reset_sync, ugr_regs, ugr_intake, ugr_track, ugr_sbuf, ugr_llr, ugr_code, ugr_out,
ugr_xor, ugr_cal, ugr_verify, ugr_ms, ugr_bf and ugr_seq, in the order in which they are run.

A unit left out of the list would not be a black box in step 2 and would be synthesized flat inside
the glue, with no netlist or report of its own. The script therefore compares the list with the
module instances of ugr_top twice, with those in the RTL of ugr_top before the first unit runs and
with every instance of the glue netlist that is neither a standard cell nor a macro after step 2.
It stops if a unit is instantiated and not listed, or listed and not instantiated.

The flow keeps the first of two modules with the same name and drops the other without a warning,
so the script stops if a module name occurs in more than one netlist. Slang writes the parameters
of every black box onto its instance, and the Verilog reader of OpenROAD does not accept parameter
values, so the script removes them from the glue netlist. No instance in ugr_top overrides a
parameter, and the unit netlists have none. Logic is not optimized across a unit boundary.

Results
-------

Cells are counted after mapping and before buffering. Area is the cell and macro area that Yosys
reports from the liberty files, also before buffering. The LEF footprint that ``syn/sta.tcl`` prints
is the same for standard cells and larger for macros (107,103 against 105,739 um2 in ugr_sbuf).
Setup and hold slack are the worst at the slow corner, after the buffering step of ``syn/sta.tcl``.
The run time of a unit runs from the start of its synthesis to its timing report.

The table gives the units of ``make synth UNIT=ugr_top`` on commit b344001, whose RTL is that of the
present main. The units were run one after the other with ``NUM_CORES=2`` on an eight-core machine
that also ran layouts and testbench builds. ugr_seq had been synthesized by ``make synth
UNIT=ugr_seq`` on the same RTL just before, and the joined run took its figures as up to date.

============== ======= ======================= ======= ====== ====== =====
Unit           Cells   Macros                  Area    Setup  Hold   Run
                                               (um2)   slack  slack  time
                                                       (ps)   (ps)   (min)
============== ======= ======================= ======= ====== ====== =====
ugr_reset_sync 5       none                    1       +1,565 +16.2  0.3
ugr_regs       16,210  5 fakeregfile_128x64    3,589   +553   -5.6   1.2
ugr_intake     30,424  none                    4,372   +655   +17.2  1.9
ugr_track      14,466  4 fakeram7_256x256,     13,313  +1,063 +35.9  1.0
                       2 fakeregfile_64x64
ugr_sbuf       114,332 32 fakeram7_256x256,    105,739 +745   +35.9  5.0
                       1 fakeregfile_128x64,
                       9 fakeregfile_64x64
ugr_llr        55,847  none                    7,194   +874   +17.2  2.0
ugr_code       19,287  60 fakeregfile_128x64,  20,564  +1,014 -5.6   1.3
                       21 fakeram7_64x28
ugr_out        20,616  24 fakeregfile_128x64,  9,650   +844   -5.6   1.0
                       4 fakeregfile_32x46
ugr_xor        28,155  32 fakeregfile_128x64   12,424  +615   +35.9  1.2
ugr_cal        97,048  24 fakeram7_128x64,     22,066  +765   -5.6   7.5
                       12 fakeregfile_32x46
ugr_verify     160,703 none                    21,411  +569   +38.6  7.4
ugr_ms         451,831 160 fakeregfile_128x64, 119,004 +609   +38.5  15.7
                       78 fakeregfile_32x46,
                       65 fakeregfile_64x64
ugr_bf         912,506 40 fakeregfile_128x64,  128,390 +941   +17.2  27.4
                       32 fakeram7_128x64
ugr_seq        174,062 none                    23,002  +630   +16.5  13.0
============== ======= ======================= ======= ====== ====== =====

The smallest setup margins are those of ugr_regs, from ``apb_pwdata`` through the refusal check of
STRIPE_OPEN to ``regs_xor_open_valid``, and ugr_verify, from ``bf_verify_dec`` to
``verify_out_alloc_valid``. ugr_seq has +630 ps, from ``intake_abort_vec`` to
``seq_sbuf_read_valid``. The minimum delays do not enter synthesis or the setup check.

ugr_regs, ugr_code, ugr_out and ugr_cal have -5.6 ps of hold slack, each on an input that drives a
macro pin with no gate between (``llr_regs_table_req``, ``ms_code_layer_req``, ``seq_out_cmd`` and
``llr_cal_col``). The hold time of those macro pins is 50 ps, which is more than the minimum input
delay of 44.4 ps, and no hold repair runs before placement. In every other unit the worst hold
path runs from an input through one cell to an output or a register (+16.2 to +17.2 ps) or from a
register straight to an output (+35.9 to +38.6 ps). Hold is signed off after routing (chapter
Layout).

Whole design, results
~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=ugr_top`` on commit b344001 synthesized the 14 units, then the glue, which holds
one standard cell beside the unit instances, and joined them into one ``1_synth.odb``. The joined
netlist holds 2,095,493 cells, counted from its Verilog, of which 605 are macros (322
fakeregfile_128x64, 94 fakeregfile_32x46, 76 fakeregfile_64x64, 56 fakeram7_128x64, 36
fakeram7_256x256 and 21 fakeram7_64x28), with 490,719 um2 of cell and macro area before buffering.
These counts are the sums of the unit rows in Results and the glue, so no cell was lost in the join.

The joined netlist has no timing figure. ``syn/sta.tcl`` holds the whole design in one OpenROAD
process. On commit dd84add, whose units have the cell
counts of the table, that step was still running after 92 minutes at 9.4 GiB and was stopped, and
on the RTL of commit e1f0ec0 it was still running after 80 minutes at 9.3 GiB.

The best figure of the whole design is therefore the joined netlist of commit e1f0ec0, under the
former minimum port delays (222 ps at the inputs and none at the outputs), timed with
``syn/sta.tcl`` with its ``repair_design`` step left out (2.6 minutes at 9.3 GiB). That run is not
a make target, and its setup figures are not the specification's figure, which needs the buffering
step:

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +755       ``apb_pwdata`` through the refusal check of ugr_regs to ``apb_pready``
in to reg       +853       ``sense_tid`` through the read-table lookup of ugr_sbuf to a line slot
reg to out      +993       ``addr_q`` of ugr_regs through the read multiplexer to ``apb_prdata``
reg to reg      -2,022     ``valid_q`` of the ugr_ms phase 1 through an unbuffered net of fanout
                           90 to the write enables of its row RAMs (a slew of 4.7 ns)
==============  =========  ===================================================================

The negative register path is an unbuffered macro-pin net of the kind that the Method section
describes. In the ugr_ms unit run ``repair_design`` buffers it, and the unit meets 450 MHz. In the
same run, the worst register-to-register path from each unit to each other unit was reported
separately. Every such path has +880 ps or more, and the smallest is from the fetch index of the
ugr_ms issue window to the read address of the layer-list RAMs in ugr_code, which is again a
macro-pin net without buffers. Hold between units has not been timed in the joined design.

Worst paths
-----------

The tables give the worst setup path of each group at the slow corner. Register names are those of
the RTL. The tables of ugr_intake, ugr_regs, ugr_track, ugr_llr and ugr_out come from ``make synth
UNIT=<unit>`` on the present RTL of the unit (commit fca8906, and 078cabb for ugr_out), and their
slacks are those of Results. The other tables come from runs on earlier RTL, named in each, and the
present worst slack of those units is that of Results.

ugr_intake
~~~~~~~~~~

``make synth UNIT=ugr_intake`` on commit fca8906.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +655       ``regs_intake_chan_cmd`` (quiesce, abort) to ``req_ready``
in to reg       +791       ``regs_intake_chan_cmd`` to the bypass register of the refused-request
                           queue (``u_refused``)
reg to out      +1,136     ``intake_xor_bind`` to ``intake_xor_bind_valid``
reg to reg      +1,204     ``aborted_q`` to the read data register of the job field RAM
                           (``u_fields``)
==============  =========  ===================================================================

ugr_regs
~~~~~~~~

The RETRY and LLR slots and the RETRY shadow are held in two 1R1W RAMs (four and one
fakeregfile_128x64). The table is from ``make synth UNIT=ugr_regs`` on commit fca8906.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +553       ``apb_pwdata`` through the refusal check of STRIPE_OPEN to
                           ``regs_xor_open_valid``
reg to out      +950       the calibration address register of the APB block through the read
                           multiplexer to ``apb_prdata``
in to reg       +977       ``seq_regs_retry_valid`` to the read data register of an LLR shadow
reg to reg      +1,408     ``copy_q`` of the table copy to the read data register of an LLR
                           shadow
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

``make synth UNIT=ugr_llr`` on commit fca8906.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +874       ``sbuf_llr_soft_rsp_valid`` to ``llr_xor_rd_valid``
in to reg       +1,149     ``xor_llr_rd_data`` to ``llr_ms_col``
reg to out      +1,401     the register of ``llr_bf_pair_valid`` to its port
reg to reg      +1,424     the soft stage register ``soft_q`` to ``llr_ms_col``
==============  =========  ===================================================================

ugr_out
~~~~~~~

``make synth UNIT=ugr_out`` on commit 078cabb.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +844       ``seq_out_cmd_valid`` to ``out_regs_live_dec_valid``
in to reg       +1,038     ``seq_out_cmd_valid`` to a completion queue entry
reg to out      +1,128     write response pointer ``b_ptr_q`` to ``out_regs_live_dec_slot``
reg to reg      +1,487     ``aw_ptr_q`` to ``axi_awaddr``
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

``make synth UNIT=ugr_ms SYNTH_HIERARCHICAL=1 ABC_AREA=1`` on commit f914837. The unit has no path
from an input to an output. The chapter ugr_ms gives the runs of its modules alone.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
reg to reg      +592       ``window_q`` of the issue stage to ``token_s1_q`` of phase 1
reg to out      +1,109     the iteration count of a phase-2 verdict to ``ms_code_layer_valid``
in to reg       +1,121     ``verify_ms_dec_ready`` to the pins of a post-processing RAM macro
==============  =========  ===================================================================

ugr_track
~~~~~~~~~

``make synth UNIT=ugr_track`` on commit fca8906.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +1,063     ``seq_track_update_valid`` to ``track_seq_lookup_ready``, because an
                           update takes the history ahead of a lookup
in to reg       +1,182     ``seq_track_update_valid`` to the first operation register ``op_s1``
                           of the history
reg to reg      +1,254     a record macro of the estimator to ``obs_record_s3``
reg to out      +1,350     the clear walk flag ``walking`` of the history to
                           ``track_regs_clear_busy``
==============  =========  ===================================================================

ugr_bf
~~~~~~

The unit figure of Results is made hierarchically with the area script
(``SYNTH_HIERARCHICAL=1 ABC_AREA=1``), because the flat synthesis spends more than an hour in Yosys,
most of it in ABC, and a hierarchical run with the speed script did not finish the second decode
engine within 30 minutes. The table is from the flat ``make synth UNIT=ugr_bf`` on commit e1f0ec0, which has not been run
since.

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

The decode engine alone (``make synth UNIT=ugr_bf_dec SYN_F=rtl/ugr_bf.f``, speed script, on RTL
before commit e1f0ec0, 323,271 cells and +1,232 ps) has the slack below in each stage of its slot
pipeline, taken as the worst path into the registers that the stage writes. Stage 6 closes the loop
through the syndrome register that sets the flip delay, and it has more than half a period to
spare.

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

The load engine alone (``make synth UNIT=ugr_bf_load SYN_F=rtl/ugr_bf.f``, on the same RTL, 196,482
cells and +800 ps) has its worst register path in the sum of the syndrome weight groups (+1,098 ps)
and its worst port path from ``llr_bf_pair_valid`` to the page RAM write enable (+800 ps).

Paths between units
-------------------

``syn/sta.tcl`` also writes the worst slack of every port into ``ugr_synth_ports.rpt`` beside the
timing report. The slack of an output plus that of the input it drives, less the 1,111 ps that the
two port delays reserve, estimates the setup slack of the path between the two units. The estimate
leaves out the wires between units, and it checks a path that crosses three units, through the
input-to-output path of the middle one, only as two separate pairs. No estimate has been made on the
present RTL.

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

The figures below are from ``make synth UNIT=ugr_verify_xor`` on commit baded31 (190,839 cells, 32
fakeregfile_128x64), before the success bit of the verdict and under the former minimum input delay
of 222 ps, and the run has not been repeated since. The worst path of the wrapper is a crossing
path. Setup slack is +436.6 ps and hold slack +71.9 ps at the slow corner, so the
joined path meets 450 MHz.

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

The drain pins carry the quarter-period input delay, while the drains of ugr_bf and ugr_ms leave a
drain FIFO of flops, so the first row does not include the path inside those units.
