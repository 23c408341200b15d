ugr_xor
=======

ugr_xor holds the four stripe slots of the chapter Interface, section Stripes. For each slot it keeps
the state, the counts and the die mask of the present opening, and an accumulator of up to
``COLS_MAX`` columns into which the drains of accepted members are XORed. It checks each member at
the first pair of its drain, counts it at its verdict, and serves the finished accumulator to a
target either as a rebuilt codeword on a fourth ugr_verify input or column by column to ugr_llr for
a parity-assisted soft load.

Sources: ``ugr_xor`` (slots, job table, member check, accumulation, assisted reads, RAMs),
``ugr_xor_rebuild`` (rebuild queue and stream) and ``ugr_xor_pkg`` (slot and job records). The
rebuild queue and its output buffer are instances of ``ugr_fifo``, and each accumulator half is a
``ugr_ram_1r1w``. The bound checker is ``ugr_xor_chk``, armed by ``ugr_chk_arm``.

Ports
-----

=============================  =========  ==========================================================
Port                           Direction  Use
=============================  =========  ==========================================================
``xor_slot_status``            out        ``stripe_status_vec_t``, one record per slot
``xor_seq_bound``              out        one bit per tag, set while the tag is bound
``regs_xor_open_*``            in         open of a slot with its N (``stripe_open_t``)
``regs_xor_close``             in         close, one bit per slot
``intake_xor_bind_*``          in         bind of an accepted job (``stripe_bind_t``)
``seq_xor_end_*``              in         completion command of a job with a role
``code_slot_cfg``              in         C of each epoch slot, read at pair 0
``verify_xor_pair_*``          in         every pair of a member drain (``dec_pair_t``)
``xor_seq_check_*``            out        answer of the member check (``stripe_check_t``)
``verify_seq_verdict_*``       in         verdicts, counted at the handshake
``seq_verify_verdict_ready``   in         ready of the verdict handshake
``seq_xor_rebuild_*``          in         rebuild request (``rebuild_req_t``)
``xor_seq_rebuild_ready``      out        ready of the rebuild request
``xor_verify_dec_*``           out        rebuilt codeword, valid/ready (``dec_pair_t``, converged)
``verify_xor_dec_ready``       in         ready of the rebuilt codeword
``llr_xor_rd_valid``           in         assisted read of one column
``llr_xor_rd_req``             in         slot and column of the read (``xor_rd_req_t``)
``xor_llr_rd_data``            out        the column, ``XOR_RD_LATENCY`` = 2 cycles after the read
=============================  =========  ==========================================================

The parameter ``COLS`` (default ``COLS_MAX`` = 149) sets the accumulator depth. Only the formal
harness sets it lower.

Slots and jobs
--------------

Each slot is a record of flops: state, 4-bit generation, N, reserved, accumulated and failed counts,
the 32-bit die mask, C of the first accepted member with a flag that one was accepted, the live
count, the target flag and tag, and a sealed flag that is set when the slot becomes ready and cleared
by the next open. The job table holds, per tag, the bound bit, the role, the slot, the die
(channel x 8 + die) and an accepted bit that is set when the member is accepted and cleared when it
is counted. ``xor_seq_bound`` is the column of bound bits.

Every event below is applied at the clock edge of its cycle and seen in ``xor_slot_status`` from the
next cycle. All events of one cycle see the slot as it was before that cycle. The binding bit of
``xor_slot_status`` is the exception. It is set in the cycle of a bind to the slot, because the bind
reaches the live count only at the end of that cycle.

=====================================  ==============================================================
Event                                  Effect
=====================================  ==============================================================
open                                   state open, generation + 1, N set, counts, mask, C, target
                                       and sealed cleared. The live count is kept, and is zero.
close                                  state free
bind                                   tag bound with its role, slot and die, live count + 1. A
                                       TARGET also records the slot's target.
completion of a bound tag              tag unbound, live count - 1. ``break_slot`` breaks an open
                                       slot. The slot's own target frees the slot.
completion of an unbound tag           none
member accepted (pair 0)               reserved + 1, die set in the mask, C recorded if first
member with a different C (pair 0)     an open slot is broken
verdict of an accepted member          accumulated + 1, failed + 1 unless the verdict's ``success``
                                       is set (drain converged, syndrome and CRC correct). The slot
                                       becomes ready when accumulated reaches N.
=====================================  ==============================================================

When several state changes fall in one cycle, free (close or target completion) wins over broken, which
wins over ready. Counts change whatever the state, so a member accepted before a close or a break is
still counted at its verdict, and the counts stay visible until the next open. An open needs a live
count of zero and no bind to the slot in its cycle, and every bound job holds one count from the cycle
after its bind. A bound job therefore always belongs to the present opening, and no accepted member can
be waiting for its verdict at an open. Without the binding bit, an open in the cycle after a member's
acceptance could find the slot just freed with a live count of zero, and the member would then be
counted in the new opening. ``ugr_regs`` also refuses an open when a request for the generation that it
would give was presented in the cycle before its access cycle, so a request held at a port through 15
openings cannot bind to the 16th, which would reuse its generation.

Member check
------------

The check is made in the cycle the pair with ``pair`` = 0 and ``stripe.member`` set is taken from
``verify_xor_pair_*``, against the bound job of its tag and the C of its epoch slot
(``code_slot_cfg[pair.slot].cols``). The rules are applied in this order:

#. The member is rejected when its tag is not bound, its role is not MEMBER or PARITY, its slot is
   not open, N members are already reserved, or its die is already in the mask.
#. Otherwise it breaks the slot when the slot already has an accepted member of a different C.
#. Otherwise it is accepted.

A rejection leaves the slot untouched, so a member that is both stale and of a different C only
gets stripe_error. The answer leaves on ``xor_seq_check_*`` in the next cycle with ``stripe_error``
set unless the member was accepted. The verdict of a codeword comes at least six cycles after its
last pair, so the answer always comes first.

Accumulation
------------

The accumulator of a slot is split by column parity into two RAMs of 256-bit words: even columns
(depth ceil(COLS / 2) = 75) and odd columns (depth floor(COLS / 2) = 74), both addressed by the pair
number. A pair is therefore read, XORed and written back as one word in each RAM.

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
0      pair taken, member check at pair 0, decision to accumulate
1      pair registered, both RAMs of the slot read at the pair (not for the first member)
2      read words XORed with the pair and written back, or the pair written as it is for the
       first member accepted in the opening
=====  ==========================================================================================

Only the columns marked in ``cols_valid`` are read and written, so column 149 of the last pair is
never addressed. Pairs after pair 0 are accumulated only when they are taken while the slot is open, so
a slot that is broken or closed during a drain takes no writes beyond the two pairs already in
stages 1 and 2. A pair is written back two cycles after it
is taken and the next pair of the stream is read one cycle after it, so no read meets a pending write
of the same word as long as a codeword has more than one pair, which holds for every C of the
specification. The checker asserts it.

Rebuild
-------

A rebuild request is taken when fewer than four requests are queued and the request's slot is
sealed. The slot of an admitted target that has been closed stays sealed until its next open, which
cannot come while the target is live, so the request is still taken. The queue is served in order.
The stream reads pairs 0 to ceil(C / 2) - 1 of the slot, with C the slot's recorded C, and passes
them through a two-entry output buffer that issues a read only when the buffer has room for it. The
first pair is offered four cycles after the request is taken, and then one pair per cycle while
``verify_xor_dec_ready`` is high. Each pair carries the tag, epoch slot and age of the request,
``stripe`` zero, ``converged`` set (a rebuild counts as converged in its verdict), ``cols_valid``
marking the columns below C and ``last`` on the last pair. An odd column at or beyond C is sent as
zero. The next request starts after the last pair of the present one
has been taken.

Assisted reads
--------------

A request on ``llr_xor_rd_*`` reads the RAM of its column's parity in the slot at address col / 2 in
its own cycle. The word is selected and registered in the next cycle and is held on
``xor_llr_rd_data`` in the cycle after that, until the next request.

RAM port sharing
----------------

The read port of each RAM has three users: the accumulation, the rebuild stream and the assisted
reads. They are never active on one slot in the same cycle:

- The accumulation reads and writes a slot only while it is open, and a slot becomes sealed only
  when it turns ready. An accepted member whose drain is still in flight holds a reservation that is
  not yet counted, so the accumulated count is below N and the slot cannot turn ready before the last
  write of that drain, which comes two cycles after its last pair and at least four cycles before
  its verdict.
- Rebuilds and assisted reads serve only a target, and only after its slot is ready. A slot has at
  most one target per opening, a target is either rebuilt or decoded with assistance, and ugr_seq
  sends at most one rebuild per slot.
- A sealed slot takes no accumulation until its next open, and the open needs every bound job,
  the target included, to have completed.

The write port has only the accumulation as its user. The address of each read port is therefore
chosen by a simple priority, and ``ugr_xor_chk`` asserts that at most one user reads each RAM in a
cycle, that accumulation never touches a sealed slot, and that rebuilds and assisted reads touch only
sealed slots.

Checker
-------

Besides the port rules above, ``ugr_xor_chk`` asserts the following:

- an open only of a free slot with a zero live count and a nonzero N, never with a close of the
  same slot and never in the cycle of a bind to it
- a bind only of an unbound tag with a role, and of a TARGET only to a slot without a target
- rebuild requests and rebuilt pairs held until taken, and every rebuilt pair marked converged
- a live count that never wraps in either direction
- a member counted at most once per bind, and only while it is bound to the slot's present
  generation
- the check answer before the verdict of every member drain
- a slot freed at most once per opening, and free after an opening exactly when it has been freed
- ready only with the accumulated count equal to N
- accumulated at most reserved, reserved at most N, and failed at most accumulated

Verification
------------

The unit testbench ``dv/xor`` (``tb_xor``) drives ugr_xor as its neighbours do and checks it against
its own reference, a behavioural model of the slots, the job table and the accumulators, in which
every accepted member is XORed into a zeroed array of 149 columns. Binds go mostly to open
slots, N members on different dies and a target per opening, with the odd extra member, repeated die
or late bind to a ready or broken slot. Member drains of random data come one codeword at a time with
random gaps, mostly from epoch slots of 149 columns and sometimes from one of 146, so some slots
break. Stale drains, plain verdicts, verdicts with random syndrome and CRC results and random verdict
backpressure are mixed in, as are completions with and without ``break_slot``, members that complete
without a drain, random closes, some of them in the cycle of another event of the same slot, and
opens of N from 1 to 31. A target leaves its wait when the model
shows its slot ready, broken or free, and then completes, requests a rebuild, or makes up to 12
assisted reads of random columns. A reset is applied in the middle of the traffic, and a slot is
opened in the first cycle after it. About one drain in five is recorded as not converged, and its
verdict then has ``success`` clear whatever its syndrome and CRC results, as ugr_verify gives it.
The model counts a member failed from the converged record and the two check results, not from
``success``. Before the random traffic a directed case opens a slot for two members and drains
both, the second with syndrome and CRC correct but not converged, and the model expects one failed
member.

Every cycle the testbench compares every field of ``xor_slot_status`` and every bit of
``xor_seq_bound`` with the model, and every check answer, in the cycle after pair 0, with the
model's decision. Every rebuilt pair is compared with the model's accumulator bit for bit, with its
header, ``cols_valid`` and ``last``, and every assisted read is compared two cycles after its request.
A seed fails when no rebuild, no assisted read, no break, no rejection, no ready slot or no counted
member with both checks passed but not converged was seen.

The formal harness ``dv/formal/ugr_xor_fv.sv`` (``dv/formal/xor.sby``) instantiates the unit with
``COLS`` = 4 and limits all tags to 0 to 3. Opens and binds are constrained as ugr_regs and ugr_intake
make them, while drains, verdicts, completions, rebuild requests and reads are left free. From the
ports alone it proves that a watched tag is counted at most once per bind, that a verdict of an
unbound tag changes no accumulated count, that a bound job always sees the generation of its bind,
that a slot is freed at most once per opening and is free after an opening exactly when it has been
freed, and that a rebuild is taken only while its slot is ready, or free after having been ready
since its open. Invariants on the job table, the live counts and the sealed flags carry the
induction. A cover task reaches a counted member, a freed slot and a taken rebuild. The rule that a
target is admitted only with its slot ready, broken or closed belongs to ugr_intake.

=======================================  ===========================================================
Run                                      Result
=======================================  ===========================================================
``test-bench-tb_xor``, seeds 1 to 4      pass, the directed case with one failed member, 138 to
                                         198 members accepted and 377 to 430 rejected (2 to 8 past
                                         N, 0 to 4 on a die already in the mask), 4 to 9 breaking a
                                         slot by their C, 18 to 39 counted with both checks passed
                                         but not converged, 16 to 33 ready slots, 6 to 13 rebuilds
                                         (450 to 975 pairs) and 49 to 142 assisted reads compared
                                         per seed, 11 to 15 closes in the cycle of a check, count or
                                         bind of the same slot
``formal``, ``xor_prove``                pass, k-induction of depth 4
``formal``, ``xor_cover``                pass, all three covers reached within 7 steps
``lint`` (Verilator -Wall, slang)        clean for ``ugr_xor`` with its checker
Yosys elaboration of ``ugr_xor``         no latch, loop, undriven or multiply driven net
mutants M036 and M037 (``tb_xor``)       both killed on seed 1
``synth UNIT=ugr_xor``                   28,191 cells, 32 ``fakeregfile_128x64`` macros, cell area
                                         12,616 µm², worst setup slack +676.1 ps and hold slack
                                         +75.2 ps at the slow corner with a 2,222 ps clock
``gate UNIT=ugr_xor``                    pass on the netlist of that synthesis, 8 of 8 outputs equal
                                         to the RTL run over all 60,177 cycles of seed 1 and the
                                         window from the reset in mid-run
=======================================  ===========================================================

The synthesis and gate-level rows are from commit baded31, in which ugr_xor took the not-converged
flags of ugr_seq on a port of one bit per tag rather than the verdict's success bit.

The worst setup path runs from ``verify_xor_pair`` into the stage-1 registers of the accumulation
(``acc_slot_s1``). No place and route has been made of this unit. The gate-level replay is described in
the chapter Layout, section Reset from unknown values.
