ugr_code
========

ugr_code holds the CODE shadow and compiles it into the three table slots. The shadow is the dense
base matrix of 20 block rows by 149 block columns and the four settings registers CODE_DIM, CODE_BF,
CODE_BF_THRESH and CODE_MS. A compile checks the code limits and writes the column lists of the
slot, one copy for each consumer, and the layer list of ugr_ms, together with the slot's entry of
``code_slot_cfg``. Each consumer then reads its copy by column pair, and ugr_ms reads the layer list
by entry, with a fixed latency.

Sources: ``ugr_code`` (shadow, settings, access and compile control, slot settings),
``ugr_code_compile`` (the column walk), ``ugr_code_lists`` (the list copies), ``ugr_code_layers``
(the layer walk and the layer list) and the generated constant table ``ugr_code_rom``. The bound
checkers are ``ugr_code_chk`` and ``ugr_code_layers_chk``.

Storage
-------

==============  ============  =====  =====  ====================================================
RAM             Wrapper       Width  Depth  Contents
==============  ============  =====  =====  ====================================================
shadow          ugr_ram_sp    180    149    column c at address c, entry of row r in bits
                                            9r + 8 (valid) and 9r + 7 to 9r (shift)
list copy (x4)  ugr_ram_1r1w  140    225    ``pair_list_t`` of pair p of slot s at address
                                            75 s + p
layer even      ugr_ram_1r1w  24     2304   ``circ[0]``, layer, first and last of entry i of slot
                                            s at address 768 s + i
layer odd       ugr_ram_1r1w  17     2304   ``circ[1]`` of entry i of slot s at address 768 s + i
==============  ============  =====  =====  ====================================================

The four list copies serve, in order, the ugr_bf load engine, decode engines 0 and 1, and ugr_verify.
Every copy is written by the compile in the same cycle, and each has its own read port, so the
consumers never wait for one another. The layer list is split into an even and an odd half because
the two circulants of an entry are placed in different cycles of the layer walk. A slot holds at most
768 entries, since no entry is empty. The settings of each slot (``code_cfg_t``) are registers.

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
odd column of pair 74. The column walk writes all 75 pairs of its slot. When it finds no error the
layer walk below follows, and ``code_regs_compile_done`` rises at its end. A failed compile ends after
the column walk and leaves the slot's layer list as it was.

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
6      CODE_ERR_MS_LIMIT        a min-sum iteration limit of 0 in CODE_MS
=====  =======================  ==========================================================

The settings checks (causes 5 and 6) are decided at the end of the column walk, so a code refused
for them ends as quickly as one refused for its matrix.

On success the slot's ``code_slot_cfg`` entry is written in the cycle that ``code_regs_compile_done``
rises, with R, C = R + 129, the circulant count, the number of layer-list entries and the settings
registers. On failure the entry is unchanged, but the slot's column lists may have been rewritten,
so the slot must not be used. This is safe because only the staging slot, which has no live job, is
ever compiled.

Compile skip
------------

``slot_current_q`` has one bit per slot. A compile that ends without error sets the bit of its slot,
a failed compile clears it, and any shadow write that the port takes (settings or entry, also one of
the value already held) clears every bit. A request for a slot whose bit is set is answered without a
walk: ``code_regs_compile_done`` is high with CODE_ERR_NONE in the second cycle after the request
when the shadow port is idle, and the slot settings and lists are left as they are, since they already hold the result of the same
shadow. After reset no bit is set, so the first compile of every slot walks. In a commit sequence the
staging slot rotates, so three commits of one shadow walk and the fourth skips.

Layer list
----------

The layer list holds, for every block row r below R that has circulants, the entries of layer r in
order, and the layers follow one another from row 0 up. ``code_slot_cfg.ms_slots`` is the number of
entries. A block row without circulants has no entry.

The previous layer of row r is row r - 1 and its next layer is row r + 1, where row 0 follows row
R - 1 because iterations wrap. A circulant (r, c) is shared with a neighbour when column c also has a
circulant in the neighbour's row. Each circulant falls into one of four groups.

=====  =====================================================
Group  Circulant (r, c)
=====  =====================================================
0      shared with the next layer only
1      shared with neither neighbour
2      shared with both neighbours
3      shared with the previous layer only
=====  =====================================================

The circulants of even columns form the even stream of the layer and those of odd columns the odd
stream. Each stream is sorted by group and, within a group, by increasing column. Entry k of the
layer holds element k of the even stream in ``circ[0]`` and element k of the odd stream in
``circ[1]``, so a layer has max(E, O) entries for E even and O odd circulants. The shorter stream
leaves ``circ`` of its last entries invalid (all zero). This pairs an even with an odd column in as
many entries as the layer allows, places the columns shared with the next layer early and those shared
with the previous layer late in each stream, and never leaves both halves of an entry empty. The first
entry of a layer has ``layer_first`` set and its last entry ``layer_last``, which is the same entry
for a layer of one entry.

The layer walk reads the shadow R + 1 times, one pass of C columns each. Pass p counts the circulants
of row p per stream and group, and at the end of the pass these counts give the start of each group
within its stream, the layer length and the address of the layer. Pass p also places every
circulant of row p - 1 from the counts of the previous pass, at the start of its group plus the
number of its group already placed, so the list is written without any search. The entries that the
shorter stream leaves empty are written into its half in cycles in which that half has no circulant
to write, and every pass has more such cycles than the 48 entries a layer can hold. The two list
RAMs are written from a register stage whose enables are flops held low by the reset, so the reset
is no longer used as logic. In simulation, where flops are random until the first clock edge, that
edge can write one stray entry into each list RAM. The entry is rewritten by the first compile of its
slot before any read of it, or lies at or beyond ``ms_slots`` of its slot, where no entry is read.
The last write is taken at the edge that ends the cycle in which the walk reports done. Three cycles between passes drain the
pipeline. The walk takes (R + 1) x (C + 3) cycles, so a whole compile
takes 2,674 cycles at R = 16 and 3,350 at R = 20 from the request to ``code_regs_compile_done``, as
``make test-bench-code`` measures them, inside the specification's limit of 8,000
(``CODE_COMPILE_CYCLES_MAX``).

List reads
----------

A request on any port (valid-only, slot below 3, pair below 75) returns ``pair_list_t`` exactly
``CODE_LIST_LATENCY`` = 2 cycles later, entry 0 for column 2 x pair and entry 1 for column
2 x pair + 1. The address is 75 x slot + pair, the RAM read takes one cycle and the output register
the second. The output is zero after reset and holds until the next request on that port. A read and a compile write of the
same address in one cycle return the old data, which cannot happen in operation because no consumer
reads the slot being compiled.

The ugr_ms port works the same way. A request (valid-only, slot below 3, index below 768) on
``ms_code_layer_*`` returns the ``layer_slot_t`` of entry ``index`` on ``code_ms_layer`` exactly
``CODE_LIST_LATENCY`` = 2 cycles later and holds it until the next request. It is zero after reset. Entries at or beyond
``ms_slots`` hold no defined value. The layer list of a slot changes only while that slot is
compiled, so the lists of the active and draining slots stay intact during a commit.

Checker
-------

Both checkers are armed by ``ugr_chk_arm``. ``ugr_code_chk`` asserts one compile at a time, a done
only for a requested compile, the compile within ``CODE_COMPILE_CYCLES_MAX`` cycles, a known cause, slot settings that change only on a successful compile of that
slot, a held shadow request, one shadow access outstanding, ``rvalid`` only for a read, a closed
shadow port before ``code_init_done`` and during a compile, matrix accesses inside the 20 x 149
window, and list requests inside the slot and pair ranges. For the layer list it asserts requests
inside the slot and entry ranges, an even column in ``circ[0]``, an odd one in ``circ[1]`` and at
least one of them valid in every entry read below ``ms_slots`` from a slot that is not being
compiled, ``layer_first`` on entry 0 and ``layer_last`` on the last entry, and an entry count between
half the circulant count and the circulant count. ``ugr_code_layers_chk`` asserts that the fill of
the shorter stream ends before each pass ends, that every circulant lands inside its layer, that no
layer is longer than 48 entries and that the list is written only during a layer walk.

Verification
------------

The unit testbench ``dv/code`` (``tb_code``) drives the shadow port, the four list ports and the
layer-list port directly. It reads back the default code after reset and compares it with the matrix
file of the reference model, compiles it, loads the model's R = 20 matrix through the shadow port,
then programs random legal codes with stray entries outside R x C and random settings, and codes
that break each limit alone and together, including a layer of exactly 48 and 49 circulants and
codes of exactly 768 and 769 circulants. The expected column lists and causes are computed in the
testbench from its own copy of the shadow. Every compile is checked for its cause, its slot settings
and its cycle count, and most are followed by a sweep of every pair of every valid slot on all four
ports at once, back to back, and then by random reads. The runs also cover a compile request that
arrives during an entry write, and a reset in the middle of a compile (column or layer walk)
followed by a shadow read as soon as the default code is loaded again. A min-sum limit of 0 is
compiled alone, behind a bad threshold and behind a bad R, for causes 6, 5 and 1. The testbench
keeps its own copy of the skip rule and checks that a skipped compile ends within four cycles and
that every other compile that passes R takes more cycles than a column walk. A directed sequence
compiles every slot twice, then writes a setting and an entry with their held values, and compiles
a refused limit of 0 twice.

After every successful compile the testbench reads the whole layer list of the slot and checks it
against its own copy of the shadow: every circulant of R x C appears exactly once, in the entry half
of its column parity and with its shift, the layers come in increasing order with ``layer_first``
and ``layer_last`` on their first and last entries, no entry is empty, each stream of a layer is
packed from the front and sorted by group and column, and ``ms_slots`` is the sum over the layers of
max(E, O). While every compile runs, the layer lists of the other valid slots are read at random
every cycle and compared with what was read after their own compile. Every R from 16 to 20 is
compiled, the code at R = 18 with rows 0 and 9 left without circulants, and the largest legal code
(R = 20, every column of weight 5, 745 circulants) is timed against the limit.

==================================  =========================================================
make target                         Result
==================================  =========================================================
``test-bench-code``, seeds 1 to 3   pass, 75 compiles of which 6 are skipped and 54 layer lists
                                    on seed 1, every cause produced, at most 3,350 cycles per
                                    compile (largest code), 2,980 cycles of initialization
``lint`` (Verilator -Wall, slang)   clean
``elab`` (Yosys)                    no latch, loop, undriven or multiply driven net
==================================  =========================================================

No property of this unit has a formal proof. The explicit flop enables added after commit 8dacb1e
are proved equivalent to that commit (chapter Formal verification, section Equivalence after a
split). The renamed flops and the field widths taken from the package are proved equivalent to
commit 3e0a2b2 by ``dv/formal/equiv_code.eqy``. The write register stage of the layer lists replaces
a gate of the write enables with ``rst_n``, which the equivalence setup could not prove, and it is
covered by the unit and top-level testbenches instead. The netlist synthesized on commit 3b00cdb, which has that change, passes ``make gate
UNIT=ugr_code`` over its first 20,000 cycles and one reset window, and so did the netlist of commit
8dacb1e (chapter Layout, section Reset from unknown values).
