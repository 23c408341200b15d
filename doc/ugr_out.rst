ugr_out
=======

ugr_out holds the decoded information columns of up to four codewords, writes them to DRAM over the
AXI4 write manager, and returns completions on the four channel ports.

Output slots
------------

Each of the four output slots holds the 129 information columns of one codeword. The even and odd
columns sit in two 1R1W RAMs of 260 x 256 bits, addressed by slot x 65 + column / 2, so ugr_verify can
write a column pair per cycle while the W channel reads one column per cycle. A slot is claimed by
ugr_verify before its first write and is released when the read of its last column (the metadata
column) has been issued, or at once by a completion command without data.

Write jobs
----------

A completion command with data enters an eight-entry job queue. Three pointers walk the queue in
order. The address pointer issues the eight 16-beat data bursts and the one-beat metadata burst of a
job, holding at most 16 addresses without a response. The data pointer reads the columns of each
addressed burst into a four-entry W FIFO, so a slow ``wready`` never stalls the slot RAMs. The
response pointer counts the nine responses of the job at its head. Every write uses one AXI ID, so
responses return in address order and the head job is always the one they belong to. A response
other than OKAY sets a per-tag transfer-error bit that is merged into the completion record when it is
presented.

Completions
-----------

Every command writes its completion record into a 64-entry RAM indexed by tag when it is taken. The
completion is queued, by pushing the tag into its channel's FIFO, when the last write response of the
job has arrived, or at once for a job without data. At that point the job's live count is released in
ugr_regs. The response channel is held for one cycle when a command without data arrives, so that at
most one completion is queued per cycle.

Each channel has a 64-entry tag FIFO and an output register. One record is read per cycle, round-robin
over the channels whose output register will be free, so a stalled channel keeps only its own
completions back. At the completion handshake the tag is freed in the same cycle.

Verification
------------

The checker ``ugr_out_chk`` is bound to ugr_out. It checks held AXI addresses, data and completions,
at most 16 write addresses without a response, slot claims only of free slots, held commands, and
the bounds of the job queue, the W FIFO and the completion queues against overflow and underflow.

The unit testbench ``dv/out`` (``ugr_out_tb``) sends 400 jobs through the unit against a DRAM model
with random ready, random response latency and occasional SLVERR responses, with random completion
ready and the completion port of channel 3 stalled for 6,000 cycles. It compares every completion
record, the DRAM contents of every job with data and the tag free in the handshake cycle. The run
fails unless the live-count releases equal the admitted jobs, the transfer-error pulses equal the
injected errors, the other channels complete while channel 3 is stalled and every slot is free at
the end. Run it with ``make test-bench-tb_out`` (seeds 1 to 3) or within ``make test``.

No property of this unit has a formal proof. The netlist of commit 3b00cdb replays the whole
testbench run with every output equal to the RTL run (``make gate UNIT=ugr_out``, chapter Layout,
section Reset from unknown values).
