Design review
=============

Each row below is a fault shown on a concrete case. The first eleven rows are faults of the
architecture, each shown by working a case through it, and the eleventh holds two minor
corrections. The later rows are faults found in the RTL. A row gives the failing case, its
severity, the fix taken into the design (or the reason for none), the test or run that checks it,
and its result. Where no test shows the fault, the row says so. Tests are named as
``make test-bench-<name>`` runs them, and a run by its make target, so a figure in a row was
measured by the test named with it. The results are those of the last run of ``.ci/run`` that the
README gives (the top-level tests on seed 1 and the unit testbenches on three seeds), except where a
row names another run.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - One bit-flipping decode engine needs 219 cycles per codeword at three iterations against one
       arrival per 217.5 cycles, so the input queue grows without bound, and a codeword at the
       iteration limit delays every codeword behind it past 1,500 cycles.
     - critical
     - ugr_bf has one load engine and two decode engines, each two block columns per cycle, and a
       loaded codeword goes to whichever engine is free.
     - top_throughput (tR 2,000 to 3,000, with a case whose decodes average 3.04 iterations in the
       model, just above the condition of the target), top_throughput_rated (the same at 2.94, with
       the average checked), top_latency
     - pass, 0 stall cycles on every port and at most 1,065 cycles in top_throughput, 0 stall
       cycles and at most 1,057 cycles in top_throughput_rated (seed 1 in ``.ci/run`` and seeds 2
       and 3 in ``make regress``, both on commit f914837), at most 958 cycles behind the decode at
       the limit in top_latency
   * - Compiling a commit only after the old epoch retired, with the shadow locked meanwhile, refuses
       every second commit at one commit per 20 us and locks table writes for a whole job lifetime.
     - critical
     - Three table slots rotate through active, draining and staging. The copy and compile go into
       the staging slot at the request, the shadow is locked only during the copy, and the swap
       waits for the draining epoch to retire.
     - top_commit_rate (a commit every 9,000 cycles under the traffic of top_throughput), top_commit
       (a RETRY job of epoch 1 completes after epoch 2 has swapped in)
     - pass, throughput with commits 0.55 % higher than without in top_commit_rate
   * - Reserving a hard plane when a request enters the tag table caps the block at 45 jobs, so 64 in
       flight is never reached.
     - critical
     - A request is accepted into the tag table on a free tag and admitted later, oldest first, when
       a plane is free. The epoch is captured at admission.
     - top_full_buffer (64 jobs in flight while every read is held and the buffer is full),
       top_soft_mixed
     - pass
   * - The 2-bit read generation wraps after four aborts or timeouts of one tag, so a late page of an
       old read lands in a reused tag's plane and completes CLEAN with another page's data.
     - critical
     - Each read port has a cancel channel, every accepted read ends exactly once (last page or
       cancel marker), a tag keeps one read outstanding and is not freed before its read has ended,
       and a flush ends every read of a channel.
     - top_sense_timeout, top_cancel_cross (a timed-out read whose page lands while its cancel
       waits), top_abort, top_stale, top_reset_traffic
     - pass
   * - Planes and soft slots freed only at a decode verdict leak on ERASED, a failed strobe read, a
       timeout or an abort, and quiesce never reports idle.
     - critical
     - Every terminal transition releases the job's segments and soft slot after its queued line
       writes drain. Free, reserved and held segments add up to 768 and free plus held slots equal
       four, both as asserted invariants. The segment count has no formal proof.
     - sbuf, top_soft_fail (ERASED, a malformed strobe read, a stage-S timeout and a failed stage-T
       read) and top_soft_abort, each followed by a run that fills the buffer, top_soft_fail_refill
       (the same failures one at a time, each followed by a soft-slot check and a fill), and the
       ugr_sbuf_segment_count and ugr_sbuf_slot_count assertions in every test that contains ugr_sbuf
     - pass
   * - Soft planes in the general banks share a bank with the hard plane most of the time, so the
       soft load is slow and four ports merging strobes overload a bank.
     - major
     - Four soft slots get eight banks of their own, with the d bits of a column as one 512-bit word.
     - sbuf (four channels merging strobes with no tready-low cycle, soft load cycle count),
       top_soft_merge. The soft load cycle count is not measured in top_soft_throughput, because the
       load is not visible at the ports of ugr_top.
     - pass, 0 stall cycles on every port in top_soft_merge, a soft load of 149 columns in 155
       cycles (at most 163 beside hard reads) in sbuf
   * - Four pages landing together behind a decode at the iteration limit, with the soft decoder
       draining at one column per cycle, put the fourth codeword past 1,500 cycles.
     - major
     - Two decode engines and a two-column drain from every decoder. The ugr_bf chapter gives the
       decode time at the iteration limit, but no chapter states the worst-case latency as a
       function of the limit (a known issue in the README).
     - top_latency (no soft job), top_latency_soft (rated hard traffic while ugr_ms loads and
       drains), top_latency_soft_four (four pages behind a decode at the limit while ugr_ms drains a
       soft decode, whose writes come among theirs), top_latency_soft_cluster (eight decodes at
       the limit landing together)
     - pass, at most 958 cycles in top_latency, at most 841 cycles in top_latency_soft (1,056 and
       1,073 on seeds 2 and 3), and 518, 776, 905 and 1,034 cycles for the four in
       top_latency_soft_four on each of seeds 1 to 3, where the soft job's writes push the fourth
       back by 129 cycles. Seed 1 ran in ``.ci/run`` and seeds 2 and 3 in ``make regress``, both
       on commit f914837. top_latency_soft_cluster fails with 2,094
       cycles on seed 1 and up to 2,428 on seeds 2 and 3 (known issue). In it eight decodes at the
       limit land together, which lies outside the condition of the target.
   * - The ugr_bf load engine and decode engines share one copy of the column list, so they alternate
       and a pass takes twice as long.
     - major
     - ugr_code writes one copy of the column list per consumer, in parallel.
     - code (all four list ports read back to back at once), top_throughput
     - pass
   * - Holding a soft slot for the whole min-sum decode limits soft throughput when tR is long.
     - major
     - The soft slot is freed once the ugr_ms load has read it, and the hard plane is kept until the
       drain.
     - top_soft_throughput (16 soft jobs submitted at once, tR 2,000 to 3,000 cycles, fixed 10
       iterations), top_soft_long_tr (``make test-long``, 32 soft jobs at six strobes, tR 10,300,
       fixed 10 iterations), tb_ms (one slot release per load, after its last column). At tR 2,000
       to 3,000 four slots held through the decode would also keep ugr_ms busy, so only
       top_soft_long_tr runs where the fault appears. No RTL copy with the fault has been run.
     - pass, 4,378 cycles per codeword (3.37 Gb/s) in top_soft_throughput, and 4,376 to 4,377
       (3.37 Gb/s) in top_soft_long_tr on seeds 1 to 3 (seed 1 in ``make regress`` on commit
       f914837, seeds 2 and 3 in separate runs on the RTL of commit 3b00cdb, which commit f914837
       does not change)
   * - Live counts that end at the completion handshake let one stalled completion port hold up every
       commit.
     - major
     - A job stops being live when its completion is queued, after its last write response.
     - top_commit_cpl_hold (epoch 1 retires and epoch 3 swaps in while three completions of epoch
       1 wait at a held port), tb_out (one live-count release per job, other channels complete while
       one port is stalled)
     - pass
   * - A codeword was counted as 130 AXI beats, and the full-rate limit was stated with the page
       transfer added to tR.
     - minor
     - A codeword is written in 129 beats (eight data bursts of 16 beats and one metadata beat), and
       the full-rate limit is an upper bound on tR alone.
     - the scoreboard in every top-level test (each job writes each of its 129 words exactly once),
       tb_out. No chapter states the longest tR at which the hard path keeps full rate, and no test
       runs at it, because the throughput tests take tR up to 3,000 cycles.
     - pass for the beat count. The tR bound is neither stated nor tested.
   * - After a reset of the block alone, the sequencer still owes pages of reads issued before it.
       A new job with the same tag gets the same read id, and an old page passes its CRC, so the job
       completes CLEAN with another page's data.
     - critical
     - The read port carries a FLUSH request that the sequencer answers with a flush marker after
       everything older. The block flushes every channel when its initialization ends and after a
       firmware flush, and issues no read on a channel until the marker has returned.
     - top_stale_after_reset
     - pass
   * - The bit-flipping decoder stops on a zero syndrome while a flip is still on its way to the
       syndrome, so it hands a wrong codeword to the verifier, which calls it a miscorrection and
       ends a correctable job UNCORRECTABLE.
     - major
     - The stop rule requires a zero syndrome with no flip still pending, and the model states the
       same rule.
     - test_bf.py::test_stop_waits_for_flips_in_flight, tb_bf, top_bf_pending_flip
     - pass
   * - A stage-T read that fails leaves a shifted or stale hard plane, and stage S then uses it as the
       sign reference, so a recoverable page ends UNCORRECTABLE.
     - major
     - A failed stage-T read is repeated at the same offsets, up to two tries in all, and stage S
       starts only with a complete stage-T page.
     - top_history, top_soft_fail
     - pass
   * - A tag freed one cycle after its completion handshake makes a request that reuses it in the
       next cycle look like a duplicate, and it is dropped.
     - major
     - ugr_out frees tags with a per-tag vector in the handshake cycle itself.
     - tb_out, top_tag_handshake
     - pass
   * - A malformed strobe page that ended its read at once would let the tag's next read start while
       the sequencer still sends the remaining strobes of the old read.
     - major
     - A read ends only at the end of its last strobe page or at a cancel marker. A bad page marks the
       read failed.
     - sbuf, top_malformed, top_soft_fail (a malformed strobe read)
     - pass
   * - An abort whose waiting jobs queue behind another channel's oldest job, which is waiting for a
       plane, would not complete them at once.
     - minor
     - ugr_intake keeps one acceptance-order list and lets aborted jobs leave it first, since they
       need no plane.
     - intake
     - pass
   * - An admission decided in the cycle before a commit swap captured the old active epoch but was
       counted live a cycle later, after the swap, so for one cycle the old epoch read as retired while
       a job of it was being admitted.
     - major
     - ugr_intake takes the epoch in the cycle its admission outputs leave, the cycle that carries
       the live-count pulse to ugr_regs, so no swap falls between capture and count.
     - top_commit_rate_long (``make test-long``), intake, and the ugr_regs_admit_to_active assertion
       in every test that contains ugr_regs
     - pass, top_commit_rate_long in ``make regress`` on commit f914837
   * - Layered min-sum with 6-bit posteriors saturates a posterior at 31, which then no longer holds
       the check messages that are later subtracted from it. With compared magnitudes up to 15, a
       posterior stuck at -31 fell to -13 when four of its messages shrank, the next row saw Q of the
       wrong sign, and the decode walked from the codeword to nearly every bit wrong (0.25 to 1.2 %
       of codewords below the correction limit in ``make accuracy`` and ``make floor``).
     - major
     - Compared magnitudes are capped at 7, so five messages of at most 6 leave a saturated posterior
       at least 1 of its own sign. The posterior width is kept.
     - tb_ms (job 8 is the traced codeword, which fails on the earlier cap), ``make floor`` and
       ``make accuracy`` (outside CI)
     - tb_ms passes, ``make floor`` fails 0 of 10,000 codewords at each point, and
       ``make accuracy`` gives 92.0 %
   * - An admission made in the cycle of a commit swap reaches the live count one cycle late, so
       RETIRED and DRAIN showed the new draining epoch as retired for a cycle while a job of it was
       live.
     - major
     - ugr_regs adds the admission still on its way to the draining epoch's count, and RETIRED is
       computed from that count.
     - regs (reads in the swap cycle and the three after), ``make formal`` (epoch handover), the
       ugr_regs_retired_not_live assertion in every test that contains ugr_regs
     - pass, ``make formal`` on commit 3880b1e
   * - In-order issue of the layer list leaves ugr_ms about 1 % of margin on the soft-decode rate,
       because a read of a column whose write is still in the pipeline stalls the whole layer.
     - major
     - ugr_ms issues the entries of a layer out of order from a six-entry window, and the pending-write
       scoreboard stalls only when no window entry of the front layer is free of a hazard.
     - tb_ms (hazard codes with stalls counted and results still exact, cycles per codeword)
     - pass
   * - A CHAN_FLUSH written while the channel's flush marker is still owed sent a second FLUSH, but
       the sense buffer tracks one owed marker, so the second marker was never reported and the
       channel issued no read again until a block reset.
     - critical
     - ugr_seq passes a firmware flush on only while the channel is synced, so a flush written while
       a marker is owed is ignored and the channel syncs when that marker returns. Two assertions
       check that no flush reaches the sense buffer while one is owed.
     - top_flush, and the ugr_seq_chk_flush_single and ugr_sbuf_port_flush_single assertions in every
       test that contains ugr_seq or ugr_sbuf
     - pass on seeds 1 to 3 (seed 1 in ``.ci/run`` and seeds 2 and 3 in ``make regress``, both on
       commit f914837)

Stripe parity recovery
----------------------

The stripe parity recovery was worked through before design in the same way, with ordinary
operation, limits, errors and mode changes, and the budgets. Its five faults are below, with the
tests that cover them. The results are those of ``make test`` on the integration of the feature
(top-level tests on seed 1).

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - Slot 0 breaks on an ERASED member and its target completes, which frees the slot while two
       members of stripe A are still in flight. Firmware opens slot 0 for stripe B, a member of A
       drains first, the count reaches N and B's target completes PARITY with A's data. A target
       held at a disabled port binds to the next opening in the same way.
     - critical
     - Every request carries the generation that STRIPE_OPEN returned, and a job whose slot and
       generation do not both match the present opening is stale and never counted. An open is
       refused while any job bound to the slot is live.
     - top_stripe_reopen, top_stripe_close, top_stripe_open_bind (an open in the cycle after a
       binding acceptance), the formal runs xor_prove (stale jobs never counted) and tb_xor
     - pass, B's target PARITY with B's data, the old member stale with stripe_error.
       top_stripe_open_bind passes on seeds 1 to 3, seed 1 in ``.ci/run`` on commit baded31
   * - A member's non-converged drain has begun when its channel is aborted. It completes ABORTED
       although it was XORed in and counted, so a resubmission cancels it out and the count fills
       early, or no resubmission comes and the target waits for ever.
     - critical
     - The first pair of a member's drain is its point of no return. There the member is checked,
       counted and its die set in the slot's mask, and it completes with its real status. ABORTED
       always means not counted, and a second member of one die gets stripe_error.
     - top_stripe_abort_phases (waiting, reading, decoding and draining, then resubmission),
       top_stripe_dup_die, the assertions of ugr_seq_chk on the point of no return
     - pass, members aborted while waiting, reading or decoding complete ABORTED and are
       resubmitted, a draining member completes HARD
   * - A target admitted at once holds its epoch and a plane while a 31-member stripe lands, so a
       commit every 20 us cannot swap, and an ABORTED member keeps the epoch live without bound.
     - major
     - A target is recorded in its slot at acceptance and admitted only once its slot is ready,
       broken or free, so a waiting target holds no epoch, no plane and no live count.
     - top_stripe_commit (commits every 9,000 cycles while a 31-member stripe is pending, swap
       bound checked), top_stripe_abort_target, the formal runs intake_stripe_targets and
       intake_prove
     - top_stripe_commit fails its own swap bound of 9,000 cycles once (11,888), held by plain HARD
       jobs queued at the sense ports, never by the waiting target (README Known issues); the others
       pass
   * - Checking only the syndrome of the parity page lets a miscorrected parity page complete HARD
       with wrong data, and the target's rebuild then fails its CRC.
     - critical
     - The parity page's CRC is checked against its own bytes, XORed with K (the CRC-32C of 4,124
       zero bytes) when N is even.
     - top_stripe_parity_miscorrect_odd, top_stripe_parity_miscorrect_even, the model tests of K
       and of the parity rule, tb_verify
     - pass, each miscorrected parity page a failed member and its target parity-assisted
   * - Four exact rebuilds become ready together, take all four output slots of ugr_out ahead of
       hard codewords, and push a hard codeword to about 1,900 cycles after its last beat.
     - major
     - ugr_verify takes a rebuild after the ready hard codewords, unless it has waited 256 cycles,
       and at most one rebuild holds an output slot at a time.
     - top_stripe_rebuild4_held (four targets held until every slot is ready, then sent in one
       cycle under rated hard traffic), top_stripe_rebuild4, top_stripe_rated, tb_verify
     - pass. In top_stripe_rebuild4_held on seed 1, 0 stall cycles, hard codewords at most 1,216
       cycles, the four rebuilds 538 to 1,953 cycles after the release and 336 to 546 cycles
       apart, with ugr_xor holding all four at once (cover point cov_rebuild_four_ready). In top_stripe_rebuild4, hard codewords at most 988 cycles and rebuilds at most 181
       cycles after their last member, with a rebuild held behind another's output slot (cover
       point cov_rebuild_slot_held)

The miscorrected parity page of the two tests is not a bit-flipping miscorrection, which the code
makes too rare to find for a case. It is the true parity page XOR a codeword with zero user data and
K in its CRC field, so it decodes CLEAN and carries the CRC field of the other rule.

When four exact rebuilds are ready together, ugr_seq passes them to ugr_xor one dispatch at a time,
ugr_xor queues all four and streams one at a time, so ugr_verify sees a single rebuild input. A
rebuild starts ahead of a waiting decoder codeword only after 256 cycles of waiting, and only while
no other rebuild holds an output slot. That hold lasts until ugr_out has issued the read of the
rebuild's last column, which covers its stream (76 cycles at C = 149), its verdict and its 129
write beats. The next rebuild is offered only after that stream ends, and it must wait another 256
cycles before it may pass a decoder codeword. At the rated rate (one hard codeword per 217.5 cycles
over three decoder inputs) a hard codeword waits in ugr_verify for at most two older decoder
codewords and one rebuild, about 230 cycles, which is shorter than a rebuild hold, so no second
rebuild passes it. The rebuilds then add at most one stream in ugr_verify and the 129 beats of one
rebuild ahead of it on the AXI write channel, about 76 + 172 = 248 cycles at the 75 % W ready of the
rated tests. Added to the largest hard latency measured under rated traffic without rebuilds (1,071
cycles over 800 codewords), this gives about 1,320 cycles, inside the specification's 1,500. This
figure was worked out from the RTL and not measured at the top level. top_stripe_rebuild4 sends its
stripes at the start, and a run of its seed 1 with a cover of four rebuilds queued in ugr_xor before
the first starts did not hit that cover. A hard codeword that waits through a whole rebuild hold, for example for
an output slot while four pages land together and a rebuild holds the fourth slot, can be passed by
a second rebuild. That case was not worked out to a figure, and no test builds it. In tb_verify,
four rebuilds queued among pairs of hard codewords at the rated rate left a hard first pair waiting
at most 149 cycles on seeds 1 to 3, with never more than one rebuild in an output slot.

A read of ugr_xor, ugr_seq_stripe and ugr_regs_stripe, and of the stripe parts of ugr_intake,
ugr_verify and ugr_llr, found a gap in the fix of row 11. ugr_intake binds a request one cycle after
its acceptance, and the bind counts in the live count one cycle later still. A member accepted in the
cycle in which its slot's target ended was bound in the cycle after, when the slot read free with a
live count of zero, so a STRIPE_OPEN in that cycle was taken and the old member was counted in the
new opening. ugr_xor now shows a bind in its own cycle in the slot status, ugr_regs refuses an open on it, and the checkers of ugr_xor and
ugr_regs assert that no open meets a bind. The proof xor_prove now lets a bind reach a slot that
became free in its cycle, and passes. Without the refusal its induction fails on the assertion that
a bound job belongs to the present opening. tb_regs refuses an open in the cycle of a bind, and
top_stripe_open_bind places an open at the top level in the cycle after the acceptance of a request
bound to a slot that became free in that cycle. The same
read found two checker assertions that restated the design and could not fail, and they were
removed.

A request of a stripe held at a disabled port through 15 further openings of its slot carries the
generation that the sixteenth opening returns, because the generation has 4 bits. Once its channel
was enabled it bound to that opening, and a held target was rebuilt from another stripe and written
to DRAM with status PARITY. ugr_intake now flags, per slot, a request presented in the previous cycle
with the generation that the next open would give, and ugr_regs refuses that open (chapter
Interface, section Stripes). ``ugr_regs_chk`` asserts that no accepted open meets such a request and
``ugr_intake_chk`` that the flags follow the ports. The intake and register benches check the rule
and its boundary cycles, and top_stripe_gen_wrap holds a target and a member of one opening at
disabled ports through 15 openings, sees the sixteenth refused, and checks that both complete stale
and that the next opening rebuilds its own target. It failed before the change at the sixteenth open
and passes after it. Requests still held in a channel controller are firmware's responsibility.

A later read of ugr_xor found that it counted a member as failed only when its syndrome or CRC check
failed. A stage-S decode can stop at the iteration limit without converging while its final word is
a codeword with a correct CRC. ugr_seq completes such a member UNCORRECTABLE and writes nothing, but
ugr_xor counted it as a success. With every other member successful the slot became ready with no
failed member, and the target was rebuilt and completed PARITY where the chapter Interface, section
Stripes, and the reference model give one failed member and a parity-assisted decode. With other
failed members the prior was one step too low. ugr_seq now passes its per-tag flag of a drain that
did not converge to ugr_xor, and ugr_xor counted a member as failed unless its decode converged and
both checks passed. The success of a member was then decided in two places. The decoders now carry
their converged bit with every drained pair, and ugr_verify gives its verdict one success bit
(converged, syndrome good and CRC good) that ugr_seq and ugr_xor both read, so the per-tag flags
and their port are gone. ``ugr_verify_chk`` asserts how the bit is formed and ``ugr_seq_chk`` that
a drain that did not converge never succeeds. The directed cases of tb_xor and tb_seq for such a
member fail without the rule, and tb_verify drains words that did not converge but pass both checks.
The fault was found by reading the RTL and has not been reproduced in a top-level test. The same
review removed the drain of a non-converged ugr_bf decode, which ugr_top never requested because the
final decode of such a member is always the min-sum decode of stage S.

Online LLR calibration
----------------------

The online calibration was reviewed before its design on the same terms as the stripe parity
recovery, working ordinary operation, limits, errors, mode changes and the budgets. Rows 16 to 20
below are its findings, each fixed in the design. The results are those of the runs named in the
README for the calibration tests.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - A page type at P = 1 has strobes at plus and minus one step, so d is 0 or 1 and the regions
       with d of 2 or 3 stay empty. With any CAL_MIN every row of that page type is skipped, and
       with CAL_MIN of 0 an empty region meets both saturation rules, so calibration works only at
       P = 3.
     - major
     - Only the regions with d at most P count, the others are written as 0. CAL_MIN is at least
       1 and applies to the regions that can occur.
     - top_cal_p1, top_cal_p2 and top_cal_basic (P = 1, 2 and 3, every bin and every fitted row
       against the model), tb_cal, the model tests of the fit
     - pass, every bin and every fitted row equal to the model's at P = 1, 2 and 3, the
       regions with d above P written as 0
   * - Bins give P(bit given region), but the decoder needs P(region given 0) over P(region given
       1). On pages of mostly zeros every entry gains about 3.4 steps and the weak region of bit 1
       turns positive, so random-data pages fail near the limit after the commit.
     - critical
     - The fit subtracts the row's totals, LLR(r) = S x ((L(n0) - L(N0)) - (L(n1) - L(N1))).
     - top_cal_skewed (skewed pages calibrated, the fitted rows against the model, then soft
       decodes of random data on the committed rows), the model test of a skewed row
     - pass, the fitted rows equal to the model's and the later random-data decodes SOFT
       with the model's data
   * - The region memory was freed at the verdict, about ten cycles after the last pair, while the
       next load starts one cycle after it, so K = 0 sampled every other decode even without
       overlap.
     - major
     - The region memory is freed once the last pair has been read, and the counts wait for the
       verdict in flops, handed to the histogram port at the verdict. ``ugr_cal_chk`` asserts that
       the counts are free before the next sample's drain. Under continuous soft traffic ugr_ms's
       two posterior sets still make about every other decode a sample.
     - top_cal_throughput (soft throughput with calibration at K = 0 and the share sampled),
       tb_cal_gap (the next sample's drain in the cycle after a verdict), the assertion in every
       test
     - pass, 8 of 16 decodes sampled (share 0.50) at 4,377 cycles per codeword, 3.37
       Gb/s, and tb_cal_gap passes (it failed before the counts were handed over at the verdict)
   * - Additions happen in verdict order while the calibrated flags reach the testbench in
       completion order, behind each channel's port, so with a row one sample from 2^W the model
       and the design halve at different points.
     - major
     - Bins are compared only where no sample is in flight, the cases that halve a row run one
       sample at a time, and every fit is checked against the model of the bins read back just
       before CAL_APPLY.
     - top_cal_aging (W = 16, a row halved at every addition, one sample at a time), top_cal_basic
       and the other calibration tests (bins compared with no sample in flight), tb_cal
     - pass, every bin equal to the model's after each halving
   * - Rows measured at step 4 are fitted after firmware wrote step 3 into the shadow, and the
       commit publishes them together. A late job of the old epoch can also clear the rows and
       record the old step again.
     - major
     - CAL_APPLY skips a page type whose recorded P and step differ from its shadow LLR_CFG and
       reports it. A sample of an older epoch with other P or step is dropped. The recorded values
       are readable in CAL_RECORD.
     - tb_cal (samples of the active and of an older epoch with other P and step, applies with a
       shadow LLR_CFG that differs from the record), the model tests of the record rules
     - tb_cal passes on seeds 1 to 3. No top-level test changes the step by a commit with a
       sampled job of the old epoch live (README Known issues)

Findings of the code read
-------------------------

A read of ugr_out, ugr_code, ugr_track, the ugr_regs modules and ugr_pkg, with a repeated-code scan
of rtl/ and dv/, and an earlier read of the RTL and the checkers found faults of style and structure
that release 1.0 left in place. They have since been applied: one flop FIFO (ugr_fifo) and one drain
stream (ugr_drain) in place of the hand-written copies, one arming module (ugr_chk_arm) in every bound
checker, assertion names with the ``ugr_`` prefix, one register map in ugr_pkg that ugr_regs_apb decodes
and the register header is checked against, write enables of the layer-list RAMs held by flops rather
than gated by ``rst_n``, reset list, layer and history response fields, named widths and limits,
house-style names in the units the read named, the combinational paths and the ``irq`` timing of
ugr_out and ugr_regs in their chapters, per-file lint waivers with their reasons, one pass rule for
every simulation run and one reader of hexadecimal rows in the testbench. Each refactor is proved
equivalent to the code before it by eqy where the chapter Formal verification says so, and every
changed unit passed its own testbench and the top-level tests. The rows below remain.

======================================= ================================================================
Where                                   Finding
======================================= ================================================================
ugr_ms_post                             the frame table is a flop array rather than a RAM wrapper. The
                                        issue stage reads it in the cycle in which it picks the entry,
                                        so a wrapper with a registered read needs a pipeline stage and
                                        a new timing run, not a refactor
ugr_pkg                                 pairs of constants with one meaning remain (STAT_COUNTERS and
                                        UGR_STAT_COUNTERS, RETRY_ROWS_MAX and UGR_RETRY_CFG_ROWS_MAX, the
                                        width and stride of the bit-flipping thresholds), and the
                                        whole-file UNUSEDPARAM waiver stays because a unit build leaves
                                        most package parameters unused
ugr_intake, ugr_sbuf, ugr_sbuf_rd,      stage flops named ``s1_*`` rather than with the ``_sN`` suffix,
ugr_sbuf_soft_rd                        and a few flops without ``_q``
ugr_track_est                           the output flops keep their port names, without ``_q``
rtl/                                    about 57 % of the comments are short labels, against roughly
                                        three quarters in the house style
======================================= ================================================================
