ugr_seq
=======

ugr_seq walks every admitted job through its escalation stages. It keeps one context per tag, issues
reads on the four ``rd`` ports, dispatches decodes to ugr_bf, takes results and verdicts, and hands
each finished job to ugr_out. Requests from different jobs meet in three age arbiters (read, decode
and completion) that share one 64 x 64 age matrix.

Only stages H and R are built. Stage H reads at zero offsets, and a job whose retry rows are exhausted,
or whose page type has none, completes UNCORRECTABLE after its last decode.

Structure
---------

==================  =====================================================================
Module              Content
==================  =====================================================================
ugr_seq             admission, initial flush, read-end, result and verdict event stages,
                    decode dispatch, instance wiring
ugr_seq_ctx         per-tag control state and its update from the events of each cycle
ugr_seq_read        read arbitration, issue pipeline, retry row fetch, read ends, cancels
ugr_seq_port        one channel: ``rd`` and ``rd_cancel`` registers, flush bookkeeping
ugr_seq_timer       sense and cancel timeouts
ugr_seq_cpl         completion arbitration and the ``seq_out_cmd`` record
ugr_seq_age         age matrix (upper triangle, 2,016 flops)
ugr_seq_pick        oldest-first pick among up to 64 requesters
ugr_seq_pkg         phases, stages and helper functions of the unit
ugr_seq_chk         bound checker
==================  =====================================================================

Job state
---------

Each tag has a phase, held in flops so that the arbiters see all 64 jobs at once. Every event names
one tag and moves that tag's phase. Events of one cycle always name different tags, since a job
waits in exactly one phase and each phase has one way out.

==========  ==============================================================  ===================
Phase       Meaning                                                         Left by
==========  ==============================================================  ===================
IDLE        tag not admitted                                                admission
RD_WANT     waiting for a read                                              read grant, abort
RD_PREP     granted, in the issue pipeline                                  port load, flush
RD_PORT     read held at the ``rd`` port                                    ``rd`` handshake
RD_OUT      read outstanding                                                read end, flush
RD_END      read ended, waiting for the read-end stage                      read-end pick
ESC         in the read-end stage                                           next phase
DEC_WANT    waiting for a decoder                                           decode grant, abort
DEC_PREP    decode request held for ugr_bf                                  ``seq_bf_req``
DEC_RUN     decoding                                                        result
VERDICT     converged, waiting for the verifier                             verdict
CPL_WANT    finished, waiting for the completion pipeline                   completion grant
CPL_PREP    completion record held for ugr_out                              ``seq_out_cmd``
==========  ==============================================================  ===================

The other per-tag control fields are the channel, epoch slot and page type captured at admission,
the stage and retry row, the read generation, the steps, the final status, the output slot, the
sense_error flag and the state of the outstanding read's cancel and timeout. They are packed vectors
of at most 448 bits each. The wide fields live in RAM wrappers written once per event and read by
one pipeline each.

=============  ==============  =====================  =========================  ===============
RAM            Entries x bits  Written by             Read by                    Content
=============  ==============  =====================  =========================  ===============
address        64 x 29         admission              issue pipeline             die, plane,
                                                                                 block, page
age            64 x 7          admission              decode dispatch            admission age
epoch          64 x 16         admission              completion                 epoch number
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
                    ``RETRY_RD_LATENCY`` + 1 cycles; one grant per cycle over all channels
read end            up to four ``sbuf_seq_read_end`` per cycle mark tags RD_END; one tag per
                    cycle is picked and escalated in the next cycle
decode result       registered, escalated in the next cycle; ``seq_bf_result_ready`` is high
verdict             registered, applied in the next cycle; ``seq_verify_verdict_ready`` is high
decode dispatch     pick, age RAM read, ``seq_bf_req`` register; one request in flight
completion          pick, RAM reads, ``seq_out_cmd`` register; one command in flight
==================  =======================================================================

A read channel takes a grant only when its port is empty, no read for it is in the issue pipeline
and its last flush has returned, so a channel holds at most one read that the sequencer has not
accepted. A job takes part in the read arbitration only while its bit in ``sbuf_seq_plane_ready`` is
set, so that no page can land before the segment map of its tag is filled. The bit stays set from the
end of the fill to the release, which covers every read of the job. A job aborted while waiting
for a read or a decoder is masked from those arbiters and picked by the completion arbiter.

Reads, flushes and cancels
--------------------------

The generation of a tag advances when its read is placed at the port, and it is kept across jobs of
the tag. ``seq_sbuf_read`` is pulsed in that same cycle, one cycle before ``rd_valid`` rises, which
is at or before the ``rd`` handshake (see Known issues). A read accepted by the sequencer ends with
an ``sbuf_seq_read_end`` event while the tag is RD_OUT. Ends for a tag in any other phase are late
and ignored.

A flush (firmware's ``intake_seq_flush`` or the initial one when ``top_init_done`` first rises)
pulses ``seq_sbuf_flush`` in the same cycle and has these effects on the channel.

* Every RD_OUT read fails at once.
* A read held at the port is still sent ahead of the FLUSH request and fails when it is accepted.
* A read still in the issue pipeline is dropped without being sent and goes back to RD_WANT. It is
  not a failed read, so neither steps nor sense_error change.
* One FLUSH request is queued per flush. ``seq_regs_chan_synced`` falls and rises again when every
  flush marker has returned, and ``seq_regs_flush_done`` pulses one cycle after each marker.

A cancel is queued for an RD_OUT read whose tag is aborted or whose sense timeout fired, at most one
per channel and cycle. A cancel accepted after its read ended names an old generation and changes
nothing.

Timeouts
--------

A sweep visits one tag per cycle, so each tag is visited every 64 cycles. The visit count of a tag
restarts at the first visit after its read (or cancel) was accepted, and the timeout fires at the
visit where the count reaches T x 16. The sense timeout therefore fires between T x 1,024 + 1 and
T x 1,024 + 64 cycles after the ``rd`` handshake, and the cancel timeout the same after the
``rd_cancel`` handshake. A sense timeout pulses ``seq_regs_sense_timeout`` and queues the cancel. The
read then fails when it ends, even if its last page arrives first. A cancel timeout pulses
``seq_regs_cancel_timeout`` for the channel once, and the job waits for a flush. Zero disables
either timeout.

Escalation and completion
-------------------------

A failed read sets sense_error and counts as a failed decode of its stage. The sense_error flag is not
set by the cancel of an aborted job unless that read had also timed out.

=====================================  ==========================================================
Event                                  Next
=====================================  ==========================================================
read OK                                DEC_WANT, or ABORTED when the tag is aborted
read failed                            next stage, UNCORRECTABLE after the last, or ABORTED
result aborted                         ABORTED
result erased                          ERASED
result converged                       VERDICT, whatever the abort bit
result not converged                   next stage, UNCORRECTABLE after the last, or ABORTED
verdict pass                           CLEAN or HARD in stage H (from the result's clean flag),
                                       RETRY in stage R
verdict fail                           UNCORRECTABLE, output slot freed without a write
=====================================  ==========================================================

The completion command reports, for an ABORTED job, the steps so far and the offsets of its last read
issued with zero iterations and corrected bits. Every other job reports the offsets, iterations and
corrected bits of its last decode (an erased result counts as one), and zero when no decode ran.
``seq_sbuf_release`` pulses one cycle after the ``seq_out_cmd`` handshake of an admitted job. A job
aborted before admission gets no release and reports the epoch active at its completion command.

Bound checker
-------------

``ugr_seq_chk`` keeps its own state from the ports and checks the following properties.

* Ports stay closed before ``top_init_done``. ``rd``, ``rd_cancel``, ``seq_bf_req`` and
  ``seq_out_cmd`` hold valid and payload until the handshake.
* A tag has at most one read outstanding, only while its job is live and admitted. Every read was
  announced on ``seq_sbuf_read`` before the sequencer took it, and its generation is one more than the
  tag's previous read.
* A FLUSH request carries zero in every other field.
* Every admitted job gets exactly one completion command, never while a read, decode or verdict of it
  is pending, and the command carries the slot captured at admission.
* Decode requests carry the captured slot. Results and verdicts arrive only for jobs that expect them.
* ``seq_sbuf_release`` pulses exactly once per completed admitted job, one cycle after its command.

Known issues
------------

* ``seq_sbuf_read`` is pulsed when the read is placed at the port, not in the ``rd`` handshake cycle
  that the microarchitecture chapter states. The four ports can take reads in the same cycle, so only
  the port load can be held to one per cycle. ugr_sbuf only needs the notice before the first beat.
* Stages T and S, the read-level history and soft slots are not built.

Verification
------------

The unit has no testbench of its own and is tested at the top level. Verilator ``-Wall`` and slang
``-Wextra`` report nothing for ugr_seq with its checker or for the ugr_seq files within the whole of
ugr_top, and Yosys elaborates the unit without latches, loops or bad nets. The top-level test
``clean`` on the case ``smoke`` completes all ten jobs (CLEAN, five HARD, RETRY, ERASED and two
UNCORRECTABLE) with every bound checker on, and passes once the image numbers of the expected
completions are divided by 129. As generated, the case gives word indices there, so the DRAM check
of every job with data fails. A scratch simulation with behavioural models of the
sequencers, ugr_sbuf, ugr_bf, ugr_verify and ugr_out also ran aborts before and after admission,
sense timeouts and a flush with a read outstanding. It is not part of the repository, and the cancel
timeout has not been simulated.
