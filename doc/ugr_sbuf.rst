ugr_sbuf
========

ugr_sbuf lands the sense pages of the four channels in a 2 Mbit buffer, returns the hard planes to
the ugr_bf load engine and keeps the soft regions of up to four soft jobs. Each sense port assembles
its beats into 256-bit lines. The lines of every port share one write lane, which writes a hard line
into the 24 general banks or merges a strobe line into a soft slot in the 8 soft banks. A segment
manager holds the free list, fills the segment map of each admitted tag and returns segments at
release. One read pipeline serves two hard lines per cycle and another one soft column per cycle,
both to ugr_llr.

Structure
---------

=====================  ==================================================================
Module                 Contents
=====================  ==================================================================
ugr_sbuf               four ports, write lane, strobe merge, 32 bank wrappers, soft slot owners,
                       segment manager, reads and their bank arbitration
ugr_sbuf_port          read table of its channel, packet decode, line slots, read ends
ugr_sbuf_segs          free count, fill and release queues, three copies of the segment map
ugr_sbuf_freelist      segment free list, packed six ids to a word
ugr_sbuf_fifo          queue on a 1R1W wrapper with a head register
ugr_sbuf_rd            plane read pipeline
ugr_sbuf_soft_rd       soft column read pipeline
=====================  ==================================================================

Storage
-------

==========================  ================  =============================================
Store                       Size              Wrapper
==========================  ================  =============================================
general banks               24 x 256 x 256    ugr_ram_sp, one per bank
soft banks                  8 x 256 x 256     ugr_ram_sp, one per bank
segment map, port copy      64 x 190          ugr_ram_1r1w, one row of 19 ids per tag
segment map, decoder copy   64 x 190          ugr_ram_1r1w
segment map, soft copy      64 x 190          ugr_ram_1r1w
free list                   128 x 60          ugr_ram_1r1w
fill queue                  64 x 11           ugr_ram_1r1w
release queue               64 x 6            ugr_ram_1r1w
page fields per channel     64 x 11           ugr_ram_1r1w (C, to_soft and soft_slot of each read)
line slots per channel      4 x 4 x 64        ugr_ram_1r1w, one per beat position
==========================  ================  =============================================

The read table of a channel also holds, in flops, the outstanding bit, generation, next strobe index,
last strobe index and failed flag of every tag.

Segments and banks
------------------

A segment id is {row (8 bits), group (2 bits)}, with group 0 to 2. Line l of segment {row, group} is
placed in bank 8 x group + l at address row, so the bank number is {group, l}. Plane column c of a tag
is line c mod 8 of segment map[tag][c / 8]. The two columns of a pair share a segment and fall in the
banks {group, 2(p mod 4)} and {group, 2(p mod 4) + 1}, which never coincide.

The soft banks are banks 24 to 31. Soft slot s is the bank pair 24 + 2s and 25 + 2s, and the d word of
column c is held at address c of both banks. Lane l takes bits 2l + 1 and 2l of the 512-bit word, so
lanes 0 to 127 are in the even bank and lanes 128 to 255 in the odd one. The soft banks are never
used for hard planes.

After reset the free list is written with words of six ids (rows 2w and 2w + 1, groups 0 to 2) in 128
cycles, and ``sbuf_init_done`` rises one cycle later with ``sbuf_intake_free_segs`` at 768. The list
pops from a six-id output stage refilled from the word RAM, and pushes into a six-id input stage that
is written to the RAM when a push finds it full. While the output stage is empty, ids are popped from
the input stage. The output stage is refilled in the second cycle after its last id is popped, and a
pop in the cycle between waits unless the input stage holds an id.

Reservation, fill and release
-----------------------------

A reservation subtracts its segments from the free count at once and queues {tag, segs}. The fill
engine pops one id per cycle into the map row of the head tag and rewrites the whole row in all three
map copies at every step, because the register files have no write mask. A tag's map is ready when its
fill has finished and no release of the tag is waiting. ``sbuf_seq_plane_ready`` is a register copy of
this state, so its bit rises two cycles after the cycle that writes the last id of the fill. A release
clears the bit in the next cycle. When no pop waits, a plane of 19 segments is therefore ready 22
cycles after its reservation if no other fill is queued, and queued fills finish one plane every
segment count plus one cycles.

A release is queued only when the tag has a reservation that is not yet released (a job aborted
before admission has none). The walk of the head release starts when the tag's map is filled and no
resolved line of the tag waits in a line slot, in the write stage or in the merge stage. It reads
the row and pushes one id per cycle, and each push adds one to the free count. A tag can be reserved
again while its previous release is still queued. Its fill then waits until the previous map has
been walked, and its lines wait for the new map, so a job never writes through the map of the job
before it.

The checker keeps the segment count, and free plus reserved-and-unfilled plus held segments are 768
in every cycle after initialization. Fills and releases queue up to 64 entries each, which holds for
every plane of 12 segments or more, and both depths are asserted at every push.

Landing
-------

Each port takes one beat per cycle. The first beat of a packet is classified in the cycle it is
accepted.

============================================  ===============================================
First beat                                    Outcome
============================================  ===============================================
channel flushing, or flush pulse this cycle   packet discarded, a flush marker ends the flush
flush marker while not flushing               discarded
read id not outstanding on this channel       packet discarded, ``sbuf_regs_stale`` pulses
cancel marker of the outstanding read         read ends READ_CANCELLED
page with the expected strobe index           lines written
page with another strobe index                page discarded, read marked failed
============================================  ===============================================

A page must have exactly C x 4 beats. A tlast before beat C x 4 - 1, or no tlast on it, makes the page
malformed. Beats after the last expected one are discarded. ``sbuf_regs_malformed`` pulses in the cycle
after the tlast of every malformed page. After every page the next expected strobe index is the page's
index plus one, modulo 8, so one skipped strobe costs one malformed page. The page whose index is the
read's last (N - 1) ends the read: READ_OK when every page of the read was well formed and had the
expected index, otherwise READ_MALFORMED. A page with an index above N - 1 never ends the read.

A line is written when its page has the expected index, the page is still well formed and the tag's
abort bit is clear at the beat that completes the line. A line of a read with ``to_soft`` set is
queued in the same way, but the lane merges it into the read's soft slot instead of writing it (section
Strobe merge).

Beat k of a line is written into the beat RAM k of the line slot at the write pointer, and the slot is
pushed when its fourth beat is accepted. The slot takes its bank and row from the map row of the page,
which the port fetches when a page starts. A line that completes before the row is in waits in its slot
marked pending and gets its bank when the row arrives. ``sense_tready`` is low when all four slots are
full, and on the first beat of a packet while a pending line exists, so that pending lines always take
the row of their own page. When a page lands before the fill of its tag has finished, the port
therefore holds its data in the slots and then holds ``sense_tready`` low rather than write a line to a
wrong segment. At the top level this does not happen, because ugr_seq issues a read only for a tag
whose ``sbuf_seq_plane_ready`` bit is set. A flush drops pending lines and the read ends still queued.

Write lane
----------

Sense input peaks at one line per cycle over the four ports, so one lane access per cycle keeps up.
Each cycle the lane grants one port whose head slot holds a resolved line, round-robin, and reads the
line from the port's beat RAMs. In the next cycle (the write stage) a hard line is written to its bank,
and a strobe line reads the h line from the same bank position together with the d word of its slot.
Every bank takes its write data from that one bus. A slot that holds only a read end pops without the
lane. The read end leaves on ``sbuf_seq_read_end`` three cycles after its slot pops, which is two
cycles after a hard line is written and one cycle after a merge writes its d word, so a plane or soft
read issued after the event returns the new data.

A read end carries the tag, the result and an aborted bit. The aborted bit is the tag's bit of
``intake_abort_vec`` in the cycle in which the end beat is taken (the tlast beat of page N - 1, or
the cancel marker), and it is not sampled again while the end waits for the lane or passes the output
stages. ugr_seq uses the bit to tell a read that failed before the abort of its job from one that
failed after it.

Strobe merge
------------

A strobe read carries ``to_soft`` and ``soft_slot`` in its read notice, and the port keeps both with
the read's C. Page k of the read is landed like a hard page, and each of its lines is merged into the
d word of its column in two steps:

=============  ======================================================================================
Stage          Work
=============  ======================================================================================
write stage    h line read from the general bank of the tag's plane, d word read from the slot's banks
merge stage    for every lane, ``d = min(3, d + (bit != h))`` with d taken as 0 on strobe 0, written
               back to the slot's banks
=============  ======================================================================================

The general plane is never written by a strobe read, so it keeps the stage-T page as h. Because the
merge stage writes the bank pair that the write stage of the next merge into the same slot would
read, the lane does not grant a strobe line of a slot in the cycle after it granted one of that slot.
A port brings at most one line every four cycles, so this costs nothing at the rated rate. An aborted,
malformed or cancelled strobe read ends as a hard read does, and the lines it has merged stay in the
slot until the slot is released.

Soft slots
----------

``sbuf_seq_slot_free`` holds one bit per slot, all set after reset. A claim clears the bit of its slot
from the next cycle and records the claiming tag as the owner. A slot is set free again by either of:

* ``ms_sbuf_slot_release_*``, in the cycle after the pulse;
* ``seq_sbuf_release`` of the owner tag, in the cycle after the release walk of that tag starts, which
  is after the tag's queued lines and merges have drained.

A release of a tag that owns no slot, for example because the load has already released it and the
slot has gone to another tag, leaves the slots alone. The checker keeps its own owners and asserts that
free plus held slots is four in every cycle.

Plane reads
-----------

=========  ================================================================================
Stage      Work
=========  ================================================================================
queue      ``ugr_fifo`` of two requests, with ``sbuf_bf_rd_ready`` low when it is full
map        the first pair of a page reads the tag's map row from the decoder copy
bank       both banks read at the segment's row; stalls while the lane or a soft read has one of them
data       even line from bank {group, 2(p mod 4)}, odd line from the next bank
output     ``sbuf_llr_rd_rsp`` registered, columns not in ``cols_valid`` read as zero
=========  ================================================================================

The lane takes priority, and a pair stalls in a cycle when the lane uses one of its two banks or loses
a bank pair to a soft read. Without a stall a response follows its request by five cycles, and one pair
is returned per cycle.

Soft reads
----------

The ugr_ms load reads one column per cycle through a pipeline of the same shape:

=========  ================================================================================
Stage      Work
=========  ================================================================================
queue      ``ugr_fifo`` of two requests, with ``sbuf_ms_soft_rd_ready`` low when it is full
map        every column reads the tag's map row from the soft copy
bank       h line from bank {group, c mod 8} at the segment's row, d word from the slot's
           banks at address c
data       h line and d word selected
output     ``sbuf_llr_soft_rsp`` registered
=========  ================================================================================

The bank stage stalls while the lane uses the h line's bank, while a merge reads or writes the slot's
banks, and when it loses a bank pair to a hard read. A hard pair and a soft column that want the same
bank pair in one cycle take turns, the winner of one such cycle losing the next. Without a stall a
response follows its request by five cycles. The load time of C = 149 columns is given in section
Verification.

Rules for verification
----------------------

* A tag has at most one read outstanding, and a read is not issued on a channel in the cycle of its
  flush (both asserted).
* A read end presented in the cycle of a flush pulse belongs to a read from before the flush.
* A flush pulse never arrives while its channel is still flushing, because ugr_seq drops a flush
  while a marker is owed (asserted). One flag per channel is therefore enough to match each flush
  with its marker.
* A read is issued only for a tag whose ``sbuf_seq_plane_ready`` bit is set, the bit is clear at a
  reservation and in the cycle after a release, and it is set only while the map is ready (all
  asserted).
* A page that lands for a tag whose map is not filled waits for the fill with ``sense_tready`` low.
* A slot is claimed only while free, ``ms_sbuf_slot_release`` names only a held slot, and a strobe read
  names a slot held by its own tag (all asserted).
* ugr_ms reads a slot only after the strobe read into it has ended and before the slot is released.
  Soft reads of a slot that is still being merged return a mix of old and new d words.
* The h line of a strobe read is the tag's plane as it stands, so the stage-T read must have ended
  READ_OK before the strobe read is issued.
* No line write or merge of a read reaches the banks after its read end, and none reaches them after
  the release walk of its tag has started (both checked by the testbench).

Assertions
----------

The bound checkers ``ugr_sbuf_chk``, ``ugr_sbuf_port_chk``, ``ugr_sbuf_segs_chk`` and
``ugr_sbuf_freelist_chk``, with ``ugr_fifo_chk`` on the two request queues, hold the segment count
invariant, the slot count invariant, the free list id count, the fill and release queue depths, the
handshake holds on the sense ports and the plane and soft read ports, the reservation limit, the plane
ready and slot rules above, one write per cycle, one access per bank and cycle in the general and the
soft banks, line slot overflow and underflow, the order and count of the request queues, one read per
tag and responses only for requests. Every check is armed by ``ugr_chk_arm``, from the first clock edge
with ``rst_n`` high, except that ``sense_tready`` is also checked low while ``rst_n`` is low.

Verification
------------

The testbench ``tb_sbuf`` (``make test-bench-sbuf``, seeds 1 to 3) drives the four sense ports with
random valid gaps, issues reservations, reads, flushes, aborts and releases, and reads the planes back
through ugr_llr. Its model of the planes and of the ones counts is computed in the testbench from the
page data. Like ugr_seq, it issues a read only once the tag's ``sbuf_seq_plane_ready`` bit is set, and
it checks that the bit is clear at every reservation, falls after a release and is never set without a
live reservation. It runs landing at rated and full rate, plane reads during landing, stale pages,
short, long, one-beat and wrongly indexed pages, a cancel marker, an abort half-way through a page, an
erased page, the aborted bit of every kind of end with the abort raised 4 and 1 cycles before the
end beat, in its cycle and 1 to 3 cycles after it, four ends taken in one cycle whose aborts are
raised 1 and 5 cycles later while three of them wait for the lane, flushes before and during a
page, reuse of a tag before its release has been walked, pages that follow their reads at once behind
40 back-to-back reservations, and the segment count after filling the buffer and releasing
everything.

For the soft path the testbench computes the regions of every slot from the stage-T page and the
strobe pages it sends, and acts as ugr_seq, ugr_ms and the LLR table of ugr_regs. It runs the
following:

* strobe reads with P = 1, 2 and 3 on all four channels at once at 0.67 beat per cycle per port, with
  the slots reused between rounds so that strobe 0 must ignore the old d words, followed by a check
  that the general plane still holds the stage-T page;
* the load of every slot, one alone and three while the load engine reads hard planes, with every
  d word and h line and every LLR of the column checked, and a random table row per load;
* claims, a release by the load, a release at a terminal transition, and a release of a tag whose
  slot already belongs to another tag;
* strobe reads that are aborted, malformed by a short page or a missing strobe, and cancelled after
  one strobe, and eight rounds in which every channel is flushed in mid-page with its tag released in
  the same cycle, all followed by a run that reserves 40 planes and claims all four slots.

Monitors that watch the write and merge stages inside the design check the last rule above.

=====================================================  ===================================
``make test-bench-sbuf``, seeds 1 to 3                 Result
=====================================================  ===================================
tready low at 0.67 beat per cycle per port, with the   0 of 23,840 valid cycles
load engine reading two lines per cycle
tready low at one beat per cycle per port              0 of 23,840 valid cycles
tready low at 0.67 beat per cycle per port, each       0 of 23,840 valid cycles
page right after its read, 40 reservations at once
plane ready after its reservation                      22 to 842 cycles
free segments after every release                      768
tready low at 0.67 beat per cycle per port, four       0 of 28,608 valid cycles
channels merging strobes, P = 1 to 3
soft load of 149 columns, first request to last LLR    157 cycles
column
the same beside hard plane reads at full rate          at most 165 cycles
=====================================================  ===================================

In the rated and full-rate tests the testbench waits 600 cycles between a read and its page.

The Timing chapter gives the synthesis results of the unit. In the run of ``make synth UNIT=ugr_sbuf``
on commit 19a2ca0, the worst setup path runs from ``sense_tid`` to the next strobe index of the read
table, and the worst hold path from a register to an output. Formal proofs and gate-level simulation
of this unit have not been run.
