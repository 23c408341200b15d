ugr_intake
==========

``ugr_intake`` takes requests from the four channel ports into the 64-entry tag table, admits them
towards ``ugr_seq`` with a sense-buffer reservation, and keeps the enable, quiesce and abort state of
every channel.

Structure
---------

================  ===============================================================================
Part              Function
================  ===============================================================================
acceptance        round-robin over the ports whose channel accepts, at most one request per cycle
lookup stage      the accepted request is registered, its tag looked up and, unless it is a
                  duplicate, written into the tag table and the queues
tag table         per tag: in flight, admitted, abort, channel (flops) and request fields (RAM)
channel queues    one queue of tags per channel in acceptance order (``ugr_intake_queue``)
acceptance order  one channel id per waiting job in acceptance order over all channels
admission         decision from registered state, outputs registered one cycle later
================  ===============================================================================

===============  ===================  ========  =============================================
Storage          Wrapper              Size      Contents
===============  ===================  ========  =============================================
request fields   ugr_ram_1r1w         64 x 34   die, plane, block, page, ptype and bucket of
                                                each tag
channel queues   ugr_ram_1r1w, 4      64 x 6    tags, with the head read ahead every cycle
acceptance       flops                64 x 3    valid and channel per waiting job, a shift
order                                           list with the oldest job at position 0
tag state        flops                64 x 5    in flight, admitted, abort, channel
===============  ===================  ========  =============================================

Timing
------

=============  ==================================================================================
Cycle          Step
=============  ==================================================================================
t              request handshake on ``req_*``
t + 1          tag lookup. ``intake_regs_dup_tag`` pulses for a duplicate, otherwise the tag is
               in flight from the next cycle and the job joins its channel queue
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
non-aborted head. The checks are armed by ``ugr_chk_arm``, so they are off while ``rst_n`` is low and
until the first clock edge.

Verification
------------

The unit testbench ``dv/intake`` (``ugr_intake_tb``) runs 30,000 cycles of random requests with
frequent duplicate tags, random frees of admitted tags, channel commands, epoch changes and a small
sense-buffer pool, against its own model of the tag table. It checks the round-robin acceptance
cycle by cycle, duplicate reports, abort bits, channel state and idle, the flush pulse (half of the
flush commands name all four channels at once), aborted admissions cycle by cycle, the order and
fields of every admission, the captured epoch, the reservation size, and that a normal admission
that may go is never held more than 66 cycles.

=====================  =====  ==========================================
make target            Seeds  Result
=====================  =====  ==========================================
``test-bench-intake``  1 2 3  pass (2,650 to 2,970 admissions each)
=====================  =====  ==========================================

The unit runs in every top-level test, and the Formal verification chapter gives the SymbiYosys
proofs of its tag table.
