ugr_code
========

ugr_code holds the CODE shadow and compiles it into the three table slots. The shadow is the dense
base matrix of 20 block rows by 149 block columns and the four settings registers CODE_DIM, CODE_BF,
CODE_BF_THRESH and CODE_MS. A compile checks the code limits and writes the column lists of the
slot, one copy for each consumer, together with the slot's entry of ``code_slot_cfg``. Each consumer
then reads its copy by column pair with a fixed latency.

Sources: ``ugr_code`` (shadow, settings, access and compile control, slot settings),
``ugr_code_compile`` (the column walk), ``ugr_code_lists`` (the list copies) and the generated
constant table ``ugr_code_rom``. The bound checker is ``ugr_code_chk``.

Storage
-------

==============  ============  =====  =====  ====================================================
RAM             Wrapper       Width  Depth  Contents
==============  ============  =====  =====  ====================================================
shadow          ugr_ram_sp    180    149    column c at address c, entry of row r in bits
                                            9r + 8 (valid) and 9r + 7 to 9r (shift)
list copy (x4)  ugr_ram_1r1w  140    225    ``pair_list_t`` of pair p of slot s at address
                                            75 s + p
==============  ============  =====  =====  ====================================================

The four list copies serve, in order, the ugr_bf load engine, decode engines 0 and 1, and ugr_verify.
Every copy is written by the compile in the same cycle, and each has its own read port, so the
consumers never wait for one another. The settings of each slot (``code_cfg_t``) are registers.

Reset and the default code
--------------------------

After reset the settings registers hold the package defaults and the unit walks the shadow once. The
walk looks up one entry per cycle in ``ugr_code_rom`` and writes a shadow word after the last row of
each column, so it takes 20 x 149 = 2,980 cycles. ``code_init_done`` then rises and stays high. The
shadow port is closed (``code_regs_shadow_ready`` low) until then. Every slot entry of
``code_slot_cfg`` resets to zero, and no slot holds lists until its first compile.

Shadow access
-------------

A request is taken when ``code_regs_shadow_ready`` is high, which is while the unit is idle and no
compile is waiting. The port then stays closed until the access has finished.

=====================  ==========================================================================
Request                Handling
=====================  ==========================================================================
settings write         the register is written at the handshake
settings read          ``rvalid`` and the data one cycle after the handshake
entry read             shadow word read at the handshake, ``rvalid`` and the entry two cycles
                       after it (bits [8] valid and [7:0] shift, other bits zero)
entry write            read, merge and write back, the port reopens two cycles after the handshake
=====================  ==========================================================================

Settings reads return the fields at the positions of the register map and zero elsewhere. The shadow
stores every entry of the 20 x 149 window whatever R is.

Compile
-------

``regs_code_compile_valid`` is held as a pending request until the shadow port is idle, so a compile
that arrives during an entry write starts after the write. The shadow port stays closed from the
request to the cycle in which ``code_regs_compile_done`` is high.

The compile first checks R. When R is outside 16 to 20 it ends within four cycles with
CODE_ERR_ROWS and writes nothing. Otherwise it reads one shadow word per cycle for columns 0 to 148
through a pipeline of five stages.

=====  ===========================================================================================
Stage  Work
=====  ===========================================================================================
1      shadow word returned, entries of rows at or above R and of columns at or above C dropped
2      circulants counted within groups of four rows, layer counts updated
3      rank of every circulant within its column and the column weight, from a tree of adds
4      the first five circulants packed in row order into a ``col_list_t``, circulant total and
       column-weight check updated
5      an odd column (or column 148) completes the pair, which is written to all four copies
=====  ===========================================================================================

A column list holds the circulants of the column in increasing row order in entries 0 up, and
invalid (all-zero) entries after them. Columns at or beyond C get only invalid entries, including the
odd column of pair 74. A compile writes all 75 pairs of its slot and takes 157 cycles from the
request to ``code_regs_compile_done`` as measured by the testbench, far inside the limit of 8,000.

When several rules are broken, the cause reported is the first of the list below. A code with more
than 768 circulants always has a column of weight 6 or more, because 149 columns of weight 5 hold only
745, so its count is reported ahead of the column weight to keep that cause reachable.

=====  =======================  ==========================================================
Order  Cause                    Rule
=====  =======================  ==========================================================
1      CODE_ERR_ROWS            R outside 16 to 20
2      CODE_ERR_CIRCS           more than 768 circulants in R x C
3      CODE_ERR_COL_WEIGHT      a column with more than 5 circulants
4      CODE_ERR_LAYER_WEIGHT    a row with more than 48 circulants
5      CODE_ERR_THRESH          a threshold T[k] not greater than W
=====  =======================  ==========================================================

On success the slot's ``code_slot_cfg`` entry is written in the cycle that ``code_regs_compile_done``
rises, with R, C = R + 129, the circulant count and the settings registers. On failure the entry is
unchanged, but the slot's lists may have been partly rewritten, so the slot must not be used. This is
safe because only the staging slot, which has no live job, is ever compiled.

The layer lists of ugr_ms are not built yet. They will come from a second walk over the same shadow
words after the column walk, which ends well inside the 8,000-cycle budget. That walk will order each
layer with the columns it shares with the next layer first and those it shares with the previous
layer last, pair even and odd columns in each cycle slot, and write a fifth list RAM for the ugr_ms
port.

List reads
----------

A request on any port (valid-only, slot below 3, pair below 75) returns ``pair_list_t`` exactly
``CODE_LIST_LATENCY`` = 2 cycles later, entry 0 for column 2 x pair and entry 1 for column
2 x pair + 1. The address is 75 x slot + pair, the RAM read takes one cycle and the output register
the second. The output holds until the next request on that port. A read and a compile write of the
same address in one cycle return the old data, which cannot happen in operation because no consumer
reads the slot being compiled.

Checker
-------

``ugr_code_chk`` asserts one compile at a time, a done only for a requested compile, the compile
within 8,000 cycles, a known cause, slot settings that change only on a successful compile of that
slot, a held shadow request, one shadow access outstanding, ``rvalid`` only for a read, a closed
shadow port before ``code_init_done`` and during a compile, matrix accesses inside the 20 x 149
window, and list requests inside the slot and pair ranges.

Verification
------------

The unit testbench ``dv/code`` (``tb_code``) drives the shadow port and the four list ports directly.
It reads back the default code after reset and compares it with the matrix file of the reference
model, compiles it, loads the model's R = 20 matrix through the shadow port, then programs random
legal codes with stray entries outside R x C and random settings, and codes that break each limit
alone and together, including a layer of exactly 48 and 49 circulants and codes of exactly 768 and
769 circulants. The expected column lists and causes are computed in the testbench from its own
copy of the shadow. Every compile is checked for its cause, its slot settings and its cycle count,
and most are followed by a sweep of every pair of every valid slot on all four ports at once, back to
back, and then by random reads. The runs also cover a compile request that arrives during an entry
write, and a reset in the middle of a compile followed by a shadow read as soon as the default code
is loaded again.

=============================  =========================================================
Run                            Result
=============================  =========================================================
tb_code, seeds 1 to 3          pass, 48 compiles each, every cause produced, 157 cycles
                               per compile, 2,980 cycles of initialization
Verilator -Wall, slang         clean
Yosys elaboration              no latch, loop, undriven or multiply driven net
=============================  =========================================================

No formal proof and no gate-level run has been made of this unit.
