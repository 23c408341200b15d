Test plan
=========

Ugra-LDPC is tested in simulation against the transaction-level reference model, at two levels.
The hardest units (ugr_intake, ugr_regs, ugr_code, ugr_sbuf, ugr_track, ugr_bf, ugr_ms, ugr_verify,
ugr_out, the RAM wrappers and the reset synchronizer) have testbenches of their own. ugr_llr is
tested with ugr_sbuf in the sbuf testbench, and ugr_seq inside ugr_top. tb_selftest checks the
testbench models without the design (chapter Top-level testbench, section Running). The top-level tests drive every port of ``ugr_top`` with the models of the Top-level
testbench chapter and check every completion, every DRAM word and every read against the model,
apart from a few checks that the testbench derives from a rule of the specification.
SymbiYosys proves properties of the tag table and the epoch handover, some of them only to a
bounded depth (chapter Formal verification). The bound checkers of a unit run in every test that
contains it.

A feature is tested when a self-checking test exercises it and, where the event is not visible at
the ports, a cover point shows that it happened at the top level. The cover points are cover
properties in ``ugr_top_cover_chk``, which is bound into ``ugr_top``. Each is a plain boolean over
the internals of the design, sampled at the clock, and ``dv/coverage/cover_points.txt`` lists them.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Feature
     - Tests
     - Cover points
   * - request ports, tag table, duplicate tags and admission with a sense-buffer reservation
     - intake, top_dup_tag, top_full_buffer, top_soft_mixed, top_tag_handshake, top_full_tags,
       top_err_saturate
     - cov_sbuf_full
   * - hard read and bit-flipping decode with early stop
     - tb_bf, top_clean, top_hard, top_bf_pending_flip
     - cov_cpl_clean, cov_cpl_hard
   * - erased-page detection
     - tb_bf, sbuf, top_erased
     - cov_cpl_erased
   * - retry rows of the page type
     - top_retry_one, top_retry_many, top_uncorrectable
     - cov_cpl_retry, cov_cpl_uncorrectable
   * - read-level history and valley estimator (stage T)
     - track, top_history, top_history_lru, top_history_evict, top_history_order,
       top_history_clear
     - cov_history_hit, cov_history_evict, cov_stage_t_repeat
   * - soft reads with 2, 4 and 6 extra strobes, strobe merge and soft slots
     - sbuf, top_soft, top_soft_merge, top_soft_page_types, top_soft_fail_refill
     - cov_read_strobes_2, cov_read_strobes_4, cov_read_strobes_6, cov_sense_merge_four,
       cov_soft_slots_held
   * - layered min-sum decode (stage S)
     - tb_ms, top_soft, top_soft_throughput
     - cov_cpl_soft, cov_ms_scoreboard_stall
   * - syndrome recheck and CRC-32C
     - verify, top_bad_crc
     - cov_verify_miscorrection
   * - AXI4 writes and completion queues
     - tb_out, top_axi_error, top_xfer_multi, top_random, top_commit_cpl_hold
     -
   * - registers, shadow tables, code compile and epoch commit
     - regs, regs_code, code, top_commit, top_commit_rate, top_soft_commit, top_commit_code,
       top_commit_shadow, top_commit_cpl_hold, top_commit_error, top_retired_ahead,
       top_commit_ms_limit, top_epoch_wrap (make test-wrap and make regress, stopped by its time limit of one hour)
     - cov_commit_swap_live
   * - channel quiesce, abort and flush
     - top_abort, top_quiesce, top_flush, top_soft_abort, top_chan_meet, top_quiesce_abort,
       top_abort_enable, top_flush_live, top_chan_idle, top_abort_window, top_flush_abort
     - cov_cpl_aborted, cov_chan_abort_in_ms, cov_ms_abort_layer
   * - sense errors: stale, malformed and wrongly indexed pages, sense and cancel timeouts
     - sbuf, top_stale, top_malformed, top_sense_timeout, top_stale_after_reset, top_flush,
       top_soft_fail, top_soft_fail_refill, top_cancel_cross
     -
   * - per-die statistics
     - verify, regs, top_stats
     - cov_stats_read
   * - reset in traffic and an access in the first cycle after it
     - tb_bf, code, tb_ms, regs, track, verify, top_reset_traffic, top_reset_first_cycle
     -
   * - stripe parity recovery: exact rebuild, parity-assisted stage S, slot states, stripe errors
       and their counter
     - top_stripe_rebuild_odd, top_stripe_rebuild_even, top_stripe_assist_1, top_stripe_assist_2,
       top_stripe_parity_miscorrect_odd, top_stripe_parity_miscorrect_even, top_stripe_errors,
       top_stripe_reset, top_stripe_commit, top_stripe_rebuild4, top_stripe_rated,
       top_stripe_reopen, top_stripe_close, top_stripe_abort_target, top_stripe_abort_phases,
       top_stripe_dup_die, top_stripe_c_differs, top_stripe_open_bind, top_stripe_rebuild4_held,
       top_stripe_gen_wrap
     - cov_cpl_parity, cov_cpl_parity_assist, cov_cpl_stripe_error, cov_stripe_broken,
       cov_rebuild_slot_held, cov_rebuild_behind_decode, cov_rebuild_four_ready,
       cov_open_refused_bind, cov_open_refused_held
   * - online LLR calibration: sampling at K = 0, histogram bins, P and step record, CAL_SAMPLES,
       the fit at P = 1, 2 and 3 written into the LLR shadow and committed, aging, the calibrated
       flag, CAL_MIN, CAL_CLEAR and the refusals around an apply
     - top_cal_basic, top_cal_p1, top_cal_p2, top_cal_skewed, top_cal_aging, top_cal_errors,
       top_cal_throughput, tb_cal, tb_cal_gap
     - cov_cal_added, cov_cal_row_halved, cov_cal_row_skipped

The throughput and latency targets are measured by top_throughput, top_throughput_short_tr,
top_throughput_rated, top_latency, top_latency_soft, top_latency_soft_four, top_soft_throughput,
top_cal_throughput,
top_soft_long_tr, top_throughput_long and top_commit_rate_long (``make test-long``) and
top_commit_rate (chapter Top-level testbench, section
Measured targets). top_throughput_rated also checks that the model's decodes of its case average at
most three iterations, the condition of the hard-path targets. The scoreboard checks the
invariants in every top-level test. Each admitted tag completes once, each read carries the offsets
of one epoch, and each corrected codeword matches the model bit for bit.

Stripe parity recovery
----------------------

Each stripe test checks one group of rules of the Interface chapter (section Stripes). The data of
every rebuilt or assisted target is compared bit for bit with the model's image.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Test
   * - the XOR of N members is the target, for odd and even N, with members on all four channels,
       and the target completes PARITY without a read
     - top_stripe_rebuild_odd, top_stripe_rebuild_even
   * - with m failed members the target is decoded with the prior A[min(m, 4)], carries
       parity_assist, and succeeds where its plain decode fails in the model
     - top_stripe_assist_1, top_stripe_assist_2
   * - the CRC of a parity page is checked with the correction K exactly when N is even, so a
       parity page with the field of the other rule is a failed member and no rebuild follows
     - top_stripe_parity_miscorrect_odd, top_stripe_parity_miscorrect_even
   * - a target accepted before its members waits for them, a second target and a target for a
       free slot are refused without admission, and an ERASED member breaks the slot, whose target
       completes UNCORRECTABLE with stripe_error, counted in ERR_STRIPE
     - top_stripe_errors
   * - a closed slot frees its waiting target, STRIPE_OPEN is refused for a slot that is not free or
       has bound jobs live, a reopened slot advances its generation, a job of the old opening is
       stale, and a member that drains into a free slot carries stripe_error
     - top_stripe_close, top_stripe_reopen
   * - STRIPE_OPEN is refused in the cycle after the acceptance of a request bound to a slot that
       became free in that acceptance cycle, and an open accepted later does not count the request
     - top_stripe_open_bind
   * - STRIPE_OPEN is refused while a request of the generation that it would give waits at a
       request port, so requests held through 15 openings block the 16th, and once accepted they
       are stale and counted nowhere
     - top_stripe_gen_wrap
   * - an abort completes a waiting target ABORTED and frees its slot, a member is never aborted
       once its drain has begun, and firmware resubmits exactly the ABORTED members
     - top_stripe_abort_target, top_stripe_abort_phases
   * - a member whose die is already in the mask is not accumulated and carries stripe_error
     - top_stripe_dup_die
   * - a reset frees every slot and sets every generation to 0, and a stripe in flight at the reset
       is lost whole
     - top_stripe_reset
   * - a waiting target holds no live count, so commits every 9,000 cycles swap within 9,000
       cycles of their requests
     - top_stripe_commit
   * - members cost the hard path nothing, rebuilds included, and a single rebuild completes within
       1,500 cycles of its last member
     - top_stripe_rebuild4, top_stripe_rated
   * - four rebuilds ready together under rated hard traffic leave every hard codeword within
       1,500 cycles of its last beat, with one rebuild at a time in an output slot, so the k-th
       rebuild completes within k x 1,500 cycles
     - top_stripe_rebuild4_held
   * - a member whose C differs from that of the first accepted member breaks the slot and keeps its
       own status with stripe_error, a target whose slot is broken or whose C differs from the
       slot's completes UNCORRECTABLE with stripe_error and no read, and members of two epochs with
       the same C rebuild the target exactly
     - top_stripe_c_differs
   * - a drain that did not converge gives a verdict with ``success`` clear whatever its checks say,
       so a member whose stage-S decode drains unconverged with both checks correct is counted
       failed and completes UNCORRECTABLE (unit benches only, since the case generator cannot aim
       at such a member)
     - verify, tb_xor, seq

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Corner case
     - Test
     - Cover points
   * - a commit lands between a job's last retry and its first soft read
     - top_soft_commit
     - cov_commit_swap_live
   * - channel 2 is aborted with two of its jobs in ugr_ms and one sense page half landed
     - top_soft_abort
     - cov_chan_abort_in_ms, cov_ms_abort_layer, cov_cpl_aborted
   * - a decode converges to a valid codeword with a bad CRC
     - top_bad_crc, verify
     - cov_verify_miscorrection
   * - adjacent layers share a block column at pipeline depth
     - tb_ms, top_soft
     - cov_ms_scoreboard_stall
   * - a history entry is evicted mid-escalation while the sense buffer is full
     - top_history_evict
     - cov_history_evict, cov_sbuf_full
   * - a flush ends many reads of one or three channels in one cycle and an abort follows 1 to 36
       cycles later, so every ABORTED job keeps the sense_error of its failed read
     - top_flush_abort
     -
   * - RETIRED of epochs up to 32,768 ahead of the active one, and of the epoch a waiting commit
       will make active
     - top_retired_ahead
     -
   * - a page type at P = 1 or 2, whose regions with d above P never occur, is fitted with those
       entries 0 and the others checked against the model
     - top_cal_p1, top_cal_p2
     -
   * - rows fitted from pages of mostly zeros, after which pages of random data decode with them
     - top_cal_skewed
     -
   * - COMMIT, LLR shadow writes, CAL_APPLY and CAL_CLEAR during an apply, and CAL_APPLY during a
       commit copy, all refused without effect
     - top_cal_errors
     -
   * - the epoch number wraps from 65,535 to 0 while jobs of 65,535 are live
     - top_epoch_wrap (make test-wrap and make regress), which has not yet run to the end
     -
   * - a cancel waits at a stalled port while its job reads on until the strobe read carries the
       cancel's read id again
     - top_cancel_wrap
     -
   * - the cancel of an aborted job waits while later jobs of its tag read, until one of them reads
       under the cancel's read id
     - top_cancel_wrap_abort
     -
   * - a cancel is taken after its read has ended and its aborted job has completed
     - top_cancel_late_abort
     -
   * - a cancel is taken after CHAN_FLUSH has ended its read and its job has completed
     - top_cancel_late_flush
     -

Coverage
--------

Every simulation bench of ``make test`` is built with Verilator ``--coverage-line --coverage-user``,
so each run leaves a ``coverage.dat`` in its seed folder. ``make coverage`` reads the runs of the last
``make test`` (and runs it first when there is none), and ``dv/scripts/coverage.sh`` merges the data
with ``verilator_coverage``. ``COVERAGE_FLAGS=`` on the command line gives plain builds, whose runs
leave no data. A run that fails still contributes its data, and the report names it. The target
fails when a figure is under its target, a cover point is not hit, a run failed that
``dv/known_failing.txt`` does not list, or a run left no data. The figures cover seed 1 of the
top-level tests and every seed of the unit benches, which is what ``make test`` runs.

Only the shipped RTL counts, that is the files ``rtl/*.sv`` other than the bound checkers
(``*_chk.sv``) and the packages. The points of the testbenches, the macro models and the checkers
are dropped. A line counts as reached when any point on it was reached, as in the lcov file that
``verilator_coverage --write-info`` writes. A branch is one arm of an ``if`` or ``else``, a ``case``
item or one side of a conditional operator, as Verilator records it. Branches are read from the data
file, because the lcov file merges the arms of a line.

Each exclusion in ``dv/coverage/exclusions.txt`` names a file, a line range or a function, and the
reason. An exclusion that matches no point fails the target. Only code that cannot run in simulation
is excluded, which is the constant functions below. Verilator instruments them, but they run only
while the design is elaborated.

==================  ==============================  ============================================
File                Excluded functions              Reason
==================  ==============================  ============================================
ugr_verify_crc.sv   zero_step, state_masks,         constant functions that build the CRC masks
                    data_masks                      at elaboration
ugr_track_hist.sv   cleared_word                    constant function for the cleared set word
==================  ==============================  ============================================

Results
^^^^^^^

The run of ``.ci/run`` on commit f400b09 that the README gives measured the figures below over the 142
runs of ``make test`` that leave coverage data (the unit testbenches and tb_selftest on seeds 1 to 3
and the top-level tests on seed 1), the known failing top_latency_soft_cluster and top_stripe_commit included. Verilator records
one point per block of statements, so every line of a reached block counts as reached. The
generated default code table (``ugr_code_rom.sv``) is one such block of 728 lines. The macro choice
of the RAM wrappers is made in the package ``ugr_ram_pkg``, which coverage does not count. A hit
count is the number of cycles in which the cover property held.

=========  ======  ================================  ===========
Figure     Target  Measured                          make target
=========  ======  ================================  ===========
lines      90 %    99.7 % (6,299 of 6,315)           coverage
branches   90 %    99.2 % (3,304 of 3,330)           coverage
=========  ======  ================================  ===========

===========================  =====================================================================================  =======
Cover point                  Event                                                                                  Hits
===========================  =====================================================================================  =======
cov_cpl_clean                a CLEAN completion is taken                                                            112
cov_cpl_hard                 a HARD completion is taken                                                             3,806
cov_cpl_retry                a RETRY completion is taken                                                            199
cov_cpl_soft                 a SOFT completion is taken                                                             234
cov_cpl_uncorrectable        an UNCORRECTABLE completion is taken                                                   82
cov_cpl_erased               an ERASED completion is taken                                                          18
cov_cpl_aborted              an ABORTED completion is taken                                                         89
cov_cpl_parity               a PARITY completion is taken                                                           32
cov_read_strobes_2           a sequencer takes a read of 2 strobes                                                  83
cov_read_strobes_4           a sequencer takes a read of 4 strobes                                                  102
cov_read_strobes_6           a sequencer takes a read of 6 strobes                                                  110
cov_stage_t_repeat           a stage-T read is issued again after a failed one                                      3
cov_sense_merge_four         four sense ports take later-strobe beats in one cycle                                  1,434
cov_history_hit              a history lookup hits                                                                  29
cov_history_evict            an update evicts a valid entry of a full history set                                   8
cov_ms_scoreboard_stall      every entry of the ugr_ms issue window waits on a write                                70,298
cov_ms_abort_layer           ugr_ms stops an aborted decode at a layer boundary                                     2
cov_chan_abort_in_ms         a channel is aborted while ugr_ms holds one of its jobs                                1
cov_commit_swap_live         a commit swaps banks while old-epoch jobs are live                                     23
cov_soft_slots_held          all four soft slots are held                                                           294,763
cov_sbuf_full                the sense buffer has no room for a plane                                               401,593
cov_verify_miscorrection     ugr_verify fails a converged codeword                                                  51
cov_stats_read               a statistics counter is read over APB                                                  2,890
cov_cpl_parity_assist        a completion with parity_assist is taken                                               2
cov_cpl_stripe_error         a completion with stripe_error is taken                                                30
cov_stripe_broken            a stripe slot is broken                                                                24
cov_rebuild_slot_held        a rebuild waits while another rebuild holds an output slot                             1,404
cov_rebuild_behind_decode    a rebuild waits while a decoder drain is waiting                                       428
cov_rebuild_four_ready       ugr_xor holds four exact rebuilds, one streaming and three queued                      65
cov_open_refused_bind        a STRIPE_OPEN write is refused only because a request bound to its slot in that cycle  1
cov_open_refused_held        a STRIPE_OPEN write is refused only because a request of its next generation waits     1
cov_cal_added                a calibration sample is added and its job flagged calibrated                           107
cov_cal_row_halved           a histogram row is halved after an addition                                            16
cov_cal_row_skipped          an apply skips a row with a region below CAL_MIN                                       72
===========================  =====================================================================================  =======
