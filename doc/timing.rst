Timing
======

Every unit is synthesized on its own for ASAP7 by ``make synth`` and timed at the slow corner
against one clock of 2,222 ps (450 MHz). No unit misses 450 MHz after synthesis. The smallest margin
is the phase-2 stage of ugr_ms with +537 ps, and ugr_bf, timed whole, has +967 ps. The ugr_code and
ugr_verify rows were taken before the min-sum layer list and the statistics were added, and the
whole-unit ugr_ms row before its last two changes (a three-entry summary queue and the end of an
iteration at the last list entry). Those changes have been timed only in the two ugr_ms stages they
touch.

Method
------

``make synth UNIT=<unit>`` runs the OpenROAD flow scripts through synthesis with the configuration
and constraints in ``syn/`` and then ``syn/sta.tcl``. Synthesis reads the file list ``rtl/<unit>.f``
where one exists and ``rtl/ugr_top.f`` otherwise, elaborates with slang, maps to the RVT cells of
the slow corner (WC, SS libraries) with the flow's ABC speed script and leaves every array over
4,096 bits to the fakeram7 and fakeregfile macros that the RAM wrappers name. ``SYN_F`` names
another file list, and flow variables such as ``SYNTH_HIERARCHICAL`` and ``ABC_AREA`` pass through
to the flow.

The constraints are the same for every unit:

================================  ===============================================================
Constraint                        Value
================================  ===============================================================
clock ``clk``                     2,222 ps, ideal before placement
input delay, every input          555.5 ps maximum (a quarter period), 222.2 ps minimum
output delay, every output        555.5 ps maximum, 0 minimum
``rst_n``                         false path before placement, because the reset is not buffered
================================  ===============================================================

Each unit may therefore take three quarters of the period from a register to an output or from an
input to a register, and half the period from an input to an output. Paths between units are
estimated separately below.

Before the figure is taken, ``syn/sta.tcl`` runs ``repair_design -pre_placement``, which buffers
nets with high fanout and resizes their drivers. This is needed because Yosys leaves nets into macro
pins unbuffered. Without it, one adder output drives 108 write address pins of fakeregfile macros in
ugr_out (-295 ps) and another drives 128 in ugr_code (-222 ps), nets that placement would buffer in
any case. The figures include pin loads but no wire parasitics, and the clock is ideal. Paths are
reported in four groups: input to register, register to register, register to output and input to
output.

Results
-------

Cells are counted by Yosys after mapping, before buffering. Slack is the worst setup slack at the
slow corner. Hold slack at the slow corner is positive in every unit (54 ps or more). The run time
is that of the whole ``make synth`` on an eight-core machine shared with other jobs.

=========== ==================================== ======== ===================== ====== ======
Unit        ``make synth`` variables             Cells    Macros                Slack  Run
                                                                                (ps)   time
=========== ==================================== ======== ===================== ====== ======
ugr_intake  ``UNIT=ugr_intake``                  25,761   none                  +745   1 min
ugr_regs    ``UNIT=ugr_regs``                    13,547   5 fakeregfile_128x64  +730   7 min
ugr_seq     ``UNIT=ugr_seq``                     163,228  none                  +678   9 min
ugr_track   ``UNIT=ugr_track``                   16,789   32 fakeram7_128x64,   +924   4 min
                                                          2 fakeregfile_64x64
ugr_sbuf    ``UNIT=ugr_sbuf``                    140,707  256 fakeram7_128x64,  +765   6 min
                                                          1 fakeregfile_128x64,
                                                          9 fakeregfile_64x64
ugr_llr     ``UNIT=ugr_llr``                     6,197    none                  +1,134 1 min
ugr_out     ``UNIT=ugr_out``                     28,450   112 fakeregfile_32x46 +896   1 min
ugr_code    ``UNIT=ugr_code``                    21,787   27 fakeram7_64x21,    +1,029 2 min
                                                          128 fakeregfile_32x46
ugr_verify  ``UNIT=ugr_verify``                  127,834  none                  +929   8 min
ugr_bf      ``UNIT=ugr_bf``                      882,882  32 fakeram7_128x64,   +967   35 min
                                                          40 fakeregfile_128x64
ugr_bf      ``UNIT=ugr_bf``                      910,358  32 fakeram7_128x64,   +941   24 min
            ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``           40 fakeregfile_128x64
ugr_bf_load ``UNIT=ugr_bf_load``                 196,482  none                  +800   6 min
            ``SYN_F=rtl/ugr_bf.f``
ugr_bf_dec  ``UNIT=ugr_bf_dec``                  323,271  none                  +1,232 13 min
            ``SYN_F=rtl/ugr_bf.f``
ugr_ms      ``UNIT=ugr_ms``                      465,628  315 fakeregfile,      +607   45 min
            ``SYNTH_HIERARCHICAL=1 ABC_AREA=1``           three sizes
ugr_ms      ``UNIT=ugr_ms_phase2``               128,113  see ugr_ms            +537   n/a
            ``SYN_F=rtl/ugr_ms.f``
ugr_ms      ``UNIT=ugr_ms_issue``                7,292    none                  +547   n/a
            ``SYN_F=rtl/ugr_ms.f``
=========== ==================================== ======== ===================== ====== ======

Worst paths
-----------

The tables give the worst path of each group. Register names are those of the RTL.

ugr_intake
~~~~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +745       ``regs_intake_chan_cmd`` (quiesce, abort) through the accepting
                           mask and the round-robin grant to ``req_ready``
in to reg       +832       ``regs_epoch_valid`` through the admission decision, the queue pop
                           and the next read pointer to the head read of a channel queue
reg to out      +1,095     ``s1_req`` tag through the duplicate check to ``intake_regs_dup_tag``
reg to reg      +1,184     ``s1_req`` tag through the duplicate check to the tag table
==============  =========  ===================================================================

ugr_regs
~~~~~~~~

The RETRY and LLR slots and the RETRY shadow are held in two 1R1W RAMs (four and one
fakeregfile_128x64). With the tables in flops the unit had 123,679 cells, no macro and 16,993 um2
of area, and now it has 13,547 cells and five macros in 3,241 um2, of which the macros take
1,376 um2. Both figures are from ``make synth UNIT=ugr_regs``.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +730       ``apb_pwdata`` through the refusal check of the access phase to
                           ``apb_pready``
in to reg       +946       ``sbuf_regs_stale`` to the increment of its error counter
reg to out      +928       ``addr_q`` through the read multiplexer to ``apb_prdata``
reg to reg      +1,413     ``apb_state_q`` through the channel command decode to
                           ``regs_intake_chan_cmd``
==============  =========  ===================================================================

ugr_seq
~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +618       ``intake_abort_vec`` through the per-channel first-set pick of a
                           tag to cancel (64 tags) to the tag's cancel state ``cancel_q``
in to out       +709       ``intake_seq_flush`` through the read placement to
                           ``seq_sbuf_read_valid``
reg to out      +734       ``fire_tag`` of the read stage through the tag's read fields to
                           ``seq_sbuf_read``
reg to reg      +994       ``e1_tag_q`` through the tag decode to the escalation state
==============  =========  ===================================================================

ugr_sbuf
~~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +739       ``sense_tid`` of a first beat through the read-table lookup and the
                           packet classification to the line-slot control
in to out       +964       ``top_init_done`` to ``sense_tready``
reg to reg      +1,219     a port's ``row_tag`` through the map-ready lookup and the row grant
                           to the release-queue pop
reg to out      +1,296     ``in_packet`` of a port to ``sense_tready``
==============  =========  ===================================================================

ugr_llr
~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +1,134     ``regs_llr_erased_thresh`` through the erased compare to
                           ``llr_bf_count``
reg to reg      +1,369     chunk counts to the group sums
reg to out      +1,417     output registers to ``llr_bf_pair_valid``
==============  =========  ===================================================================

ugr_out
~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +896       ``seq_out_cmd_valid`` to ``out_regs_live_dec_valid``
in to reg       +1,068     ``seq_out_cmd_valid`` to a completion queue entry
reg to out      +1,141     write response pointer to ``out_regs_live_dec_slot``
reg to reg      +1,444     ``w_ptr_q`` through the output slot address to the write address
                           pins of the slot macros
==============  =========  ===================================================================

ugr_code
~~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +1,029     ``bf_code_load_req`` through the list address add to the read address
                           pins of the load engine's list macros
reg to reg      +1,211     ``init_col_q`` to the address pins of the CODE shadow macros
reg to out      +1,463     ``state_q`` to ``code_regs_shadow_ready``
==============  =========  ===================================================================

ugr_verify
~~~~~~~~~~

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to out       +929       ``bf_verify_dec_valid`` through the stream pick to
                           ``verify_code_valid``
reg to out      +995       ``s1_pair_q`` to ``verify_out_wr_valid``
in to reg       +1,040     ``code_verify_list`` shift through the rotator to ``r1_rotated_q``
reg to reg      +1,484     ``s1_pair_q`` to the first-word flag of the CRC
==============  =========  ===================================================================

ugr_bf
~~~~~~

A flat synthesis of the whole ugr_bf spends 20 of its 27 minutes in ABC, and its timing analysis
takes another 8 minutes. Hierarchical synthesis with the speed script maps the two decode engines
one after the other and is slower, and it had not finished the second engine after 30 minutes.
Hierarchical synthesis with the area script (``ABC_AREA=1``) finishes in 24 minutes with +941 ps,
26 ps less than the flat run, and is the quicker way to time the unit. The load engine and the
decode engine were also synthesized alone with the speed script. The table gives the flat run.

==============  =========  ===================================================================
Group           Slack      Path
==============  =========  ===================================================================
in to reg       +967       ``code_bf_load_list`` shift through the load engine's rotator to
                           ``rot_s3_q``
reg to reg      +1,082     the ones count written back by a decode engine to its corrected-bit
                           total
in to out       +1,090     ``llr_bf_pair`` pair index to ``bf_code_load_req``
reg to out      +1,205     ``pair_q`` of a decode engine to ``bf_code_dec_valid``
==============  =========  ===================================================================

The decode engine alone (speed script) has the slack below in each stage of its slot pipeline, taken
as the worst path into the registers that the stage writes. Stage 6 closes the loop through the
syndrome register that sets the flip delay, and it has more than half a period to spare.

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
worst port path is ``llr_bf_pair_valid`` to the page RAM write enable (+800 ps).

Paths between units
-------------------

``syn/sta.tcl`` also writes the worst slack of every port into ``ugr_synth_ports.rpt`` beside the
timing report. A path between two units is estimated by adding the slacks of an output and of the
input of the same name and taking away the 1,111 ps that the two port delays reserve. Over the 4,432
bit connections between the units, with ugr_bf from its flat synthesis, the worst estimate is
+775 ps, from ``intake_seq_flush`` through ugr_seq to the flush input of ugr_sbuf. The estimate
ignores wires between units, and it checks a path that crosses three units, through the
input-to-output path of the middle one, only as two separate pairs.

Placement
---------

Two units were placed with the flow's own place step and the same configuration, which repairs setup
by resizing and buffering, to see what wires take. ugr_intake, after detailed placement, has +435 ps
(+745 ps after synthesis), and its register to register slack falls from +1,184 to +726 ps. ugr_seq,
after global placement and resizing (its detailed placement did not finish within 30 minutes), has
+280 ps (+618 ps after synthesis), on a path from ``intake_abort_vec`` into the read issue stage.
Both still meet 450 MHz without a clock tree.

Not run
-------

Placement and routing of the units (``make pnr``), the fast corner and hold after clock tree
synthesis were not run. No timing exception is set other than the reset false path before
placement.

ugr_top has no synthesis figure. Because ugr_bf alone takes 35 minutes flat, the hierarchical run
with the area script was used (``make synth UNIT=ugr_top SYNTH_HIERARCHICAL=1 ABC_AREA=1``). On a
24 GiB machine shared with other jobs the out-of-memory killer stopped it after 75 minutes, while
ABC mapped the first decode engine of ugr_bf. The flat run was not tried.
