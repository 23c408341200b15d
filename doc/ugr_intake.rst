ugr_intake
==========

``ugr_intake`` takes requests from the four channel ports into the 64-entry tag table, admits them
towards ``ugr_seq`` with a sense-buffer reservation, and keeps the enable, quiesce and abort state of
every channel. It also binds requests with a stripe role to their stripe slot in ``ugr_xor`` and holds
stripe targets back from admission until their slot is released.

Structure
---------

================  ===============================================================================
Part              Function
================  ===============================================================================
acceptance        round-robin over the ports whose channel accepts, at most one request per cycle
lookup stage      the accepted request is registered with the stripe slots as they were in the
                  acceptance cycle, its tag looked up and, unless it is a duplicate, written into
                  the tag table and the queues, and its stripe binding decided
tag table         per tag: in flight, admitted, abort, channel (flops) and request fields (RAM)
channel queues    one queue of tags per channel in acceptance order (``ugr_intake_queue``),
                  targets excluded
acceptance order  one channel id per waiting job in acceptance order over all channels, targets
                  excluded
target entries    one recorded target per stripe slot, with its tag, channel and abort state
refused queue     targets refused at the lookup stage, in acceptance order (``ugr_intake_queue``)
exit stage        one stripe job staged for the admission decision
admission         decision from registered state, outputs registered one cycle later
================  ===============================================================================

===============  ===================  ========  =============================================
Storage          Wrapper              Size      Contents
===============  ===================  ========  =============================================
request fields   ugr_ram_1r1w         64 x 42   die, plane, block, page, ptype, bucket and
                                                stripe of each tag
channel queues   ugr_ram_1r1w, 4      64 x 6    tags, with the head read ahead every cycle
refused queue    ugr_ram_1r1w         64 x 8    channel and tag of each refused target
acceptance       flops                64 x 3    valid and channel per waiting job, a shift
order                                           list with the oldest job at position 0
tag state        flops                64 x 5    in flight, admitted, abort, channel
slot view        flops                4 x 6     in use, target and generation of every slot,
                                                sampled at acceptance
target entries   flops                4 x 10    valid, tag, channel, abort
held slots       flops                4 x 1     a request of the last cycle names the next
                                                generation of the slot
exit stage       flops                1 x 12    valid, tag, channel, kind, abort
===============  ===================  ========  =============================================

Timing
------

=============  ==================================================================================
Cycle          Step
=============  ==================================================================================
t              request handshake on ``req_*``
t + 1          tag lookup. ``intake_regs_dup_tag`` pulses for a duplicate, otherwise the tag is
               in flight from the next cycle and the job joins its channel queue, or a target
               joins its slot entry or the refused queue. ``intake_xor_bind`` pulses for a
               bound job
t + 2          earliest admission decision for the job
decision + 1   ``intake_seq_admit_*``, ``intake_regs_admit_*`` and ``intake_sbuf_reserve_*``
=============  ==================================================================================

The admission outputs leave one cycle after the decision. The epoch reported with an admission is
``regs_epoch_active`` in that output cycle, which also carries the live-count pulse to ugr_regs, so
a commit swap can never fall between the capture and the count. Every legal code needs 19 segments
per plane, so the room found at the decision holds for the epoch taken a cycle later. A tag that is
freed on ``out_intake_tag_free`` in the cycle of an acceptance with the same tag still counts as in
flight, so that request is a duplicate. A request accepted in any later cycle takes the tag as new.

A port is not ready in the cycle in which a quiesce or abort command for its channel arrives, so no
request of a channel is accepted in the cycle of its abort or later, until the channel is enabled.
``intake_seq_flush`` repeats the flush command one cycle later.

Admission
---------

A job is admitted normally when the active epoch is valid and the general pool holds ceil(C / 8)
segments for the C of the active slot. Normal admissions follow the acceptance order over all four
channels exactly. The free count from ``ugr_sbuf`` shows a reservation in the second cycle after its
decision and is compared a cycle ahead for each slot, so a normal decision blocks the next two
decisions. Normal admissions therefore come at most once every three cycles. A normal admission
reserves the plane and counts a live job of the captured slot.

A waiting job whose abort bit is set leaves at once as an aborted admission, without an epoch,
without room in the pool, without a reservation and without a live count. Aborted jobs take
precedence over normal ones, the lowest channel first, one per cycle. Because an abort marks every
waiting job of its channel, the aborted jobs are always the oldest entries of that channel queue,
and a count per channel marks the queue head as aborted.

An abort leaves holes in the acceptance order where the aborted jobs were. Every cycle without a
normal admission closes the first hole, so the list never holds more than 64 entries. A hole at the
head delays the next normal admission by one cycle.

Stripes
-------

``xor_slot_status`` is sampled in the acceptance cycle for all four slots, so a request accepted in
the access cycle of a STRIPE_OPEN write sees the slot as it was before the open. The binding is decided
one cycle later at the lookup stage, and only for a request that is not a duplicate. A request with a
role is bound when the sampled slot is not free and its generation equals the request's. A bound
MEMBER or PARITY request pulses ``intake_xor_bind`` with its tag, role, slot and die (channel x 8 +
die) and then goes through the channel queue and admission as any job. Because the pulse comes in the
cycle after acceptance and ``ugr_xor`` shows it a cycle later, the live count of the slot includes the
job from the second cycle after its acceptance.

A bound TARGET is recorded when its slot has no target. The sampled view misses a target recorded in
the previous cycle, because ``ugr_xor`` shows a bind from the cycle after it. The entry of that target
is still valid at the next lookup, so the entry is checked together with the sampled target bit. A
recorded target pulses ``intake_xor_bind`` and waits in the entry of its slot, outside the channel
queues and the acceptance order, so the jobs accepted after it are admitted past it. It holds no
epoch, no plane and no live count while it waits. Every other TARGET (a second target of the opening,
a stale one, or one for a free slot) is refused. It does not bind, and it joins the refused queue.

``intake_regs_stripe_held`` has one flop per slot. A slot's bit is set in the cycle after any port
presents a request (``req_valid`` high, enabled or not, accepted or not) with role MEMBER, PARITY or
TARGET, that slot, and the slot's generation plus one, modulo 16. ``ugr_regs`` refuses a STRIPE_OPEN
of the slot whose access cycle sees the bit. The generation is compared in the cycle before the
access cycle. No open can change it there, because two APB access cycles are at least two cycles
apart.

A target leaves its entry when its slot state is ready, broken or free, or when its abort bit is set.
The first leaving entry, in slot order, or else the head of the refused queue, is loaded into the exit
stage. The stage is loaded only while it is empty, so the admission decision never feeds back into
this choice and stripe jobs leave at most once every two cycles. The outcome is decided from the slot
state in the cycle of the load.

=====================================  ==========================================================
Job in the exit stage                  Passed to ugr_seq
=====================================  ==========================================================
abort bit set                          ``aborted``, as a job aborted before admission
refused at lookup, or slot broken or   ``stripe_refused``, without reservation, epoch capture or
free                                   live count
slot ready, no failed member           ``rebuild``, with epoch capture and live count, without a
                                       reservation, when the epoch is valid
slot ready, failed members             admitted as any job, with reservation, epoch capture and
                                       live count, when there is room
=====================================  ==========================================================

A rebuild has no ``intake_sbuf_reserve_valid`` pulse rather than a pulse with zero segments. The
ugr_sbuf checker rejects a reservation of zero segments, ugr_sbuf ignores the release of a tag that
holds no reservation, and ugr_seq issues no read for a rebuild, so it never needs the tag's
``sbuf_seq_plane_ready`` bit. A job with ``stripe_refused`` set never has ``aborted`` set as well.

Aborted queue heads keep their precedence. A stripe job that needs a plane is taken next, ahead of
the normal head, so that a stream of normal admissions cannot keep it from room. It then blocks the
next two decisions as a normal admission does. Every other stripe job takes a cycle in which neither
an aborted head nor a normal job is admitted. Normal admissions keep their order and rate.

Channel state
-------------

==============  =========  ==========  =========
Command         enabled    quiescing   aborting
==============  =========  ==========  =========
reset           0          0           0
CHAN_ENABLE     1          0           0
CHAN_QUIESCE    0          1           unchanged
CHAN_ABORT      0          1           1
==============  =========  ==========  =========

A channel accepts requests only while enabled. It is idle when no tag of the channel is in flight and
no request of the channel is in the lookup stage. An abort sets, at the edge of the command cycle,
the abort bit of every tag of the channel in flight, including a request of the channel in the lookup
stage. An abort bit clears when its tag is freed.

``intake_abort_vec`` is the abort bits ORed with the command itself, so a tag already in the table
shows its abort in the cycle in which ``regs_intake_chan_cmd.abort_jobs`` is high, which is the cycle
after the access cycle of the CHAN_ABORT write. ugr_seq needs this cycle to hold back a read that
would otherwise reach ``rd`` too late. A request of the channel in the lookup stage shows its abort
one cycle later, which is early enough because it cannot have a read yet. Every path from the
command to the vector starts at the register of ``regs_intake_chan_cmd``, so no APB input reaches
``rd`` without a flop.

Checker
-------

``ugr_intake_chk`` is bound to ``ugr_intake``. It checks at most one acceptance and one admission per
cycle, ready only with valid, held requests on the ports, a tag allocated only when it is not in
flight, an admission only of a waiting tag that was not admitted before, frees only of admitted tags in
flight, abort and admitted bits only on tags in flight, the abort vector against its model in the cycle
of the command, room and a valid epoch for every reservation, the reservation, live count and admission
outputs agreeing, bounded queues and acceptance order, the aborted count within its queue, queue heads
that are waiting tags whose abort bit matches the aborted count, and normal admissions only of a
non-aborted head. For stripes it checks the bind pulse against the slot view that the checker samples
at acceptance, at most one target bind per opening, a bind for every bound target of a slot without
one, that a target takes a live count or a plane only once its slot is ready, broken or free, that
``stripe_refused`` and ``rebuild`` come only with TARGET requests, that no channel queue hands out a
target, that the live count and reservation follow the flags of the job, and that each bit of
``intake_regs_stripe_held`` equals, one cycle later, whether a port presented a request for the next
generation of the slot. The checks are armed by ``ugr_chk_arm``, so they are off while ``rst_n`` is low
and until the first clock edge.

Verification
------------

The unit testbench ``dv/intake`` (``ugr_intake_tb``) runs 30,000 cycles of random requests with
frequent duplicate tags, random frees of admitted tags, channel commands, epoch changes and a small
sense-buffer pool, against its own model of the tag table. It checks the round-robin acceptance
cycle by cycle, duplicate reports, abort bits, channel state and idle, the flush pulse (half of the
flush commands name all four channels at once), aborted admissions cycle by cycle, the order and
fields of every admission, the captured epoch, the reservation size, and that a normal admission
that may go is never held more than 66 cycles.

A model of the stripe slots drives ``xor_slot_status`` and shows every event one cycle later, as
``ugr_xor`` does. It opens free slots without live jobs and closes slots at most every second cycle,
as APB accesses come, makes open slots ready (with zero to three failed members) or broken, and frees
the slot of a target when its tag is freed. It counts bound jobs from the bind pulses of the unit.
About 45 % of the requests carry a role, and a quarter of those have a random generation. The
testbench decides binding and target recording itself from the status of the acceptance cycle and
checks every bind pulse. It checks each stripe job that leaves against the slot state that first
released it: the ``aborted``, ``stripe_refused`` and ``rebuild`` flags, the live count, the
reservation and the pool, and that a released target that needs no room leaves within 400 cycles.
Each seed must reach bound and stale jobs, second targets, normal admissions past a waiting target,
rebuilds, targets admitted with a plane, aborted waiting targets and targets released by a broken and
by a closed slot.

In every cycle in which the slot generations are those of the cycle before, as in any access cycle,
the testbench checks each bit of ``intake_regs_stripe_held`` against the requests that it presented
in the cycle before and the generation that the slot's next open gives. Each seed must see more than
20 slot cycles with a bit set (187 to 372 in the runs below). After the random run, a reset and a
directed sequence check the bits cycle by cycle: a request presented and not yet held, held at a
disabled port, accepted once its port is enabled, presented two cycles before only, presented and
accepted in one cycle, of the present or the second next generation, of role NONE, of another slot,
of slot generation 15 wrapping to 0, of an open slot, four ports naming one slot, and a held request
that names the next generation after its slot is reopened.

=====================  =====  ==========================================
make target            Seeds  Result
=====================  =====  ==========================================
``test-bench-intake``  1 2 3  pass (3,146 to 3,462 admissions each)
=====================  =====  ==========================================

=========  ====  ========  =======  ============  ===========  ========  =======  ======
Seed       Bind  Stale     Second   Recorded      Rebuild      Plane     Aborted  Broken,
                           target                                                 closed
=========  ====  ========  =======  ============  ===========  ========  =======  ======
1          387   973       109      118           36           36        9        29, 8
2          442   1,037     88       139           38           40        21       30, 10
3          387   934       88       119           37           30        12       35, 5
=========  ====  ========  =======  ============  ===========  ========  =======  ======

The unit runs in every top-level test, and the Formal verification chapter gives the SymbiYosys
proofs of its tag table. The unbounded proof ``intake_prove`` (harness ``ugr_intake_fv``) also follows
a watched target. It shows that a waiting target is held in exactly one place (the entry of its slot,
the refused queue or the exit stage) with the channel and abort state of the model, that no channel
queue holds it, and that it is admitted only with its slot ready, broken or free and after its own
bind. In that proof the slot status is free, except that a slot opens only from free and never while
the watched target is bound to it, which the live count of the slot guarantees.

The runs of ``intake_stripe`` (harness ``ugr_intake_stripe_fv``) check from reset that every target
is admitted only with its slot ready, broken or free and after its own bind, that a refused or aborted
job has no reservation and no live count, and that a rebuild has a live count without a reservation.
The slot status follows the same open rule, and requests use eight tags.

=====================  ===================================================  ==================
Run                    Requests                                             Method
=====================  ===================================================  ==================
intake_stripe_targets  targets only, which keeps the queues empty and lets  bounded, depth 13
                       the run go deeper
intake_stripe_mixed    any role                                             bounded, depth 9
intake_stripe_cover    any role. A rebuild, a target with a plane, and a    cover, depth 12
                       refused and an aborted recorded target are reached
=====================  ===================================================  ==================
