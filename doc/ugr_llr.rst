ugr_llr
=======

ugr_llr passes the hard pairs from ugr_sbuf to the ugr_bf load engine through one register stage and
counts the ones of each page on the way. For a soft load it maps the region of every lane to its LLR
and passes the column to ugr_ms.

Hard pairs
----------

=======  =================================================================
Cycle    Work
=======  =================================================================
0        ``llr_bf_pair`` registered from ``sbuf_llr_rd_rsp``
1        ones of 32 sixteen-bit chunks of the valid columns
2        four sums of eight chunks
3        ones of the pair
4        page total, restarted by the pair with ``first``
5        ``llr_bf_count`` after the pair with ``last``
=======  =================================================================

The count of a page is presented exactly five cycles after its last pair leaves on ``llr_bf_pair``,
before the count of any later page. Columns that ``cols_valid`` marks invalid count neither ones nor
zeros. The zero count is 256 times the number of valid columns minus the ones count, and ``erased`` is
set when it is at or below ``regs_llr_erased_thresh``.

Soft columns
------------

``ms_llr_table_*`` is passed to ``llr_regs_table_*`` unchanged in the same cycle. The row that ugr_regs
returns ``LLR_RD_LATENCY`` cycles later is loaded into a held register, which the mapping uses from the
next cycle until the row of the next request replaces it. A load must therefore send its table request
at least ``LLR_RD_LATENCY + 1`` cycles before its first soft column arrives, and a request while
columns of an earlier load are still arriving changes the LLRs of those that arrive
``LLR_RD_LATENCY + 1`` or more cycles after it.

Each ``sbuf_llr_soft_rsp`` column leaves on ``llr_ms_col`` exactly one cycle later. Lane l of the
column takes the LLR of entry {h, d} of the held row, where h is bit l of ``hard`` and d is bits
2l + 1 and 2l of ``diff``. The tag, column, ``last`` and the h line are passed unchanged.

Assertions and verification
---------------------------

The checker ``ugr_llr_chk`` asserts the one-cycle pass-through of the hard pairs and of the soft
columns (every field except the LLRs), the five-cycle count and the forwarding of the table request.
It is armed by ``ugr_chk_arm``.

The ugr_sbuf testbench (``make test-bench-sbuf``) checks the counts against a count of the planes it
wrote, including an all-ones page that is reported erased. It also checks every soft column against
its own lookup of a random table, with the row returned by a model of ugr_regs ``LLR_RD_LATENCY``
cycles after each request, and a table chosen at random for each load.

The netlist of commit 3b00cdb replays that testbench with every output equal to the RTL run
(``make gate UNIT=ugr_llr``, chapter Layout, section Reset from unknown values).
