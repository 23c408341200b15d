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
addressed burst into a four-entry W FIFO (a ``ugr_fifo``), so a slow ``wready`` never stalls the
slot RAMs. The response pointer counts the nine responses of the job at its head. Every write uses one AXI ID, so
responses return in address order and the head job is always the one they belong to. A response
other than OKAY sets a per-tag transfer-error bit that is merged into the completion record when it is
presented.

The 4,096-byte payload of a job (``DATA_BYTES``, 128 columns of 32 bytes) is written at the start of
its 4,096-byte DRAM stride (``DATA_STRIDE``), and the two are separate constants. The data column of a
beat is formed as {burst, beat}, so the count of data bursts and the beats per burst must be powers of
two, and the job addresses are the tag shifted by the stride, so both strides must be powers of two.
Elaboration stops with an error when one of these does not hold or when the payload does not fill
whole bursts within its stride.

Completions
-----------

Every command writes its completion record into a 64-entry RAM indexed by tag when it is taken. The
completion is queued, by pushing the tag into its channel's FIFO, when the last write response of the
job has arrived, or at once for a job without data. At that point the job's live count is released in
ugr_regs. The response channel is held for one cycle when a command without data arrives, so that at
most one completion is queued per cycle.

Each channel has a 64-entry tag FIFO (a ``ugr_fifo``) and an output register. One record is read per cycle, round-robin
over the channels whose output register will be free, so a stalled channel keeps only its own
completions back. At the completion handshake the tag is freed in the same cycle.

Combinational paths
-------------------

The paths below run from inputs to outputs of the unit without a register. Every other output is
driven from flops.

=============================================================  ======================================  ================================================
From                                                           To                                      Condition
=============================================================  ======================================  ================================================
``axi_bvalid``, ``axi_bresp``                                  ``out_regs_xfer_error``                 response taken with a burst outstanding, not OKAY
``axi_bvalid``                                                 ``out_regs_live_dec_valid``             last response of an admitted job
``seq_out_cmd_valid``, ``seq_out_cmd``, ``top_init_done``      ``axi_bready``                          low for a command without data
``seq_out_cmd.write_data``, ``top_init_done``                  ``out_seq_cmd_ready``                   a command with data waits while the job queue is full
``seq_out_cmd_valid``, ``seq_out_cmd``, ``top_init_done``      ``out_regs_live_dec_valid``,            admitted command without data taken
                                                               ``out_regs_live_dec_slot``
``seq_out_cmd_valid``, ``seq_out_cmd``, ``top_init_done``      ``out_regs_xfer_error``                 through ``axi_bready``
``cpl_ready``                                                  ``out_intake_tag_free``                 completion handshake
=============================================================  ======================================  ================================================

Verification
------------

The checker ``ugr_out_chk`` is bound to ugr_out. It checks held AXI addresses, data and completions,
at most 16 write addresses without a response, slot claims only of free slots, held commands and the
bounds of the job queue. Underflow is checked against shadow counts kept from the handshakes at the
ports: a W beat is presented only while addressed beats remain, a job completes exactly at the ninth
response to its bursts, and a channel presents a completion only while one is owed to it. The FIFOs
carry their own checker, ``ugr_fifo_chk``.

The unit testbench ``dv/out`` (``ugr_out_tb``) sends 400 jobs through the unit against a DRAM model
with random ready, random response latency and occasional SLVERR responses, with random completion
ready and the completion port of channel 3 stalled for 6,000 cycles. It compares every completion
record, the DRAM contents of every job with data and the tag free in the handshake cycle. The run
fails unless the live-count releases equal the admitted jobs, the transfer-error pulses equal the
injected errors, the other channels complete while channel 3 is stalled and every slot is free at
the end. Run it with ``make test-bench-tb_out`` (seeds 1 to 3) or within ``make test``.

No property of this unit has a formal proof. ``dv/formal/equiv.sh out`` proves with eqy that the unit is
equivalent to its RTL at commit 3e0a2b2. The netlist of commit 3b00cdb replays the whole
testbench run with every output equal to the RTL run (``make gate UNIT=ugr_out``, chapter Layout,
section Reset from unknown values).
