ugr_seq
=======

ugr_seq walks every admitted job through stages H, R, T and S. It keeps one context per tag, looks
the job up in the read-level history, issues reads on the four ``rd`` ports, feeds observations to the
valley estimator, claims soft slots, dispatches decodes to ugr_bf and ugr_ms, takes results and
verdicts, and hands each finished job to ugr_out. For stripe jobs it also marks the decodes of
members, sends exact rebuilds to ugr_xor and reports the end of every job with a role. Requests from
different jobs meet in four age arbiters (read, decode, soft slot and completion) that share one
64 x 64 age matrix.

Structure
---------

==================  =====================================================================
Module              Content
==================  =====================================================================
ugr_seq             admission, initial flush, read-end, result and verdict event stages,
                    timeout pulses to ugr_regs, instance wiring
ugr_seq_ctx         per-tag control state and its update from the events of each cycle
ugr_seq_read        read arbitration, issue pipeline, offsets of every stage, read ends,
                    cancels
ugr_seq_track       history lookups, observations and estimate requests
ugr_seq_slot        soft slot claims
ugr_seq_dispatch    decode dispatch to ugr_bf and ugr_ms, rebuild requests to ugr_xor
ugr_seq_stripe      stripe role and outcome of every tag, C check of targets at admission
ugr_seq_port        one channel: ``rd`` and ``rd_cancel`` registers, flush bookkeeping
ugr_seq_timer       sense and cancel timeouts
ugr_seq_cpl         completion arbitration, the ``seq_out_cmd`` record, calibrated flags,
                    history updates and statistics events
ugr_seq_age         age matrix (upper triangle, 2,016 flops)
ugr_seq_pick        oldest-first pick among up to 64 requesters
ugr_seq_pkg         phases, stages and helper functions of the unit
ugr_seq_chk         bound checker
==================  =====================================================================

Job state
---------

Each tag has a phase, held in flops so that the arbiters see all 64 jobs at once. Every event names
one tag and moves that tag's phase. Events of one cycle always name different tags, since a job
waits in exactly one phase and the ways out of a phase exclude each other.

==========  ==============================================================  ===================
Phase       Meaning                                                         Left by
==========  ==============================================================  ===================
IDLE        tag not admitted                                                admission
RD_WANT     waiting for a read (and in stage S for a soft slot)             read grant, abort
RD_PREP     granted, in the issue pipeline                                  port load, flush,
                                                                                abort
RD_PORT     read held at the ``rd`` port                                    ``rd`` handshake
RD_OUT      read outstanding                                                read end, flush
RD_END      read ended, waiting for the read-end stage                      read-end pick
ESC         in the read-end stage                                           next phase
DEC_WANT    waiting for a decoder or the rebuild port                       decode grant, abort
DEC_PREP    request held for ugr_bf, ugr_ms or ugr_xor                      handshake
DEC_RUN     decoding or rebuilding                                          result, or verdict
                                                                                of a rebuild
VERDICT     drained, waiting for the verifier                               verdict
CPL_WANT    finished, waiting for the completion pipeline                   completion grant
CPL_PREP    completion record held for ugr_out                              ``seq_out_cmd``
==========  ==============================================================  ===================

The other per-tag control fields are the channel, epoch slot and page type captured at admission,
the stage and retry row (the try count in stage T), the read generation, the steps, the final status,
the output slot, the sense_error flag, the state of the outstanding read's cancel and timeout, the
result of the last read end and the abort bit that decides its sense_error, the soft slot and whether
one is held, whether the job has given an observation, the calibrated flag, and four flags that hold
a read back until its offsets are known (lookup to send, lookup answer owed, estimate to ask for,
estimate answer owed). The stripe fields are the role and stripe slot from the request and five
flags: rebuild, stripe_error owed, drained, drained without converging, and stage S assisted. They
are packed vectors of at most 448 bits each. The wide fields live in
RAM wrappers written once per event and read by one pipeline each.

=============  ==============  =====================  =========================  ===============
RAM            Entries x bits  Written by             Read by                    Content
=============  ==============  =====================  =========================  ===============
address        64 x 29         admission              issue pipeline             die, plane,
                                                                                 block, page
age            64 x 10         admission              decode dispatch            admission age,
                                                                                 bucket
key            64 x 17         admission              history lookup             die, block,
                                                                                 page type
history        64 x 32         lookup answer          issue pipeline             stage-H offsets
estimate       64 x 32         estimate answer        issue pipeline             stage-T offsets
last read      64 x 32         issue pipeline         result stage               offsets of the
                                                                                 last read
epoch          64 x 16         admission              completion                 epoch number
die, block     64 x 15         admission              completion                 die, block
offsets        128 x 32        issue pipeline         completion                 read offsets
stats          64 x 24         result stage           completion                 iterations,
                                                                                 corrected bits
timer          64 x 20         timer sweep            timer sweep                visit count
=============  ==============  =====================  =========================  ===============

The offsets RAM holds two entries per tag. A read is written to the entry that does not hold the read
of the last decode, so that a later failed read never overwrites the offsets an UNCORRECTABLE job
must report.

Pipelines
---------

Each event source has its own stage, so every source can deliver one event per cycle.

==================  =======================================================================
Source              Handling
==================  =======================================================================
admission           writes the context, the RAMs and the age matrix in its cycle
read grant          registered pick, retry row request, address RAM read, port load after
                    ``RETRY_RD_LATENCY`` + 1 cycles, one grant per cycle over all channels
read end            up to four ``sbuf_seq_read_end`` and the flushes of a cycle mark tags
                    RD_END, and one tag per cycle, the lowest, is picked and escalated in the
                    next cycle
decode result       one stage for both decoders, escalated in the next cycle, with
                    ``seq_bf_result_ready`` high and ``seq_ms_result_ready`` low only while a
                    ugr_bf result is offered
verdict             registered, applied in the next cycle, ``seq_verify_verdict_ready`` held high
decode dispatch     pick, age RAM read, ``seq_bf_req`` or ``seq_ms_req`` register, one pick in
                    flight, and a decoder's jobs take part only while its register is empty
history lookup      pick, key RAM read, ``seq_track_lookup`` register, one lookup in flight
observation         result stage, last-read RAM read, ``seq_track_observe`` register
estimate request    pick, ``seq_track_est`` register, one request in flight
soft slot           oldest waiting job and lowest free slot, ``seq_sbuf_slot_claim`` register,
                    no claim in the cycle after a claim
completion          pick, RAM reads, ``seq_out_cmd`` register and, after a RETRY or SOFT
                    verdict, ``seq_track_update``; one command in flight
==================  =======================================================================

A read channel takes a grant only when its port is empty, no read for it is in the issue pipeline
and its last flush has returned, so a channel holds at most one read that the sequencer has not
accepted. A job takes part in the read arbitration only while its bit in ``sbuf_seq_plane_ready`` is
set, so that no page can land before the segment map of its tag is filled. The bit stays set from the
end of the fill to the release, which covers every read of the job, and a waiting cancel can also
hold the job back (section Reads, flushes and cancels). A job aborted while waiting for a read or a
decoder is masked from those arbiters and picked by the completion arbiter.

Offsets and soft slots
----------------------

Every admitted job is looked up in the history, and its read waits until the answer has been written
to the history RAM. A job entering stage T likewise waits for its estimate. A job that has given no
observation by then (its stage-H read failed and no retry row decoded) sends no estimate request and
reads at zero offsets, which is the estimate of a job without observations. Its estimate is asked
for only while no observation is in the pipeline, so ugr_track has taken the job's last observation
at least two cycles before the request. The first observation of a job carries ``first``, which is
normally the stage-H one.

A job aborted while one of these answers is owed completes once it has arrived, a few cycles later,
because the answer names the tag and would otherwise meet the tag's next job.

A job whose stage-T decode failed waits in RD_WANT for a soft slot. The slot arbiter grants the
lowest free slot to the oldest such job, and the strobe read follows at the offsets of stage T with
``2P`` strobes, the step of the job's epoch slot and page type, and ``to_soft`` set. The slot goes back
to ugr_sbuf through ugr_ms after the soft load, or with the tag's ``seq_sbuf_release``.

Reads, flushes and cancels
--------------------------

The generation of a tag advances when its read is placed at the port, and it is kept across jobs of
the tag. ``seq_sbuf_read`` is pulsed in that same cycle, one cycle before ``rd_valid`` rises, which
is at or before the ``rd`` handshake. The notice is given at the port load rather than at the
handshake because the four ports can take reads in the same cycle, while only the port load is held
to one per cycle. A read accepted by the sequencer ends with an ``sbuf_seq_read_end`` event while
the tag is RD_OUT. Ends for a tag in any other phase are late and ignored.

A flush (firmware's ``intake_seq_flush`` or the initial one when ``top_init_done`` first rises)
pulses ``seq_sbuf_flush`` in the same cycle and has these effects on the channel. A firmware flush
of a channel whose ``seq_regs_chan_synced`` is low is dropped, because ugr_sbuf tracks one owed
marker per channel and no read has gone out since the flush that owes it.

* Every RD_OUT read fails at once.
* A read held at the port is still sent ahead of the FLUSH request, and it ends failed when it is
  accepted.
* A read still in the issue pipeline is dropped without being sent and goes back to RD_WANT. It is
  not a failed read, so neither steps nor sense_error change.
* One FLUSH request is queued. ``seq_regs_chan_synced`` falls and rises again when its marker has
  returned, and ``seq_regs_flush_done`` pulses one cycle after the marker.

An abort drops a read that is still in the issue pipeline. The last stage tests the tag's bit of
``intake_abort_vec`` in the cycle of the port load, and a read of an aborted tag is not loaded. The
job goes back to RD_WANT without a change to its generation, steps, sense_error, cancel state or
``seq_sbuf_read``, and the completion arbiter then picks it as ABORTED. Its segments and any soft
slot are given back with ``seq_sbuf_release`` as for every other completion. The grant arbiter
already masks aborted tags, so no new read of the tag enters the pipeline. Because the vector shows
an abort in the cycle after the access cycle of the CHAN_ABORT write, a read of an aborted job is
loaded at the latest in the access cycle and first presented on ``rd`` at the latest in the cycle
after it. A read that reached the port by then is transferred and cancelled as an RD_OUT read.

A cancel is queued for an RD_OUT read whose tag is aborted or whose sense timeout fired. The
channel's ``rd_cancel`` register takes one at a time, the lowest such tag of the channel first, and
holds it until the sequencer takes it, also after its read has ended and after its job has
completed. Because the generation repeats every four reads of a tag, the read arbiter masks a tag
while the register of the tag's channel holds a cancel of that tag with the generation that its next
read would carry. That read is granted no earlier than the cycle after the sequencer takes the
cancel, so the cancel cannot end it. A read of the same id on another channel is not masked, because
its sequencer never sees the cancel. A taken cancel marks the tag's read as cancelled only when that
read is outstanding on the cancel's channel with the cancel's generation, so a cancel taken after its
read ended changes nothing.

Timeouts
--------

A sweep visits one tag per cycle, so each tag is visited every 64 cycles. The visit count of a tag
restarts at the first visit after its read (or cancel) was accepted, and the timeout fires at the
visit where the count reaches T x 16. The sense timeout therefore fires between T x 1,024 + 1 and
T x 1,024 + 64 cycles after the ``rd`` handshake, and the cancel timeout the same after the
``rd_cancel`` handshake. A sense timeout pulses ``seq_regs_sense_timeout`` and queues the cancel. The
read then fails when it ends, even if its last page arrives first. The sense timeout is armed only
while it has not fired, no cancel is queued for the read and the tag's bit of ``intake_abort_vec`` is
clear, so an abort stops it even while the cancel of the abort waits behind another cancel of the
channel. A cancel timeout pulses ``seq_regs_cancel_timeout`` for the channel once, and the job waits
until its read ends or the channel is flushed. Zero disables either timeout.

Escalation and completion
-------------------------

A failed read counts as a failed decode of its stage, except that a failed stage-T read is repeated at
the same offsets until ``T_READ_TRIES`` reads have failed and the job then completes UNCORRECTABLE,
and a failed strobe read completes the job UNCORRECTABLE. A read that timed out sets sense_error. Any
other failed read sets it unless its abort bit is set. That bit is sampled when the read ends, as the
table below shows, and each tag keeps it until the read-end stage takes the end, because a flush can
end many reads in one cycle while the stage takes one per cycle. The choice of ABORTED follows the
tag's bit of ``intake_abort_vec`` in the cycle in which the stage takes the end. A stage-T decode
that did not converge always leaves a complete stage-T page in the plane, so it moves the job on to
stage S.

=============================================  ==================================================
Failed read                                    Abort bit for sense_error
=============================================  ==================================================
failed end on ``sbuf_seq_read_end``            ``aborted`` of the end, which ugr_sbuf takes from
(malformed page, cancel marker), also in the   ``intake_abort_vec`` at the end beat
cycle of a flush
RD_OUT read ended by a flush, also when a      ``intake_abort_vec`` in the cycle of the flush
READ_OK end arrives in the same cycle
READ on ``rd`` in the cycle of the flush,      ``intake_abort_vec`` in the cycle of the flush
ending when it is taken
=============================================  ==================================================

=====================================  ==========================================================
Event                                  Next
=====================================  ==========================================================
read OK                                DEC_WANT, or ABORTED when the tag is aborted
read failed                            next stage, UNCORRECTABLE after the last, or ABORTED
result aborted                         ABORTED
result erased                          ERASED
result converged                       VERDICT, whatever the abort bit
result not converged                   next stage, UNCORRECTABLE after the last, or ABORTED
stage-S result of a member, not        VERDICT, whatever the abort bit
converged
verdict with ``success`` set           CLEAN or HARD in stage H (from the result's clean flag),
                                       RETRY in stages R and T, SOFT in stage S, PARITY for a
                                       rebuild
verdict with ``success`` clear         UNCORRECTABLE, output slot freed without a write
=====================================  ==========================================================

The verdict's ``success`` bit is set by ugr_verify only when the drain converged and syndrome and
CRC are both correct, so a drain that did not converge ends UNCORRECTABLE whatever the checks say.
ugr_seq reads no other field of the verdict to decide the status.

The completion command reports, for an ABORTED job, the steps so far and the offsets of its last read
issued with zero iterations and corrected bits. Every other job reports the offsets, iterations and
corrected bits of its last decode (an erased result counts as one), and zero when no decode ran.
``seq_sbuf_release`` pulses one cycle after the ``seq_out_cmd`` handshake of an admitted job, and
``seq_verify_stat`` one cycle after the handshake of every job, with the die and the reported status,
corrected bits and iterations. A job aborted before admission gets no release and reports the epoch
active at its completion command. After a RETRY or SOFT verdict the completion pipeline also sends
``seq_track_update`` with the reported offsets, and takes no new job until ugr_track has taken it.

Calibrated flag
~~~~~~~~~~~~~~~

When ugr_cal adds the counts of a sampled job to its histogram, it names the job in the cycle after
the verdict handshake, while ugr_seq holds that verdict in its verdict stage.

==============================  =====  ========================================================
Signal                          Dir    Use
==============================  =====  ========================================================
``cal_seq_calibrated_valid``    in     valid-only, the sample of the tag was added
``cal_seq_calibrated_tag``      in     tag of the calibrated job
==============================  =====  ========================================================

ugr_seq_cpl holds one calibrated bit per tag. Admission clears it and the pulse sets it. The
completion pipeline reads the bit with the other flags of the job, which it cannot pick before the
cycle after the verdict stage, so the command always carries a flag set by its own verdict. A job
past its verdict ignores aborts, so a calibrated job completes SOFT.

Stripes
-------

The role and stripe slot of every request are kept per tag from its admission, including a job that
was aborted or refused before admission, because every job with a role reports its end to ugr_xor.
A job with role NONE takes none of the paths below, and its requests carry zero in the stripe and
assist fields.

=========================  =====  ==============================================================
Signal                     Dir    Use
=========================  =====  ==============================================================
``xor_slot_status``        in     C of each slot for the check of targets, N for
                                  ``crc_zero_page``, failed count for the assist prior
``xor_seq_bound``          in     bound jobs, for ``crc_zero_page``
``xor_seq_check_*``        in     result of the member check, sets the tag's stripe_error
``seq_xor_end_*``          out    end of a job with a role, with ``break_slot``
``seq_xor_rebuild_*``      out    rebuild request of a target whose slot is ready with no failed
                                  member, with ``xor_seq_rebuild_ready`` as its ready
``seq_regs_stripe_error``  out    completion command with stripe_error
=========================  =====  ==============================================================

Members
~~~~~~~

Every decode request of a MEMBER or PARITY job carries ``stripe.member``, and ``crc_zero_page`` when
the job is PARITY, bound (``xor_seq_bound``) and the expected count N of its slot is even. Only the
stage-S request, which goes to ugr_ms, has ``drain_always`` set, because a stage-S decode is always
the last one. An earlier decode is the final one only when it converges, and it then drains as any
converged decode does. ugr_bf drains converged decodes only, and its request has no such flag.

The result of a decode that drains is the member's point of no return. From the result stage on, the
job is in VERDICT and no abort reaches it, as for a converged decode of any job. When the drain did
not converge, the verdict has ``success`` clear, so the job completes UNCORRECTABLE and the output
slot named in the verdict is freed without a write. ``xor_seq_check`` may come at any time before
the completion command, and a check with stripe_error sets the flag for the tag.

A member that ends ERASED, or UNCORRECTABLE because its last read failed, has no drain. Its
``seq_xor_end`` carries ``break_slot`` and its completion carries stripe_error. An ABORTED member
carries neither, since it was never checked.

Targets
~~~~~~~

Targets are sorted at admission.

=========================================  ====================================================
Admission                                  Handling
=========================================  ====================================================
``stripe_refused`` set                     CPL_WANT at once, UNCORRECTABLE with stripe_error,
                                           not admitted (no release, no live count, the epoch
                                           active at its completion command)
admitted TARGET whose C (of its epoch      CPL_WANT at once, UNCORRECTABLE with stripe_error,
slot) differs from ``cols`` of its slot    admitted, no read, released only when it reserved a
                                           plane (no ``rebuild``)
``rebuild`` set                            DEC_WANT, then ``seq_xor_rebuild``
any other admitted TARGET                  stages H, R, T and an assisted stage S
=========================================  ====================================================

``aborted`` takes precedence over ``stripe_refused``, and such a job completes ABORTED without
stripe_error. Jobs that complete without a read send no history lookup.

A rebuild takes part in the decode arbitration with its own request register. The request carries
the stripe slot, the epoch slot and the admission age. An abort that is visible while the rebuild
waits in DEC_WANT completes it ABORTED as any waiting job. Once the dispatch has picked it, the
request is loaded and presented on ``seq_xor_rebuild`` whatever the abort bit, because a presented
request cannot be withdrawn and the rebuild stream always ends in a verdict. A rebuild counts as
converged, so a verdict with both checks correct completes the job PARITY with its data written, and
any other UNCORRECTABLE. Both report zero corrected bits, iterations, steps and offsets. A rebuild
has no plane, so its completion sends no ``seq_sbuf_release``.

The stage-S request of any other admitted target carries ``assist`` with valid set, the stripe slot,
and ``prior`` = min(m, 4) - 1, where m is the failed count of the slot read when the request is
loaded. The slot is ready by then, so m no longer changes. A failed count of zero, which admission
never gives such a target, leaves ``assist`` clear. A completion of a job whose stage-S request was
sent with ``assist`` carries parity_assist, whatever its status.

Completion
~~~~~~~~~~

``seq_xor_end`` pulses in the cycle of the ``seq_out_cmd`` handshake of every job with a role, and
``seq_regs_stripe_error`` in the cycle of every handshake whose completion carries stripe_error. The
statistics event carries the status of the command, so a PARITY completion is counted as PARITY.

Bound checker
-------------

``ugr_seq_chk`` keeps its own state from the ports and checks the following properties.

* Ports stay closed before ``top_init_done``. ``rd``, ``rd_cancel``, ``seq_bf_req``, ``seq_ms_req``,
  ``seq_track_lookup``, ``seq_track_update``, ``seq_track_est`` and ``seq_out_cmd`` hold valid and
  payload until the handshake.
* A tag has at most one read outstanding, only while its job is live and admitted. Every read was
  announced on ``seq_sbuf_read`` before the sequencer took it, and its generation is one more than the
  tag's previous read.
* A FLUSH request carries zero in every other field.
* Every admitted job gets at most one completion command, never while a read, decode or verdict of it
  is pending, and the command carries the slot captured at admission.
* Decode requests carry the captured slot. Results and verdicts arrive only for jobs that expect them.
* ``seq_sbuf_release`` pulses exactly once per completed admitted job, one cycle after its command,
  and ``seq_verify_stat`` once per command with the command's fields and the die of the job.
* A soft slot is claimed only while ugr_sbuf shows it free, for a live admitted job, and never in two
  consecutive cycles. Lookups and estimate requests name live jobs, and an estimate request of a tag
  is never offered in the cycle of an observation of that tag or the cycle after it.
* A flush is passed on only while no marker is owed on its channel, and no flush marker arrives
  without a flush waiting for it.
* No read is placed at a port while its tag shows the abort, and no read of a tag is first presented
  on ``rd`` in a cycle after one in which ``intake_abort_vec`` showed the tag aborted.
* A cancel is first presented only for the last read taken of its tag, once for that read and from
  the second cycle after its handshake. No READ taken on the cancel's channel from the first
  presentation of a cancel to its handshake carries the cancel's id.
* A job that had no read taken when its abort became visible, or that was aborted before admission,
  gets no decode request and completes ABORTED. Jobs that never read (refused, mismatched and
  rebuild targets) are left out of the first case.
* A job whose decode drained, or whose rebuild was taken, never completes ABORTED. A drain that did
  not converge completes UNCORRECTABLE with its output slot freed and no data.
* A verdict of a drain that did not converge never has ``success`` set, and a member that had a
  verdict completes UNCORRECTABLE exactly when its verdict has ``success`` clear, which is when
  ugr_xor counts it as failed.
* Decode requests carry ``stripe.member`` for members only, ``drain_always`` only on the stage-S
  request of a member, ``crc_zero_page`` exactly for a bound PARITY job with an even N, and
  ``assist`` on every stage-S request of a target with the prior of its slot's failed count.
* ``seq_xor_rebuild`` is offered only for a live rebuild job, once, with its slots, and holds until
  its handshake. A rebuild job and any job that never reads gets no read and no decode.
* A refused target completes UNCORRECTABLE with stripe_error without admission, a mismatched target
  UNCORRECTABLE with stripe_error without an output slot, and PARITY comes only from a rebuild
  with its data and zero fields.
* stripe_error is never set on an ABORTED completion, always set after a check with stripe_error,
  and set only by a check, a refusal, a C mismatch or a member that ended without a drain.
  ``seq_regs_stripe_error`` pulses exactly with those handshakes, and parity_assist follows the
  assisted stage-S request.
* ``cal_seq_calibrated_valid`` comes only in the cycle after a verdict handshake with ``success``
  set and the same tag, and the calibrated flag of every completion command equals the checker's own
  record of those pulses since the job's admission.
* ``seq_xor_end`` pulses exactly with the command of every job with a role, so once per such job,
  and ``break_slot`` is set exactly for a member that ends, not aborted, without a drain.

Verification
------------

The unit is tested at the top level and, for its stripe paths, its cancels and the ends of flushed
reads, by the directed testbench ``tb_seq`` (``make test-bench-seq``, seeds 1 to 3, which change the
initial flop values and the backpressure). Simple models around the unit answer reads, lookups,
estimates, decodes, verdicts and rebuilds after fixed delays, the read ports, decoders and
completion port apply random backpressure, and the bound checker runs with them. The sequencer model
ends a read with a cancel marker when it takes a cancel of that read, ignores a cancel of a read
that has ended, drops the reads of a flushed channel and answers a FLUSH request after it is taken.
The bench checks the completion command, the end event, the release and the statistics event of
every job and the stripe fields of every decode and rebuild request, against expectations written
from the interface chapter, and that no READ is presented on a channel while that channel presents a
cancel of the same read id. The verdict model gives ``success`` only to a drain that converged and
passes, as ugr_verify does, so a ugr_seq that decided from the two check results alone would fail
tag 16. The calibration model raises ``cal_seq_calibrated_valid`` in the cycle after every
successful verdict of a job that had a ugr_ms request (tags 8 and 13), and the bench compares the
calibrated flag of every command and fails unless some job was calibrated.

=====  =============  ====================================================================
Tag    Role           Case and expected completion
=====  =============  ====================================================================
0      NONE           corrected at stage H, HARD, no end event
1      MEMBER         corrected at stage H, HARD, end event without ``break_slot``
2      MEMBER         stage-S decode not converged, drained, check with stripe_error,
                      aborted after its result: UNCORRECTABLE, slot freed, stripe_error
3      MEMBER         erased: ERASED, ``break_slot``, stripe_error
4      MEMBER         stage-T reads fail twice: UNCORRECTABLE, ``break_slot``,
                      stripe_error
5      TARGET         rebuild: PARITY with data, zero fields, no release
6      TARGET         rebuild with another C: UNCORRECTABLE, stripe_error, no read
7      TARGET         refused: UNCORRECTABLE, stripe_error, not admitted
8      TARGET         two failed members: stage-S request with prior 1, SOFT with
                      parity_assist
9      PARITY         bound, N even: ``crc_zero_page`` set, HARD
10     MEMBER         aborted before admission: ABORTED, no stripe_error
11     PARITY         stale, check with stripe_error: HARD with stripe_error
12     MEMBER         aborted soon after admission: ABORTED, no stripe_error
13     MEMBER         corrected at stage S, SOFT
14     TARGET         rebuild aborted while its request waits: PARITY
15     TARGET         rebuild verdict fails: UNCORRECTABLE, slot freed
16     MEMBER         stage-S decode not converged, drained, both checks correct:
                      UNCORRECTABLE, slot freed, no data
=====  =============  ====================================================================

When these jobs have completed, the bench runs the cases of cancels, flushes and aborts, all with
role NONE. The sense buffer model takes the abort bit of a read end at its end beat and can deliver
the end some cycles later, as ugr_sbuf does. For tags 17 to 21 the bench also checks that the
waiting cancel names the read it was sent for, and for tags 17, 18 and 21 that the later read in the
table carries its id.
Tags 17 to 20 run side by side on channels 1, 2, 3 and 0, each with its ``rd_cancel_ready`` held low,
and tag 21 follows them with CANCEL_TIMEOUT at 1. SENSE_TIMEOUT is 1 while these five run, and the
page type of tags 17 and 21 has two retry rows.

=====  ====================================================================================
Tag    Case and expected completion
=====  ====================================================================================
17     stage-H read timed out, its cancel waiting through both retry rows and stage T until
       the strobe read of stage S would carry its id, port opened 20 cycles after the soft
       slot claim: SOFT with sense_error and data
18     aborted with its cancel waiting: ABORTED. The tag then runs four one-read jobs, the
       port opening 30 cycles after the admission of the last: HARD without sense_error
19     aborted with its cancel waiting, read ended by its page, cancel taken 20 cycles after
       the completion: ABORTED without sense_error
20     as tag 19, with the read ended by a flush of channel 0
21     aborted on channel 2 with its cancel waiting: ABORTED. Three one-read jobs on channel
       3, then a fourth whose stage-H read carries the id of that cancel, goes out, times
       out and has its own cancel waiting. Channel 2 takes the old cancel 20 cycles later
       and channel 3 its own 1,300 cycles after that: RETRY with sense_error, and no cancel
       timeout
24-36  twelve reads outstanding on channel 0, or six each on channels 0 and 1, and a READ
       held at the port of channel 0, a flush of those channels and their abort visible
       1 to 16 cycles later (32 runs): ABORTED with sense_error
40     first page malformed on channel 1, the end reaching the unit 4 cycles after its
       beat, the abort visible from the cycle of the beat to 5 cycles after it (6 runs):
       ABORTED, with sense_error unless the abort was visible in the cycle of the beat
44-46  reads never answered on channel 2, ``rd_cancel_ready`` low, abort 100 cycles after
       the reads were taken, SENSE_TIMEOUT at 1, port opened 2,300 cycles later: no sense
       timeout, ABORTED without sense_error
=====  ====================================================================================

In ``make lint``, Verilator ``-Wall`` and slang ``-Wextra`` report nothing for ugr_seq with its
checker, with the waivers of ``rtl/lint`` applied. The Timing chapter gives the synthesis results of
the unit. In the run of ``make synth UNIT=ugr_seq`` on commit 2ad181b, the worst path into a register
runs from ``intake_abort_vec`` to the cancel state of the context, with +660 ps of setup slack.
``seq_xor_end_valid`` and ``seq_regs_stripe_error`` follow ``out_seq_cmd_ready`` through one gate,
which is the only path from an input to an output that the stripe logic adds and the path of the
worst hold slack.
