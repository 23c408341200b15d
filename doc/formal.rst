Formal verification
===================

SymbiYosys proves the properties below of the tag table of ``ugr_intake``, of the epoch handover
of ``ugr_regs`` (``ugr_regs_epoch``) and of the stripe slots of ``ugr_xor``. The intake and epoch runs
are at full size with 64 tags, four channels, three slots and a 16-bit epoch, except the stripe runs
of ``ugr_intake``, which use 8 tags. The ``ugr_xor`` runs use 4 tags and 4 columns, and the ``ugr_cal`` runs 4 columns with the
histogram macros as black boxes. Where an induction closes, the
proof is unbounded. The properties that need the acceptance-order list or several admissions in a
row are checked from reset to a stated depth. ``make formal`` runs every task of every ``.sby`` file
in ``dv/formal``, two at a time unless ``FORMAL_JOBS`` sets another number, and prints one line per
task with its result and its method or depth. Each task has a time limit of 480 s, which
``FORMAL_TIMEOUT`` overrides. ``.ci/run`` sets 1,800 s, because it runs the proofs beside the tests
and a proof can then take longer than 480 s. An undecided or timed-out task fails the target.

Each harness ties the unit's ports to a model built from the same ports and checks the unit against
it with immediate assertions, the form that the Yosys front end takes. Every property is also written
as a concurrent assertion in ``ugr_intake_chk`` or ``ugr_regs_chk`` and runs in the unit testbenches.

Runs
----

=======================  ========================  ================================  ==============
Run                      Harness                   Method                            Units
=======================  ========================  ================================  ==============
epoch_prove              ``ugr_regs_epoch_fv``     unbounded, abc pdr                ugr_regs_epoch
                                                                                     (two copies)
epoch_cover              ``ugr_regs_epoch_fv``     cover, depth 16 from reset        ugr_regs_epoch
queue_prove              ``ugr_intake_queue_fv``   unbounded, 1-induction            ugr_intake_queue
intake_prove             ``ugr_intake_fv``         unbounded, 1-induction            ugr_intake
intake_epoch_order       ``ugr_intake_epoch_fv``   bounded, depth 9 from reset       ugr_intake,
                                                                                     ugr_regs_epoch
intake_epoch_progress    ``ugr_intake_epoch_fv``   bounded, depth 11 from reset      as above
intake_epoch_epoch       ``ugr_intake_epoch_fv``   bounded, depth 15 from reset      as above
intake_epoch_cover       ``ugr_intake_epoch_fv``   cover, depth 9 from reset         as above
intake_epoch_cover_swap  ``ugr_intake_epoch_fv``   cover, depth 11 from reset        as above
intake_stripe_targets    ``ugr_intake_stripe_fv``  bounded, depth 13 from reset      ugr_intake
intake_stripe_mixed      ``ugr_intake_stripe_fv``  bounded, depth 9 from reset       ugr_intake
intake_stripe_cover      ``ugr_intake_stripe_fv``  cover, depth 12 from reset        ugr_intake
xor_prove                ``ugr_xor_fv``            unbounded, 4-induction            ugr_xor
xor_cover                ``ugr_xor_fv``            cover, depth 12 from reset        ugr_xor
cal_prove                ``ugr_cal_fv``            unbounded, 4-induction            ugr_cal
cal_cover                ``ugr_cal_fv``            cover, depth 24 from reset        ugr_cal
=======================  ========================  ================================  ==============

The harness ``ugr_intake_epoch_fv`` is built with a different group of properties for each bounded
run, because the bounded check of all groups together takes several times longer than the three
apart. The inductions use the smtbmc engine (bitwuzla for ``ugr_intake``, yices for the queue), the
bounded runs use abc bmc3, and the covers smtbmc. ``.ci/run`` on commit baded31 passed all fourteen runs.

Epoch handover
--------------

A second copy of ``ugr_regs_epoch`` receives only the commit requests that arrive while the first is
idle, and every output of the two copies must agree, so a request during a busy commit changes
nothing. A model counts the live jobs per slot from the admission and completion pulses and follows
the commit sequence (copy and compile in either order, then the wait or the failure). Every property
below is proved without bound.

=================  ===========================================  ==============================
Property           Statement                                    Concurrent assertion
=================  ===========================================  ==============================
roles              the three slot roles are distinct and in     ugr_regs_roles_distinct,
                   range                                        ugr_regs_roles_in_range
epoch number       a swap steps the epoch by exactly one and    ugr_regs_epoch_step,
                   rotates the roles, and without a swap the    ugr_regs_epoch_stable,
                   epoch, its valid bit and the roles hold      ugr_regs_swap_rotates,
                                                                ugr_regs_drain_number
retire             a swap happens only while the commit waits   ugr_regs_swap_when_waiting,
                   and no job of the draining slot is live at   ugr_regs_swap_retired
                   the ports
staging            the staging slot never holds a live job      ugr_regs_staging_has_no_jobs,
                                                                ugr_regs_staging_idle
live counts        each count equals the model count one cycle  ugr_regs_live_counts,
                   later, so it never underflows and never      ugr_regs_live_bounded
                   passes 64
commit sequence    busy, copying and waiting follow the copy,   ugr_regs_commit_sequence,
                   the compile and its error, a failed compile  ugr_regs_error_keeps_epoch,
                   keeps the epoch, and the copy and compile    ugr_regs_commit_start,
                   start one cycle after an accepted request,   ugr_regs_compile_with_copy,
                   into the staging slot                        ugr_regs_copy_into_staging
second commit      a commit request while one is busy changes   ugr_regs_commit_refused_busy
                   nothing
swap progress      a waiting commit swaps by the second cycle   ugr_regs_swap_progress
                   after its draining epoch has emptied
retired            DRAIN counts a job whenever the draining     ugr_regs_drain_shows_live,
                   slot has one live at the ports, and          ugr_regs_retired_not_live
                   RETIRED never reads 1 for the active epoch
                   or for a draining epoch with a job live at
                   the ports, including one admitted in the
                   swap cycle
=================  ===========================================  ==============================

In simulation the second-commit property is checked at the APB port, as a COMMIT write while busy
that ends with ``apb_pslverr`` and starts nothing.

Tag table
---------

The model of the tag table takes every tag through free, waiting, live and done from the request,
admission, completion and free ports. The unbounded proof follows one tag, chosen by the solver and
then fixed, through the channel queues. The FIFO order of ``ugr_intake_queue`` is proved on its own
by following one pushed entry to its pop. Every property below is proved without bound.

=================  ===========================================  ==============================
Property           Statement                                    Concurrent assertion
=================  ===========================================  ==============================
table state        the in-flight, abort and channel state of    ugr_intake_table_model,
                   every tag matches the model                  ugr_intake_chan_model
allocation         a tag is allocated only when free, and a     ugr_intake_dup_rule,
                   tag freed in the cycle of the acceptance     ugr_intake_insert_rule,
                   still counts as in flight, so that request   ugr_intake_alloc_once
                   is a duplicate
duplicate          a duplicate writes nothing, and the job      ugr_intake_admit_fields
                   later leaves with the fields and channel it
                   was accepted with
acceptance         at most one acceptance per cycle, only on    ugr_intake_one_accept,
                   an enabled channel without a command for it  ugr_intake_accept_enabled
                   in that cycle
admission          at most one admission per cycle, and a tag   ugr_intake_one_admit,
                   is admitted once, only while waiting, with   ugr_intake_admit_waiting
                   its channel and the abort state of the
                   decision cycle
free               a tag is freed only while in flight and      ugr_intake_free_in_flight
                   admitted
nothing lost       a waiting tag sits in the queue of its       ugr_intake_queue_holds_waiting,
                   channel, once, at the entry it was written   ugr_intake_head_abort_bit
                   to, with the abort state of its place
queue order        a channel queue hands out its tags in the    ugr_intake_queue_order
                   order they were written
=================  ===========================================  ==============================

Admission with epochs
---------------------

This harness connects ``ugr_intake`` to ``ugr_regs_epoch`` as ``ugr_top`` does, so that the epochs,
the live counts and the slot sizes come from the real commit sequence. The properties are checked
from reset to the depth given.

=================  ===========================================  =====  ==========================
Property           Statement                                    Depth  Concurrent assertion
=================  ===========================================  =====  ==========================
order              normal admissions keep the acceptance order  9      ugr_intake_admit_order
                   over all channels (two watched tags)
acceptance         a request on an enabled channel is taken     11     ugr_intake_accept_progress
progress           within four cycles
admission          while a non-aborted job waits with a valid   11     ugr_intake_admit_progress
progress           epoch, enough free segments and no channel
                   command, a normal admission leaves within
                   three cycles plus one per aborted job
                   waiting when the wait began
age                admissions are numbered in order             11     ugr_intake_admit_age
epoch capture      a normal admission takes the epoch active    15     ugr_intake_admit_epoch,
                   in the cycle it is counted live, reserves           ugr_intake_admit_room
                   ceil(C / 8) segments for that slot, and the
                   pool holds them
live slots         no live job sits in the staging slot, and    15     ugr_regs_staging_idle,
                   none in the draining slot at a swap                 ugr_regs_swap_retired
=================  ===========================================  =====  ==========================

The covers reach a duplicate of a live tag, an aborted admission, the reuse of a freed tag, the older
of two waiting jobs admitted first and a normal admission that waits two cycles, all by step 8, and an
admission in the cycle of a swap at step 10.

Stripe slots
------------

The harness ``ugr_xor_fv`` constrains opens and binds as ugr_regs and ugr_intake make them and leaves
member drains, verdicts, completions, rebuild requests and assisted reads free. Invariants on the job
table, the live counts and the sealed flags carry the induction.

=================  ===========================================  ==============================
Property           Statement                                    Concurrent assertion
=================  ===========================================  ==============================
counted once       a watched member is counted at most once     ugr_xor_counted_once
                   per bind
stale              a verdict of a tag that is not bound         ugr_xor_stale_never_counted
                   changes no count
freed once         a slot is freed at most once per opening,    ugr_xor_freed_once,
                   and is free after an opening exactly when    ugr_xor_free_after_opening
                   it has been freed
rebuild            a rebuild is taken only for a slot that      ugr_xor_serve_sealed, on the
                   has been ready since its open                rebuild's reads only
=================  ===========================================  ==============================

The checker has no assertion of the rebuild rule at the request handshake, because the ready of that
handshake is built from the sealed flag and such an assertion could not fail.

The harness ``ugr_intake_stripe_fv`` follows a watched target through ugr_intake and proves to the
stated depths that a target is admitted only while its slot is ready, broken or free, that a waiting
target takes no reservation and no live count, and that a target is bound at most once per opening.
The unbounded ``intake_prove`` also follows a watched target, which is held in exactly one place and
admitted only with its slot ready, broken or closed, under the assumption that a slot opens only from
free and never while its bound target is in flight (the rule of STRIPE_OPEN in ugr_regs).

Assumptions
-----------

=========================================================  ======================================
Assumption                                                 Source
=========================================================  ======================================
reset is asserted in the first cycle only                  harness
a request holds its valid and payload until it is taken    Interface, Ports
``top_init_done`` never falls                              Microarchitecture, Conventions
at most one of enable, quiesce, abort and flush is         ugr_regs, Interrupts, counters and
commanded in a cycle                                       channels
a completion is queued only for a live job, at most one    Microarchitecture, Verification and
per cycle, and a tag is freed only after its completion    output
has been queued
the free segment count shows a reservation in the next     Microarchitecture, Admission
cycle, otherwise only grows, and never passes 768
``ugr_code`` reports a compile only during a commit copy,  Interface, Commit and epochs
with C from 145 to 149, and writes the slot settings with
its done pulse
an admission into ``ugr_regs_epoch`` comes with a valid    ugr_intake, Timing
epoch, names the active slot and leaves at most 64 jobs
live (epoch proof only)
a channel queue that holds 64 entries takes no push        see below
(intake proof only)
=========================================================  ======================================

In the unbounded ``ugr_intake`` proof the epoch, the code sizes and the free count are left free.

What is not proved
------------------

- That a queue holding 64 entries never takes a push. It holds because the waiting tags of a channel
  are distinct and a push needs a free tag, but that counting argument does not close by induction
  in reasonable time, so the unbounded intake proof assumes it. The bounded runs cannot reach 64
  entries. Simulation checks it with ``ugr_intake_queue_bounded``.
- Order, progress and epoch capture beyond the stated depths. The first normal admission leaves at
  about step 7, so the bounded runs see only a few admissions and never a full acceptance-order list.
- The acceptance-order list on its own (its holes and its bound of 64 entries).
- Channel quiesce, idle and flush, the APB decode and the tables of ``ugr_regs``. The RETIRED
  flag is proved in ``ugr_regs_epoch``, and the register read that returns it is checked in
  simulation.

Simulation of the assertions
----------------------------

=====================  =======  ======
make target            Seeds    Result
=====================  =======  ======
``test-bench-intake``  1 2 3    pass
``test-bench-regs``    1 2 3    pass
``test-bench-tb_xor``  1 2 3 4  pass
=====================  =======  ======

The results are those of the last run of ``.ci/run`` that the README gives.

Faults were planted by hand, one at a time, in a copy of the RTL, outside any make target. Each of
the following was found both by the formal runs and by the assertions in simulation:

- no check of the freed-tag bit at lookup;
- a lost queue bypass;
- normal admissions from the wrong channel;
- a field write on a duplicate;
- a swap that checks the live count of the active slot instead of the draining one.

Mutant equivalence
------------------

A mutant that survives its test is waived only when it is proved equivalent to the unmutated unit.
``dv/mutants/equiv.sh build/equiv <id>`` applies the row of the mutant table to a copy of its file
and runs eqy on the unit's file list, with the submodules that the mutant does not touch as black
boxes. Flops are matched by name, so every partition is proved with the state as free inputs, and
the proof holds without bound. An eqy run that does not end with every partition proved fails the
script.

=====  =========================================  ==================================================
Row    Fault                                      Result
=====  =========================================  ==================================================
M012   enable of the tag table entries of         equivalent, all 1,451 partitions proved by the sat
       ``ugr_intake`` forced to 1                 strategy
M027   one-bit pop of ``ugr_drain_fifo`` cast to  equivalent, run on ``ugr_drain_fifo`` alone in
       FIFO_COUNT_W - 1 bits instead of           about a minute
       FIFO_COUNT_W + 1 in the count sum
M028   clamp of an estimated offset in            equivalent, because at LEVEL_MIN the clamp and
       ``ugr_track_est`` taken at ``<=``          the pass-through both give -128
       LEVEL_MIN instead of ``<``
=====  =========================================  ==================================================

M012 and M027 are the two waived survivors. M028 is equivalent as well but stays listed as a known
survivor, because the waivers are limited to two. The partition counts of M027 and M028 were not
recorded. The three proofs are run by hand and are not part of ``make formal`` or CI.

M011, which compares the flush command of ``ugr_intake`` with all ones instead of zero, is not
equivalent, because it loses a flush of all four channels at once. Half of the flush commands of the
intake testbench name every channel, and the mutant fails that testbench.

Equivalence after a split
-------------------------

A module that is split without a change of behaviour is proved equivalent to its earlier version
with eqy. The earlier module is the gold design and the new hierarchy, flattened, is the gate. The
submodules that did not change are black boxes on both sides. After flattening, the flops of the new
submodule take their earlier names, so every flop is matched by name, each partition is proved with
the state as free inputs and the proof holds without bound. The run is made by hand from the
repository root and is not part of ``make formal`` or CI::

   mkdir -p build/regs_split
   git show ffe68d3:rtl/ugr_regs.sv >build/regs_split/ugr_regs.sv
   eqy -f -d build/regs_split/work dv/formal/regs_split.eqy

The run passes only when the log ends with ``DONE (PASS``. A fault planted in a copy of the gate (the
commit flag of the COMMIT decode forced to 0) made the same run fail.

==========================================  ======================  ===============================
Split                                       Gold                    Result
==========================================  ======================  ===============================
``ugr_regs`` into ``ugr_regs`` and          ``ugr_regs`` at         equivalent, all 278 partitions
``ugr_regs_apb``                            ffe68d3                 proved by the sat strategy
==========================================  ======================  ===============================

The explicit flop enables and named widths of ``ugr_code``, ``ugr_verify``, ``ugr_bf_dec``,
``ugr_ms_load`` and ``ugr_out`` are proved equivalent to their versions at 8dacb1e in the same way,
and those of ``ugr_ms_phase1`` are compared in the same way without a decision (table below). There
is one eqy file per unit (``dv/formal/style_<unit>.eqy``), with the hierarchy of the unit kept and
the RAM wrappers and ``ugr_code_rom`` as black boxes. Each enable takes in every flag that its flops
load, so a disabled flop would have loaded its own value and all flops are matched by name. The
exception is the first walk stage of ``ugr_code_compile`` and ``ugr_code_layers``, whose column now
holds while the stage is idle. Its column, its valid bit and the nets built from them are left
unmatched, and the partitions that read them are proved by the sat strategy with an induction depth
of 4. The sat strategy also goes first for ``ugr_verify``, whose partitions are many and small, and
abc pdr goes first for the other units, because it merges the equal logic of both sides before it
searches. A partition left open by the first strategy is passed to the second. Each config gives its
gold commit in its first line (``# base: 8dacb1e``). ``dv/formal/equiv.sh`` takes ``rtl/`` of that
commit from git into ``build/equiv/8dacb1e``, runs the proofs it is given one after another
(``dv/formal/equiv.sh style_code style_verify style_out``), prints the partitions proved per module
and fails unless every partition is proved. It is run by hand from the repository root and is not
part of ``make formal`` or CI.

==================  ==========================================================================
Unit                Result
==================  ==========================================================================
``ugr_code``        equivalent, 185 partitions proved (60 in ugr_code, 52 in ugr_code_compile,
                    64 in ugr_code_layers and 9 in ugr_code_lists)
``ugr_verify``      equivalent, 757 partitions proved
``ugr_out``         equivalent, 143 partitions proved
``ugr_ms_load``     equivalent, 38 partitions proved
``ugr_bf_dec``      equivalent, 77 partitions proved, with a time limit of 3,600 s (a first run
                    with a shorter limit was stopped with 46 proved)
``ugr_ms_phase1``   not decided by eqy (abc pdr timed out on ``row_s2_q``); the change only splits
                    declarations, and Yosys writes the same netlist for both versions
==================  ==========================================================================

The ugr_ms_phase1 comparison reads each version with ``read_slang --keep-hierarchy``, the RAM
wrappers as black boxes, runs ``proc`` and ``opt_clean -purge`` and compares the output of
``write_verilog -noattr`` as text. It was run by hand and is not scripted.

Equivalence of the refactors after release 1.0
----------------------------------------------

The refactors made after release 1.0 (the shared FIFO and drain stream, the register map read from
the package, the checker arming, the renames and named widths) are proved against commit 3e0a2b2 in
the same way, one config per unit (``dv/formal/equiv_<name>.eqy``, each naming ``# base: 3e0a2b2``),
run by hand with ``dv/formal/equiv.sh <name>``. The changes of behaviour are kept out of these proofs:
the refusal of a min-sum limit of 0, the compile skip, CHAN_IDLE on every quiesce or abort of an idle
channel, the abort of a READ in the issue pipeline, the reset of the list, layer and history response
fields, the reset of the drain's landing register in ugr_ms and the enable flops of the layer-list
writes. Each of these is covered by the unit and top-level tests named in the chapter Test plan. The
results below were taken on the branches of each unit before they were merged and have not been run
again. A unit whose ports changed later no longer matches its base, so its config fails to combine
on the present RTL (``sbuf_port``, whose read end carries an abort bit since commit 19a2ca0).

=====================  =========================================================================
Proof                  Result
=====================  =========================================================================
``regs``               equivalent, 369 of 369 partitions
``code``               equivalent, 225 of 225 partitions
``out``                equivalent, 123 of 123 partitions
``track``              equivalent, 62 of 62 partitions, ugr_track_hist as a black box (129 of 129
                       with it, before the reset of its response fields)
``track_hist``         equivalent, 51 of 51 partitions, the response output left out on both sides
``bf``                 equivalent, 80 of 80 partitions, submodules as black boxes
``drain_bf``           equivalent, 21 of 21 partitions
``drain_ms``           20 of 21 partitions; ``inflight_place_q`` differs by its new reset
``drain_ms_run``       equivalent, 22 of 22 partitions, the same proof with ``rst_n`` held high
``ms``                 49 of 50 partitions; ``post_wr_data`` (unchanged logic) open when its sat
                       run was stopped after about 10 minutes
``ms_phase2``          43 of 46 partitions; ``post_p2_q``, ``summary_q`` and ``summary_head`` timed
                       out on a loaded machine. The new file maps back to the old one line for line
                       under the renamed stage suffixes, apart from comments
``verify``             equivalent, 146 of 146 partitions, flattened
nine others            equivalent, every partition proved: ``sbuf_rd``, ``sbuf_soft_rd``,
                       ``sbuf_fifo``, ``sbuf_freelist``, ``sbuf_port``, ``sbuf_segs``, ``llr``,
                       ``seq_slot`` and ``seq_cpl``
=====================  =========================================================================
