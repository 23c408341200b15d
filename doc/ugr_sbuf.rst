ugr_sbuf
========

ugr_sbuf lands the sense pages of the four channels in a 2 Mbit buffer and returns the hard planes to
the ugr_bf load engine. Each sense port assembles its beats into 256-bit lines. The lines of every
port share one write lane into 24 general banks. A segment manager holds the free list, fills the
segment map of each admitted tag and returns segments at release. A read pipeline serves two lines per
cycle to ugr_llr. The soft slots and the strobe merge are not built yet.

Structure
---------

=====================  ==================================================================
Module                 Contents
=====================  ==================================================================
ugr_sbuf               four ports, write lane, 24 bank wrappers, segment manager, reads
ugr_sbuf_port          read table of its channel, packet decode, line slots, read ends
ugr_sbuf_segs          free count, fill and release queues, two copies of the segment map
ugr_sbuf_freelist      segment free list, packed six ids to a word
ugr_sbuf_fifo          queue on a 1R1W wrapper with a head register
ugr_sbuf_rd            plane read pipeline
=====================  ==================================================================

Storage
-------

==========================  ================  =============================================
Store                       Size              Wrapper
==========================  ================  =============================================
general banks               24 x 256 x 256    ugr_ram_sp, one per bank
segment map, port copy      64 x 190          ugr_ram_1r1w, one row of 19 ids per tag
segment map, decoder copy   64 x 190          ugr_ram_1r1w
free list                   128 x 60          ugr_ram_1r1w
fill queue                  64 x 11           ugr_ram_1r1w
release queue               64 x 6            ugr_ram_1r1w
page fields per channel     64 x 9            ugr_ram_1r1w (C and to_soft of each read)
line slots per channel      4 x 4 x 64        ugr_ram_1r1w, one per beat position
==========================  ================  =============================================

The read table of a channel also holds, in flops, the outstanding bit, generation, next strobe index,
last strobe index and failed flag of every tag.

Segments and banks
------------------

A segment id is {row (8 bits), group (2 bits)}, with group 0 to 2. Line l of segment {row, group} is
placed in bank 8 x group + l at address row, so the bank number is {group, l}. Plane column c of a tag
is line c mod 8 of segment map[tag][c / 8]. The two columns of a pair share a segment and fall in the
banks {group, 2(p mod 4)} and {group, 2(p mod 4) + 1}, which never coincide. The soft banks will be
group 3 (banks 24 to 31), so the numbering carries over unchanged.

After reset the free list is written with words of six ids (rows 2w and 2w + 1, groups 0 to 2) in 128
cycles, and ``sbuf_init_done`` rises one cycle later with ``sbuf_intake_free_segs`` at 768. The list
pops from a six-id output stage refilled from the word RAM, and pushes into a six-id input stage that
is written to the RAM when full. When the RAM is empty, ids are popped from the input stage.

Reservation, fill and release
-----------------------------

A reservation subtracts its segments from the free count at once and queues {tag, segs}. The fill
engine pops one id per cycle into the map row of the head tag and rewrites the whole row in both map
copies at every step, because the register files have no write mask. A tag's map is ready when its
fill has finished and no release of the tag is waiting. ``sbuf_seq_plane_ready`` is a register copy of
this state, so its bit rises one cycle after the last id of the fill is written. A release clears the
bit in the next cycle. A plane of 19 segments is therefore ready 22 cycles after its reservation when
no other fill is queued, and queued fills finish one plane every segment count plus one cycles.

A release is queued only when the tag has a reservation that is not yet released (a job aborted before
admission has none). The walk of the head release starts when the tag's map is filled and no resolved
line of the tag waits in a line slot or in the write stage. It reads the row and pushes one id per
cycle, and each push adds one to the free count. A tag can be reserved again while its previous release
is still queued. Its fill then waits until the previous map has been walked, and its lines wait for
the new map, so a job never writes through the map of the job before it.

The checker keeps the segment count: free plus reserved-and-unfilled plus held is 768 in every cycle
after initialization. Fills and releases queue up to 64 entries each, which holds for every plane of
12 segments or more.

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
malformed. Beats after the last expected one are discarded. ``sbuf_regs_malformed`` pulses at the tlast
of every malformed page. After every page the next expected strobe index is the page's index plus one,
so one skipped strobe costs one malformed page. The page whose index is the read's last (N - 1) ends
the read: READ_OK when every page of the read was well formed and had the expected index, otherwise
READ_MALFORMED. A page with an index above N - 1 never ends the read.

A line is written when its page has the expected index, the page is still well formed, the read is not
for a soft slot, and the tag's abort bit is clear at the beat that completes the line. Lines of a read
with ``to_soft`` set are discarded until the soft slots are built, and the read still ends as above.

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

Sense input peaks at one line per cycle over the four ports, so one write per cycle keeps up. Each
cycle the lane grants one port whose head slot holds a resolved line, round-robin, reads the line from
the port's beat RAMs and writes it to its bank in the next cycle. Every bank takes its write data from
that one bus. A slot that holds only a read end pops without the lane. The read end leaves on
``sbuf_seq_read_end`` two cycles after its slot pops, one cycle after the last line of the read has been
written, so a plane read issued after the event returns the new data.

Plane reads
-----------

=========  ================================================================================
Stage      Work
=========  ================================================================================
queue      two request slots; ``sbuf_bf_rd_ready`` is low when both are full
map        the first pair of a page reads the tag's map row from the decoder copy
bank       both banks read at the segment's row; stalls while the lane writes one of them
data       even line from bank {group, 2(p mod 4)}, odd line from the next bank
output     ``sbuf_llr_rd_rsp`` registered, columns not in ``cols_valid`` read as zero
=========  ================================================================================

Writes take priority, and a pair stalls only in a cycle when the lane writes one of its two banks.
Without a stall a response follows its request by five cycles, and one pair is returned per cycle.

Rules for verification
----------------------

* A tag has at most one read outstanding, and a read is not issued on a channel in the cycle of its
  flush (both asserted).
* A read end presented in the cycle of a flush pulse belongs to a read from before the flush.
* A flush marker that arrives in the same cycle as a new flush pulse ends the old flush and raises
  ``flush_done``, and the channel keeps flushing until the next marker.
* A read is issued only for a tag whose ``sbuf_seq_plane_ready`` bit is set, the bit is clear at a
  reservation and in the cycle after a release, and it is set only while the map is ready (all
  asserted).
* A page that lands for a tag whose map is not filled waits for the fill with ``sense_tready`` low.

Assertions
----------

The bound checkers ``ugr_sbuf_chk``, ``ugr_sbuf_port_chk``, ``ugr_sbuf_segs_chk`` and
``ugr_sbuf_freelist_chk`` hold the segment count invariant, the free list id count, the
handshake holds on the sense ports and the plane read port, the reservation limit, the plane ready
rules above, one write per cycle, no read and write of one bank in a cycle, line slot overflow and
underflow, one read per tag and responses only for requests.

Verification
------------

The testbench ``tb_sbuf`` (make test, bench sbuf, seeds 1 to 3) drives the four sense ports with
random valid gaps, issues reservations, reads, flushes, aborts and releases, and reads the planes back
through ugr_llr. Its model of the planes and of the ones counts is computed in the testbench from the
page data. Like ugr_seq, it issues a read only once the tag's ``sbuf_seq_plane_ready`` bit is set, and
it checks that the bit is clear at every reservation, falls after a release and is never set without a
live reservation. It covers landing at rated and full rate, plane reads during landing, stale pages,
short, long, one-beat and wrongly indexed pages, a cancel marker, an abort half-way through a page, an
erased page, flushes before and during a page, reuse of a tag before its release has been walked,
pages that follow their reads at once behind 40 back-to-back reservations, and the segment count
after filling the buffer and releasing everything.

=====================================================  ===================================
Measurement (seeds 1 to 3)                             Result
=====================================================  ===================================
tready low at 0.67 beat per cycle per port, with the   0 of 23,840 valid cycles
load engine reading two lines per cycle
tready low at one beat per cycle per port              0 of 23,840 valid cycles
tready low at 0.67 beat per cycle per port, each       0 of 23,840 valid cycles
page right after its read, 40 reservations at once
plane ready after its reservation                      22 to 842 cycles
free segments after every release                      768
=====================================================  ===================================

In the rated and full-rate tests the testbench waits 600 cycles between a read and its page. After
synthesis the unit meets 450 MHz at the slow corner (Timing chapter). Formal proofs and gate-level
simulation of this unit have not been run.
