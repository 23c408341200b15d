ugr_track
=========

ugr_track keeps the read-level history and the observations of the valley estimator. The history is
a 4-way set-associative table of 1,024 sets, one set per RAM word, that ugr_seq reads at stage H of
every job and writes after a RETRY or SOFT verdict. The estimator keeps the best and second-best
observation of every tag and computes the stage-T offsets of a job on request. The arithmetic of both
is given in the Algorithms chapter (sections Read-level history and Valley estimator) and the
interface rules in the Microarchitecture chapter (section Level tracking).

Sources: ``ugr_track`` (the two halves and the lookup event between them), ``ugr_track_hist`` (the
history pipeline and the clear walk) and ``ugr_track_est`` (the observation records and the estimate
pipeline). The bound checkers are ``ugr_track_chk``, ``ugr_track_hist_chk`` and
``ugr_track_est_chk``.

Ports
-----

==============================  =====  ===============  =============================================
Port                            Dir    Type             Use
==============================  =====  ===============  =============================================
``track_init_done``             out    logic            post-reset walk finished, stays high
``regs_track_group_shift``      in     [3:0]            HIST_CFG group shift, read at acceptance
``regs_track_est_cfg``          in     est_cfg_vec_t    gains and limit per slot and page type
``code_slot_cfg``               in     code_cfg_vec_t   only ``cols`` is read
``regs_track_clear``            in     logic            one-cycle clear request
``track_regs_clear_busy``       out    logic            clear requested or walk running
``seq_track_lookup_*``          in     hist_lookup_t    valid/ready
``track_seq_lookup_rsp_*``      out    hist_rsp_t       valid-only, lookup order
``seq_track_update_*``          in     hist_update_t    valid/ready
``seq_track_observe_*``         in     est_observe_t    valid-only
``seq_track_est_*``             in     est_req_t        valid/ready
``track_seq_est_rsp_*``         out    est_rsp_t        valid-only, five cycles after acceptance
==============================  =====  ===============  =============================================

The ready outputs are low while ``rst_n`` is low and in the first cycle after it rises.

Storage
-------

==============  ============  =====  =====  ==================================================
RAM             Wrapper       Width  Depth  Contents
==============  ============  =====  =====  ==================================================
history         ugr_ram_sp    256    1024   one set per word: four entries {valid, key,
                                            offsets} of 50 bits in bits 199 to 0 (way 0 lowest),
                                            four 2-bit ranks in bits 207 to 200, bits 255 to
                                            208 unused
records         ugr_ram_1r1w  107    64     per tag: best offsets, ones and syndrome weight,
                                            second valid, second offsets and syndrome weight
==============  ============  =====  =====  ==================================================

The key is {die, ptype, group} with the group 12 bits wide, so an entry can be matched without the
set index. The ones count of the second-best observation is never used and is not kept. One flop per
tag (``live_q``) tells whether the record of the tag belongs to its current job.

History pipeline
----------------

The history accepts at most one lookup or update per cycle. An update offered in the same cycle as a
lookup is taken first, and ``track_seq_lookup_ready`` is low in that cycle. A request passes through
four stages.

=====  ===========================================================================================
Stage  Work
=====  ===========================================================================================
1      key and set formed at acceptance, set word read when the RAM port is free, forwarding
       selects taken against the two requests ahead
2      RAM output
3      word registered, four ways compared in parallel, victim and new ranks, new word
4      write back when the word changed, lookup response on ``track_seq_lookup_rsp``
=====  ===========================================================================================

The response fields are reset to zero and keep the last response between lookups. A lookup that
misses, or that hits the way already at rank 0, writes nothing. An update always writes.
The RAM is single-port and a write back has priority, so a read in stage 1 waits while stage 4
writes. This is the only stall. Lookups alone are accepted every cycle, and updates alone at one per
two cycles (three reads, then three writes). A lookup response follows its acceptance by four to
seven cycles.

A set whose write is still in flight is handled by forwarding, not by a stall. A request reads its
set in stage 1, and the words of the two requests then in stages 2 and 3 are written after that read.
When such a request has the same set, stage 3 takes its word from the stage-4 register (the request
one ahead) or from a copy of the word written in the previous cycle (two ahead), the nearer one
first. Every request, including one that writes nothing, carries its resulting word, so the chain is
exact for any mix of lookups and updates. The outcome is that of the requests applied one at a time
in acceptance order. For example, an update and a lookup of one key offered in the same cycle return a
hit with the updated offsets. A lookup of a set accepted before an update of that set returns the old
state, and the update then sees the lookup's recency change.

Clear walk
----------

After reset the unit walks the 1,024 sets, writing one set per cycle with every way invalid and the
rank of way w equal to w. ``track_init_done`` rises in the cycle after the last write, 1,024 cycles
after reset, and stays high. A pulse on ``regs_track_clear`` runs the same walk.
``track_regs_clear_busy`` rises in the cycle after the pulse. The walk starts once every request
accepted before that cycle has left stage 4, and the flag falls after the last write. A pulse while
the flag is high is absorbed by the running clear.

While the flag is high, including the post-reset walk, requests are still accepted and kept in order.
A lookup returns a miss with zero offsets and an update is dropped, and neither touches the RAM.
A request accepted in the cycle of the pulse is therefore applied before the clear, and one accepted
once the flag has fallen sees the empty history.

Changing the group shift does not clear the history. Entries written under the old shift keep their
keys, so firmware clears the history with the same HIST_CFG write that changes the shift.

Observations
------------

Each observation is merged into the record of its tag three cycles after it is given. The record is
read in the cycle after the observation, merged in the next, and written in the one after that. The
merge forwards from the two records still being written, as the history does. An observation starts
a new record, dropping the old one, when its ``first`` bit is set, when the tag's ``live`` bit is clear,
or when a lookup of the same tag is accepted in the same cycle.

The ``live`` bit of a tag is set by every observation and cleared by every accepted history lookup of
that tag, including one made during a clear. A job's stage-H lookup therefore empties the tag before
its first observation, and a job that gives no observation at all is estimated at zero offsets.

Estimates
---------

An estimate request shares the record read port with the observations and the observation of the
previous cycle goes first, so ``track_seq_est_ready`` is low in the cycle after every observation.
An estimate includes every observation given before the cycle in which it is accepted, and no later
one. The slot settings (``regs_track_est_cfg`` of the request's slot and page type and
``code_slot_cfg[slot].cols``) are sampled at acceptance. The response leaves five cycles later.

=====  ===========================================================================================
Cycle  Work
=====  ===========================================================================================
0      request accepted, record read, ``live`` bit and settings sampled
1      record (with forwarding), ones excess ``ones - 128 C`` and its magnitude, best minus second
       offsets per level (zero without a second)
2      ``(|e| x Go) >> 8`` and ``(spread x Gs) >>> 3``
3      sum per level with the sign of the excess, limited to -E to E
4      added to the best offsets, clamped to -128 to 127, zero when the tag is not live
5      ``track_seq_est_rsp`` valid
=====  ===========================================================================================

The excess is 17 bits signed and its magnitude 16 bits, so the ones count may take any 16-bit value.
The multiplies are 16 x 4 and 9 x 5 bits.

Assertions
----------

``ugr_track_chk`` checks that requests are held until taken, that a lookup is never taken with an
update, one lookup response per lookup in lookup order (through a queue of the accepted tags), the
fixed estimate latency and its tag, zero offsets on a miss, and that ``track_init_done`` never falls
and the busy flag is high until it rises. ``ugr_track_hist_chk`` keeps a copy of every set as the
accepted requests have left it and asserts that the word compared in stage 3 equals that copy, which
fails for any same-set hazard that forwarding misses. It also asserts one RAM access per cycle, that
the ranks of every set are a permutation and no key is held twice, and that the walk runs alone and
steps through sets 0 to 1,023 without a gap. ``ugr_track_est_chk`` keeps a copy of every record and
asserts that each merge and each estimate of a live tag reads the current record, and that an
observation and an estimate never read in the same cycle. The three checkers are armed through
``ugr_chk_arm``, so no assertion is evaluated in reset or before the first clock edge.

Verification
------------

The testbench ``tb_track`` (``make test-bench-track``, seeds 1 to 3) drives all ports against a
reference written in the testbench from the Algorithms chapter. Its history is an array of ways with
ranks, and its estimator keeps every observation of a job and picks the best two by a search at each
request, so the incremental update of the records is checked against the definition. Expected
responses are formed in the cycle of acceptance and compared in order, and all lookup and estimate
responses are checked.

The directed part fills one set, reorders it with lookups and checks which keys survive two
evictions, offers an update and a lookup of one key together and in both orders, runs a clear alone
and checks its length, pulses a clear at eight successive positions of a burst of hits and updates
over three sets, offers requests in the first cycle after reset, and runs an estimate sequence with
no observation, a balanced page, a tie of syndrome weights, odd negative spreads and saturation at
both ends with limits of 255. The random part runs six phases of 100,000 cycles with random rates,
with most keys in four sets and most observations and estimates on four tags, random settings
including gains of 0 and 15 and limits of 0, 1 and 255, group shifts from 0 to 15, clears in every
second phase, and a reset in the middle of traffic.

=============================================  ==========================================
``make test-bench-track``, seeds 1 to 3        Result
=============================================  ==========================================
lookups back to back, every one a miss         1,000 accepted in 1,000 cycles
updates back to back                           1,000 accepted in 1,996 cycles
longest lookup latency                         7 cycles
=============================================  ==========================================

The run fails when any of these did not occur: hits, misses, evictions, lookups and updates during a
clear, requests to one set within three cycles, an update offered with a lookup, estimates with and
without a second observation, syndrome weight ties, each sign of the ones excess, negatively floored
spreads, moves at the limit and levels clamped at either end.

Which invalid way an update fills cannot be seen at the ports, because the ranks of the valid ways
follow only the order of the requests, so no test detects a wrong choice of invalid way. No property
of this unit has a formal proof. ``dv/formal/equiv.sh track track_hist`` proves with eqy that it is
equivalent to its RTL at commit 3e0a2b2, except for the lookup response fields of ugr_track_hist,
which are now reset. The netlist synthesized on commit 3b00cdb passes ``make gate
UNIT=ugr_track`` over its first 20,000 cycles and one reset window, as did that of commit 8dacb1e.
The routed netlist of ``make pnr UNIT=ugr_track`` on commit 8dacb1e passes over 100,000 cycles and
the same window (chapter Layout, section Reset from unknown values).
