ugr_regs
========

``ugr_regs`` is the APB4 subordinate of the block. It holds the plain registers, the RETRY and LLR
tables (a shadow and three slots each), the commit sequence with the epoch counter and the live-job
counts per slot, the interrupt status and the error counters. The CODE window and the CODE settings
registers are passed on to ``ugr_code``. The unit is split into four modules.

================  ===============================================================================
Module            Contents
================  ===============================================================================
ugr_regs          APB transfer control, address decode, plain registers, channel commands and
                  status
ugr_regs_events   interrupt status and enables, error counters, cancel-timeout status, channel
                  idle cause
ugr_regs_tables   shadow and slot RAMs, per-page-type settings, post-reset walk, copy engine,
                  slot read ports for ``ugr_seq`` and ``ugr_llr``
ugr_regs_epoch    commit state machine, slot roles, epoch number, live counts per slot
================  ===============================================================================

APB transfers
-------------

The address is decoded in the first cycle of a transfer that sees ``top_init_done`` high, normally
the setup cycle, and registered. Everything else happens in the access cycle: refusals are decided,
writes take effect at the edge that completes the access, and plain registers are read from their
current state. A read that follows a write or a command therefore returns the state that the write
has set.

===========================================  ====================================================
Access                                       Wait states
===========================================  ====================================================
plain register, read or write                0
RETRY_CFG and LLR_CFG, read or write         0
RETRY and LLR windows, write                 0
RETRY and LLR windows, read                  2, and up to 128 more while a commit copies
                                             that table
CODE window and CODE settings registers      1 for the request, then until ``ugr_code`` takes
                                             it (write) or returns the data (read)
any refused access                           0
access before ``top_init_done``              held with ``apb_pready`` low
===========================================  ====================================================

A transfer is refused with ``apb_pslverr`` when its address is unmapped, when it writes a read-only
register, when it writes a shadow (RETRY, RETRY_CFG, LLR, LLR_CFG, CODE window or CODE settings)
while COMMIT_STATUS.copying is set, when it writes 1 to COMMIT while COMMIT_STATUS.busy is set, or
when it writes RETRY_CFG with more than 32 rows or LLR_CFG with zero strobe pairs. The per-die
statistics window (0x2000) is unmapped until the statistics are built. A refused read returns zero.
A write of 0 to COMMIT completes without error and has no effect.

Tables
------

================  ===================  ================  ====================================
Storage           Wrapper              Size              Contents
================  ===================  ================  ====================================
RETRY shadow      ugr_ram_sp           128 x 32          {ptype, row}, offset of level k in
                                                         byte k
LLR shadow        ugr_ram_sp, 2        32 x 20 each      {ptype, bucket}, regions 0 to 3 and 4
                                                         to 7, 5 bits each
RETRY slots       ugr_ram_1r1w, 3      128 x 32 each     copy of the RETRY shadow
LLR slots         ugr_ram_1r1w, 3      32 x 40 each      copy of both LLR halves, region r in
                                                         bits 5r + 4 to 5r
settings          flops                4 page types      rows, estimator gains and limit, strobe
                                                         pairs and step, shadow and three slots
================  ===================  ================  ====================================

After reset a walk of 128 cycles writes zero into every shadow and slot entry, and
``regs_init_done`` rises when it ends. The shadow settings reset to zero rows, zero estimator values,
P = 1 and step 0.

A RETRY read for ``ugr_seq`` presented in cycle t returns ``regs_seq_retry_offsets`` in cycle t + 2
(``RETRY_RD_LATENCY``), and an LLR read for ``ugr_llr`` returns ``regs_llr_table_row`` in cycle t + 2
(``LLR_RD_LATENCY``). Both outputs hold their value until the next read. The slot settings
(``regs_seq_retry_rows``, ``regs_seq_soft_cfg``, ``regs_track_est_cfg``) are flops that change only
in the cycle a commit starts its copy into that slot.

Commit and epochs
-----------------

The three slots take the roles active, draining and staging. After reset slot 0 is active with no
valid epoch, slot 1 is draining and slot 2 is staging, so the first commit makes slot 2 active with
epoch 1.

=====  ===========================================================================================
Cycle  Commit step (request accepted at the edge ending cycle 0)
=====  ===========================================================================================
1      COMMIT_STATUS.busy and copying are set. ``regs_code_compile_valid`` pulses with the staging
       slot, and the settings are copied into the staging slot at the end of the cycle.
2      shadow read of entry 0; one RETRY entry per cycle follows, with the 32 LLR rows in the
       first 32 cycles
3      first slot write
130    last slot write
end    copying clears one cycle after both the last slot write and ``code_regs_compile_done`` have
       been seen. With a compile error the commit ends there with COMMIT_STATUS.error and cause,
       and COMMIT_ERROR is raised. Otherwise COMMIT_STATUS.waiting is set.
swap   in the first cycle in which waiting is set and the draining slot counts no live job, the
       staging slot becomes active, the active slot draining and the draining slot staging, the
       epoch increments, busy and waiting clear and COMMIT_DONE is raised
=====  ===========================================================================================

The next commit clears COMMIT_STATUS.error and cause. ``intake_regs_admit_*`` and
``out_regs_live_dec_*`` are registered before they change the live counts, so a count shows an event
two cycles after its pulse, and a swap follows the last decrement of the draining epoch by at least
two cycles. An admission and a decrement in the same cycle on the same slot leave its count
unchanged. DRAIN and RETIRED use the same counts.

Interrupts, counters and channels
---------------------------------

An interrupt event in the cycle of a W1C clear of its bit leaves the bit set. The error counters
add every event bit of a cycle (for example three channels with a stale page add three), saturate at
0xFFFF, and a write clears a counter while keeping the events of its own cycle. SENSE_ERROR is raised
by ``sbuf_regs_malformed`` and ``seq_regs_sense_timeout``. CHAN_IDLE is raised when the quiescing and
idle bits of a channel become set together, including a quiesce of a channel that is already idle.
FLUSH_DONE is raised by ``seq_regs_flush_done``.

Writes to CHAN_ENABLE, CHAN_QUIESCE, CHAN_ABORT and CHAN_FLUSH produce one-cycle pulses on
``regs_intake_chan_cmd`` in the cycle after the write. The cancel-timeout bit of CHAN_STATUS is set by
``seq_regs_cancel_timeout`` and cleared by the flush pulse of its channel; a timeout in the cycle of
the flush pulse keeps it set. The other CHAN_STATUS bits are read from ``ugr_intake`` and ``ugr_seq``.

DATA_BASE and META_BASE read back as written. Their low 12 and 5 bits are driven as zero on
``regs_out_data_base`` and ``regs_out_meta_base``.

Checker
-------

``ugr_regs_chk`` is bound to ``ugr_regs``. It checks the APB manager rules on the inputs (access after
setup, stable address and data while waiting), ``apb_pready`` only in an access and never before
``top_init_done``, a held ``ugr_code`` request, no shadow write during a copy, distinct slot roles, no
live job in the staging slot, live counts within 0 to 64 without underflow, admissions only into the
active slot, swaps only while waiting, at most one swap per commit request, and an epoch that steps
by exactly one at a swap and is stable otherwise.

Verification
------------

The unit testbench ``dv/regs`` (``ugr_regs_tb``) drives APB and a behavioural ``ugr_code`` with random
ready, read delays and compile times, and keeps its own model of the register map and the shadows.
It checks the reset values, the read/write masks and configuration outputs, zero wait states, every
refusal listed above, shadow read-back, the CODE request decode, the commit sequence with refusals
while copying and a compile that outlasts the copy, the slot contents through the ``ugr_seq`` and
``ugr_llr`` read ports, the slot rotation over 12 commits under random admissions and completions,
the swap rule (no swap while a job of the draining epoch is live), DRAIN and RETIRED, a compile
error, the counters with several events per cycle and saturation, the interrupts, the channel
commands and status, and a reset in the middle of a commit followed by an access in the first cycle.

=============  =====  ==========================================
Run            Seeds  Result
=============  =====  ==========================================
ugr_regs_tb    1 2 3  pass (about 10,000 to 13,000 checks each)
=============  =====  ==========================================

The unit runs in every top-level test, and the Formal verification chapter gives the SymbiYosys
proofs of its epoch handover.
