ugr_llr
=======

ugr_llr passes the hard pairs from ugr_sbuf to the ugr_bf load engine through one register stage and
counts the ones of each page on the way. The region-to-LLR mapping comes with the soft path.

Pipeline
--------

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

The checker ``ugr_llr_chk`` asserts the one-cycle pass-through and the five-cycle count. The counts are
checked by the ugr_sbuf testbench against a count of the planes it wrote, including an all-ones page
that is reported erased.
