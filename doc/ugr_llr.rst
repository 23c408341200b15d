ugr_llr
=======

ugr_llr passes the hard pairs from ugr_sbuf to the ugr_bf load engine through one register stage and
counts the ones of each page on the way. For a soft load it maps the region of every lane to its LLR,
adds the parity prior of a parity-assisted load, and passes the column to ugr_ms. Beside it, the
same column goes to ugr_cal with its regions instead of its LLRs.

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

``ms_llr_table_*`` is passed to ``llr_regs_table_*`` unchanged in the same cycle. The row and the prior
A (``regs_llr_prior``) that ugr_regs returns ``LLR_RD_LATENCY`` cycles later are loaded into held
registers, together with the ``assist`` field of the request, which follows it through a pipeline of
the same depth. The mapping uses them from the next cycle until those of the next request replace
them. A load must therefore send its table request at least ``LLR_RD_LATENCY + 1`` cycles before its
first soft column arrives, and a request while columns of an earlier load are still arriving changes
the LLRs of those that arrive ``LLR_RD_LATENCY + 1`` or more cycles after it.

Each ``sbuf_llr_soft_rsp`` column leaves on ``llr_ms_col`` exactly ``XOR_RD_LATENCY + 1`` cycles
later (3), whether or not the load is assisted, so columns keep their order and spacing. Lane l of
the column takes the LLR of entry {h, d} of the held row, where h is bit l of ``hard`` and d is bits
2l + 1 and 2l of ``diff``. The tag, column, ``last`` and the h line are passed unchanged.

When the held ``assist.valid`` is set, the column arriving in cycle t is read from the stripe
accumulator in the same cycle on ``llr_xor_rd_*`` (slot ``assist.slot``, the column of the
response), and ``xor_llr_rd_data`` is taken in cycle t + ``XOR_RD_LATENCY``. Lane l then gets +A when
bit l of the accumulator column is 0 and -A when it is 1, and the sum is saturated to -16 to 15.
Without assist no accumulator read is made and the LLRs are those of the table.

=======  =================================================================
Cycle    Soft column
=======  =================================================================
0        ``sbuf_llr_soft_rsp`` arrives, table lookup, accumulator read
1        staged
2        staged, ``xor_llr_rd_data`` added with saturation
3        ``llr_ms_col`` and ``llr_cal_col``
=======  =================================================================

``llr_xor_rd_valid`` and ``llr_xor_rd`` follow ``sbuf_llr_soft_rsp`` in the same cycle without a flop.

Calibration columns
-------------------

``llr_cal_col`` (``cal_col_t``) carries the tag, column, ``last``, the h line and the d word of the
same response, registered in the same cycle as ``llr_ms_col``, and ``llr_cal_col_valid`` is
``llr_ms_col_valid``. ugr_cal therefore sees every column of every soft load in the cycle in which
ugr_ms sees its LLRs, and it keeps those of the tag it samples. The d word is staged beside the LLRs,
which adds 512 bits to each of the three stages.

Assertions and verification
---------------------------

The checker ``ugr_llr_chk`` asserts the one-cycle pass-through of the hard pairs, the three-cycle
pass-through of the soft columns (every field except the LLRs), the same pass-through of every field
of the calibration columns with their valid equal to that of the LLR columns, and the five-cycle
count. It is
armed by ``ugr_chk_arm``. The forwarding of the table request and the accumulator read of an arriving
soft column are plain assignments, so the checker has no assertion of them, and the ugr_sbuf
testbench checks both.

The ugr_sbuf testbench (``make test-bench-sbuf``) checks the counts against a count of the planes it
wrote, including an all-ones page that is reported erased. It also checks every soft column against
its own lookup of a random table, with the row and prior returned by a model of ugr_regs
``LLR_RD_LATENCY`` cycles after each request, and a table chosen at random for each load. About half
of the loads are parity-assisted, with a random stripe slot and prior index. A model of ugr_xor
returns columns of its own random accumulator exactly ``XOR_RD_LATENCY`` cycles after each read and
random data in every other cycle. The testbench checks each accumulator read against the column that
arrived, the LLRs against its own sum and saturation, and that the number of reads equals the number
of assisted columns. Every calibration column is compared with the h line of the plane and the d
word of the slot that the testbench wrote, and its valid with that of the LLR column.

========================  =====  ===============================================================
make target               Seeds  Result
========================  =====  ===============================================================
``test-bench-sbuf``       1 2 3  pass, 1,043, 1,043 and 745 assisted columns and 1,937
                                 calibration columns each. A soft load of 149 columns takes 157
                                 cycles alone and 165 beside hard plane reads, two more than
                                 without the accumulator stages
``synth UNIT=ugr_llr``    none   51,214 cells (27,018 before the assist stages), setup slack
                                 +877 ps and hold slack +77 ps at the slow corner, worst path
                                 ``sbuf_llr_soft_rsp_valid`` to ``llr_xor_rd_valid`` between the
                                 port delays, run before the calibration columns were added
``gate UNIT=ugr_llr``     1      pass on the netlist of that synthesis, 10 of 10 outputs equal
                                 to the RTL run over all 81,910 cycles, run before the
                                 calibration columns were added
========================  =====  ===============================================================

The gate-level replay starts the netlist from unknown values (chapter Layout, section Reset from
unknown values).
