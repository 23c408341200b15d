Reference model
===============

The reference model is a Python package (``dv/model/ugr_model``) that works one job at a time. It
encodes user data, programs and senses cells, decodes with a bit-exact copy of the bit-flipping
decoder, applies the verifier and the escalation policy, and writes the files that the testbench
reads. It is written from the chapters Algorithms and Interface. Its constants, encodings and register
addresses are read from the package ``ugr_pkg``, so they have one source.

=================  ==================================================================
Module             Content
=================  ==================================================================
``code``           base matrix, syndrome, limit checks, parity-part inverse
``codegen``        generator of the default and alternative base matrices and the ROM
``bfstats``        failure rate and iterations of the decoder at given raw error rates
``encoder``        systematic encoder, byte and bit order
``crc``            CRC-32C
``bf``             bit-flipping decoder
``verify``         syndrome recheck and CRC check
``escalation``     epochs, stages H and R, completion record
``cells``          Gray code, read levels, sensing, strobes, soft regions
``voltage``        cell-voltage generator and directed word lines
``regs``           register writes of the configuration script
``files``          writers and readers of the testbench files
``case``           case generator
=================  ==================================================================

Stage T, stage S, the read-level history, the region-to-LLR mapping, the min-sum decoder and the
floating-point sum-product decoder are not modelled yet. Until they are, the escalation module reads
stage H at zero offsets and ends a job UNCORRECTABLE after its last retry row.

The suite runs with ``python3 -m pytest dv/model/tests -q`` from the repository root. A case folder is
written with ``PYTHONPATH=dv/model python3 -m ugr_model.case CASE.toml OUTDIR``.

Code
----

The default code (R = 16, C = 145) and the alternative code (R = 20, C = 149) are held as text in
``dv/tests/cases/code_r16.txt`` and ``code_r20.txt``. The generator ``ugr_model.codegen`` rebuilds
both files and the constant table ``ugr_code_rom.sv`` from fixed seeds, and ``--check`` compares them
with the committed copies instead of writing.

Every column of both codes has weight 5. Parity columns of weight 3 leave small clusters of errors
that the bit-flipping decoder cannot flip, and a code with weight-4 information columns and weight-3
parity columns fails about a quarter of its codewords at a raw bit error rate of 0.003. The parity part has a circulant pattern of odd
column weight. Because Z is a power of two, a block matrix of circulants is invertible exactly when
its pattern is invertible over GF(2), so the parity part is invertible for every choice of shifts.
Shifts are chosen greedily, column by column, among random candidates that close no 4-cycle, and are
then improved one shift at a time to remove 6-cycles.

=====  =====  ===========  ============  ========  ============
R      C      Circulants   Layer weight  4-cycles  6-cycles / Z
=====  =====  ===========  ============  ========  ============
16     145    725          45 to 46      0         1,363
20     149    745          37 to 38      0         360
=====  =====  ===========  ============  ========  ============

The text form starts with a line holding R and C in hex. Then follow R lines of C entries, each entry
three hex digits with the CODE register encoding (bit 8 valid, bits 7 to 0 the shift), so the file is
also the list of CODE window writes.

The encoder computes the syndrome of the information columns with the parity columns at zero and
multiplies it by the inverse of the parity part, which the model computes once per code by block
elimination over the circulant ring.

Bit-flipping decoder
--------------------

``bf.decode`` is a transcription of the section Bit-flipping decode of the chapter Algorithms. It
decodes a batch of pages at once, and each page of the batch follows the rules alone. A slower
bit-by-bit transcription in the tests checks it.

The default settings are T = 5, 4, 3, 3, 3, 3, 3, 3 (T[0] first), W = 1 and L = 10. The first pass
flips only bits whose five checks all fail. Compared with a schedule that starts at 4, this costs
about one pass at low error rates and removes most failures at high ones.

The results below were measured with ``python3 -m ugr_model.bfstats`` on the default code with these
settings, 2,000 codewords per point, each bit flipped independently at the stated rate. The decoder is
symmetric, so the all-zero codeword stands for any. Failures are decodes that did not converge, and
the iteration columns cover the decodes that converged. No decode converged to a wrong codeword.

===============  ========  ===================  ==============
Raw error rate   Failures  Average iterations   Most iterations
===============  ========  ===================  ==============
0.0020           0         2.92                 4
0.0025           0         3.06                 4
0.0030           0         3.20                 5
0.0040           0         3.80                 6
0.0045           0         4.25                 9
0.0050           25        4.93                 10
===============  ========  ===================  ==============

The decoder therefore averages about three iterations at a raw bit error rate of 0.0025. A cell
sigma of 12.5 DAC steps gives that rate (between 0.0021 and 0.0026 depending on the page type).

Escalation
----------

``escalation.run_job`` follows the section Escalation of the chapter Algorithms for stages H and R. The
completion holds tag, status, corrected_bits, iterations, steps, final_offsets, epoch and the two
flags. A read that fails sets sense_error and counts as a failed decode, and the offsets, iterations
and corrected bits stay those of the last decode that ran. A converged decode that fails the verifier
ends the job UNCORRECTABLE at once. The information bytes of a verified decode are the expected DRAM
contents.

Cells and sensing
-----------------

A word line holds 38,144 cells (149 x 256, the longest codeword). Each cell stores one of 16 states,
and each state carries one bit for each of the four page types. A page of page type p holds bit p of
the state of every cell. Page address, word line and page type are related by

* word line = page / 4
* page type = page mod 4

and a request whose ptype differs from page mod 4 is a testbench error. A codeword of C block columns
occupies cells 0 to C x 256 - 1, so codeword bit n is bit p of cell n.

The states are placed on a voltage scale in DAC steps, the unit of a read offset. Read level k (1 to
15) lies between states k - 1 and k at V(k) = 64k - 32 DAC steps. The state-to-bit map is a Gray code,
so each read level changes the bit of exactly one page type, and the erased state (state 0) reads 1 on
every page.

=====  ====  ====  ====  ====  =====  ====  ====  ====  ====
State  pt 3  pt 2  pt 1  pt 0  State  pt 3  pt 2  pt 1  pt 0
=====  ====  ====  ====  ====  =====  ====  ====  ====  ====
0      1     1     1     1     8      0     1     1     0
1      1     1     1     0     9      0     0     1     0
2      1     1     0     0     10     1     0     1     0
3      1     1     0     1     11     1     0     1     1
4      1     0     0     1     12     0     0     1     1
5      1     0     0     0     13     0     0     0     1
6      0     0     0     0     14     0     1     0     1
7      0     1     0     0     15     0     1     1     1
=====  ====  ====  ====  ====  =====  ====  ====  ====  ====

Each page type therefore uses three or four read levels. Read level j of a page type is the j-th of
its levels in ascending order, and offset j of a read request moves it.

=========  ==================  ========================
Page type  Array levels        Nominal voltages (steps)
=========  ==================  ========================
0          1, 3, 5, 11         32, 160, 288, 672
1          2, 8, 13, 15        96, 480, 800, 928
2          4, 7, 9, 14         224, 416, 544, 864
3          6, 10, 12           352, 608, 736
=========  ==================  ========================

A cell holds an integer voltage v in DAC steps. A page of type p with n levels (3 or 4) is sensed at
the signed offsets o[0] to o[3] as

    bit = 1 XOR (the number of j below n with V(level j) + o[j] <= v) mod 2

where offsets j of n and above are ignored. This rule is exact for every offset, including offsets
that move one level past its neighbour. With offsets of zero and voltages inside their states, the bit
is the Gray-code bit of the state.

A soft read of 2P strobes senses page k (0 to 2P - 1) at the offsets
``o[j] + (k even ? +1 : -1) x (k / 2 + 1) x step``, each saturated to -128 to 127, in the order k = 0,
1, 2 and so on. A read of one strobe senses at the offsets themselves.

Voltage generator
-----------------

The generator draws each cell's voltage from a Gaussian around its state, shifts it for retention,
adds read-disturb noise, and rounds the result to an integer. The mean of state s is 64s (the erased
state is at -64). Its standard deviation is sigma for programmed states and sigma_erased for the
erased state. Retention moves every programmed state down by ``retention[bucket] x s / 15`` DAC
steps, so higher states lose more. Read disturb adds to each cell of states 0 to 3 an exponentially
distributed upward step with mean ``disturb x (4 - s) / 4``. Every word line has a random generator of
its own, seeded from the case seed, channel and job index, so a case gives the same files on every
run.

Directed word lines are built differently.

============  =====================================================================================
Kind          Construction
============  =====================================================================================
noise         the Gaussian generator above
clean         voltages near the state means, clipped at least 4 steps inside the read levels, so
              every page reads without error at zero offsets
errors        a clean word line in which exactly n cells of the codeword are moved across one of
              the requested page type's own levels, so that page has exactly n raw bit errors at
              zero offsets and the other pages none
retry         cells placed within a few steps of the levels of the requested page type moved by
              the offsets of one retry row, so the page reads without error at those offsets and
              with more than one percent of errors at zero offsets or at offsets 8 steps away
erased        every cell in the erased state
bad_crc       a clean word line whose codeword was encoded from data with an inverted CRC field
hopeless      the Gaussian generator with sigma 48, which fails every stage
============  =====================================================================================

The requested page holds a codeword. The other three pages of its word line hold random bits.

Case descriptions
-----------------

A case description is a TOML file in ``dv/tests/cases``. Every key is optional.

==================  =================================================================================
Key                 Meaning
==================  =================================================================================
seed                seed of every random choice
code                matrix file of the code, ``code_r16.txt`` when absent
program_code        write the CODE window even for the default code
erased_threshold    ERASED_THRESH, 256 when absent
bf                  table with thresholds, weight and iter_limit
cells               table with sigma, sigma_erased, retention (8 values) and disturb
retry.rows          four lists, one per page type, of retry rows of four offsets
epochs              array of tables, each with retry.rows, giving the retry tables of epochs 2, 3
                    and so on
epoch_count         number of epochs the run may reach, 1 + the length of epochs when absent
tag_share           four numbers of tags, one per channel, instead of the even split
jobs                array of tables: channel, kind, count, ptype, bucket, gap, errors (kind errors),
                    row (kind retry), fail_reads and abort
==================  =================================================================================

Each job gets a word line of its own. Job n of a channel has die n mod 8, plane (n / 8) mod 4, block
256 + n / 32 and a random word line, and a random page type unless the job fixes one. The tags are
split evenly among the channels in use, and job n takes tag n modulo its channel's share. The
configuration script checks the block identifier, sets DATA_BASE to 0x10_0000_0000 and META_BASE to
0x20_0000_0000, writes the tables and the decoder settings, commits, checks that epoch 1 is active,
enables the channels in use and starts the request lists. A case whose code or settings a commit would
refuse, or that has a key not listed above, is rejected.

Epoch 1 takes the top-level retry rows. Epoch n from 2 on takes entry (n - 2) mod k of the k tables
of ``epochs``, so a long run can commit often with a few tables. Every epoch shares the code and the
decoder settings. A job gets one expected completion and one read list for every epoch from 1 to
epoch_count, because the model cannot know which epoch a job captures when a commit falls inside
the traffic. The row of a retry job names a row of epoch 1.

``fail_reads`` lists reads of the job, counted from 0 for the stage-H read, that the testbench will
make fail (by a timeout, a malformed page or a flush). The model treats them as the Escalation
section of the Algorithms chapter does: the flag sense_error is set and the read counts as a failed
decode of its stage. ``abort = true`` marks a job that a test may abort. It gets an extra ABORTED
completion for every epoch from 0 to epoch_count, with zero iterations and corrected bits and no
data. Its steps, offsets and flags depend on when the abort came, so their care bits are clear, and
the testbench checks steps and offsets against the reads it saw.

=====================  ==========================================================================
Case                   Content
=====================  ==========================================================================
``smoke``              every job kind on channel 0, with two retry rows per page type
``hard_traffic``       32 noise jobs per channel at sigma 12.5, averaging three iterations
``retry_rows``         pages clean only at retry rows 0, 3, 4 and 31, and hopeless pages with and
                       without retry rows
``code_r20``           the R = 20 code written to the CODE shadow before the first commit
``bf_limit``           decoder settings other than the defaults, with an iteration limit of 3
``top_abort``          abortable jobs on channel 2 (a clean, a hopeless and noise pages) with an
                       iteration limit of 60, noise traffic on the others
``top_quiesce``        three retry jobs and noise on channel 1, noise on the others
``top_flush``          a retry job on channel 3 whose stage-H read fails, noise on the others
``top_commit``         three epochs whose retry tables hold the good row of the retry pages at
                       rows 2, 1 and 0, and a row that only epoch 1 has
``top_commit_rate``    the hard traffic of ``top_throughput`` with 12 epochs of two alternating
                       retry tables (``top_commit_rate_long``: 200 jobs per channel, 32 epochs)
=====================  ==========================================================================

The top-level cases, named after their tests, are described in the Testbench chapter. The table
lists those that use the keys above.

Case folder
-----------

The case generator turns a case description into a folder of files.

============================  =========================================================
File                          Content
============================  =========================================================
``array<n>.idx``              word lines of the NAND array of channel n (0 to 3)
``array<n>.hex``              cell voltages of those word lines
``req<n>.txt``                request list of channel n
``apb.txt``                   configuration script
``cpl.txt``                   expected completions of every channel
``reads.txt``                 offsets of every read of every job and epoch
``fail.txt``                  reads that the testbench makes fail
``epoch<n>.txt``              shadow writes of the retry tables of epoch n (2 to epoch_count)
``dram.hex``                  expected DRAM images of the jobs that write data
============================  =========================================================

Every file is hexadecimal text without a ``0x`` prefix, one record per line, with the fields
separated by single spaces in a fixed order, so that ``$fscanf`` with ``%h`` fields or ``$readmemh``
reads it. Signed fields are two's complement at the stated width.

NAND array file
^^^^^^^^^^^^^^^

``array<n>.idx`` starts with one line holding the number of word lines N. Then follow N lines, one per
word line, in the order of their cells in ``array<n>.hex``.

=====  =====  ==============================
Field  Width  Meaning
=====  =====  ==============================
die    3      die
plane  2      plane
block  12     block
wl     10     word line (page / 4)
=====  =====  ==============================

``array<n>.hex`` is a ``$readmemh`` file of 16-bit words, one per line. Word line i of the index
occupies lines i x 38,144 to i x 38,144 + 38,143, cell 0 first. Each word is the signed cell voltage
in DAC steps. A read of a word line that is not in the index is a testbench error. The array does not
change during a run, so a page reads the same at the same offsets every time. A page of a code with C
block columns is sensed from cells 0 to C x 256 - 1 and returned as C x 4 beats. The read request
does not carry C, so the testbench gives each BFM the C of the case's code.

Request list
^^^^^^^^^^^^

``req<n>.txt`` holds the requests of channel n in the order in which they are presented, one per
line. The line number (from 0) is the request index.

======  =====  ================================================================
Field   Width  Meaning
======  =====  ================================================================
gap     32     cycles to wait after the previous request of the list was
               accepted (or after the start of traffic) before presenting this one
tag     6      tag
die     3      die
plane   2      plane
block   12     block
page    12     page
ptype   2      page type (page mod 4)
bucket  3      retention bucket
flags   8      bit 0: duplicate, presented while the tag is in flight and
               expected to be dropped; other bits zero
======  =====  ================================================================

Tags are shared by the four channels. Unless the duplicate flag is set, the testbench holds a request
until every earlier job of that tag, on any channel, has completed, so the list can reuse tags freely.

Configuration script
^^^^^^^^^^^^^^^^^^^^

``apb.txt`` is replayed on the APB port from reset, in parallel with the request lists. Every line
has an opcode character and three fields of up to 32 bits.

======  =========  ==============  ===========  =============================================
Opcode  Field 1    Field 2         Field 3      Action
======  =========  ==============  ===========  =============================================
W       address    data            pslverr      write, and check PSLVERR against field 3
R       address    expected value  mask         read, and check (PRDATA & mask) == value and
                                                PSLVERR low
P       address    expected value  mask         read repeatedly until (PRDATA & mask) == value
D       cycles     0               0            wait
E       count      0               0            wait until count completions have arrived on
                                                all channels together
G       0          0               0            start presenting the request lists
======  =========  ==============  ===========  =============================================

Table writes use the shadow windows of the register map, and a commit is a write of the commit
register followed by a poll of the commit status and a check of the epoch. Request lists are not
presented before the ``G`` line, which normally follows the first commit.

Expected completions
^^^^^^^^^^^^^^^^^^^^

``cpl.txt`` holds one line per job and epoch. A job is named by its channel and request index. When a
job could capture either of two epochs (a commit under traffic), it has one line for each, and the
scoreboard takes the line whose epoch matches the epoch seen at admission.

==============  =====  ==========================================================
Field           Width  Meaning
==============  =====  ==========================================================
chan            2      channel
index           32     request index in ``req<chan>.txt``
tag             6      tag
status          3      completion status (encoding of ``cpl_status_e``)
corrected_bits  16     corrected bits of the deciding decode
iterations      8      iterations of the deciding decode
steps           6      reads issued after stage H
offset0..3      8      final offsets, signed, four fields
epoch           16     epoch number
flags           2      bit 0 sense_error, bit 1 xfer_error
image           32     image number in ``dram.hex``, or ffffffff for no data
care            8      fields checked: bit 0 status, bit 1 corrected_bits,
                       bit 2 iterations, bit 3 steps, bit 4 offsets, bit 5 epoch,
                       bit 6 flags, bit 7 DRAM data
==============  =====  ==========================================================

A job whose outcome depends on timing (an abort, for example) clears the care bits of the fields that
the model cannot predict. A job that may be aborted has, for each epoch, its real line and an ABORTED
line, and the scoreboard takes the one whose status matches. A request with the duplicate flag has
no line.

Read lists and failed reads
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``reads.txt`` holds one line per read that the model issues for a job in an epoch, the stage-H read
first and failed reads included.

======  =====  ==============================================
Field   Width  Meaning
======  =====  ==============================================
chan    2      channel
index   32     request index
epoch   16     epoch number
read    8      read number, 0 for stage H
offset  8      four fields, the offsets of the read, signed
======  =====  ==============================================

``fail.txt`` holds one line {chan, index, read} per read listed in a job's ``fail_reads``. The
``epoch<n>.txt`` files use the opcodes of the configuration script and hold only shadow writes, so
that a test can replay one and then commit when it chooses.

Expected DRAM image
^^^^^^^^^^^^^^^^^^^

``dram.hex`` is a ``$readmemh`` file of 256-bit words (64 hex digits, most significant first). Image m
occupies words m x 129 to m x 129 + 128. Words 0 to 127 are the user data that a job of tag t writes
at DATA_BASE + t x 4,096 + 32w, and word 128 is the metadata at META_BASE + t x 32. Byte lane b of a
word (bits 8b + 7 to 8b) is codeword byte 32w + b, as on the AXI data bus. The scoreboard compares the
DRAM contents of the tag with the image when the completion arrives. It takes DATA_BASE and META_BASE
from the writes of the configuration script.

Tests
-----

The suite in ``dv/model/tests`` checks the code limits, the absence of 4-cycles, the rank of the
parity part, the ROM against the default matrix, the CRC check value (0xE3069283 for ``123456789``),
a zero syndrome for encoded data of both codes, the sensing rule and the Gray code, error-free reads
at zero noise, the directed word lines, the decoder against known patterns and against the bit-by-bit
transcription, the stop rule with flips in flight, the escalation stages, and the case files, including the lines
and read lists per epoch, the cycling of the epoch tables, failed reads, the ABORTED lines and the tag
shares. It runs in about 20 seconds. The measurements of ``bfstats`` and ``codegen --check`` take minutes and are not
part of the suite.
