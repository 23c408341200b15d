Algorithms
==========

The RTL and the reference model share the arithmetic below bit for bit.

Code conventions
----------------

The code is quasi-cyclic with lifting size Z = 256. The base matrix has R block rows (16 to 20) and
C = R + 129 block columns. Entry (r, c) is either empty or a circulant with shift s (0 to 255).

Check lane i of block row r involves bit lane (i + s) mod 256 of block column c. The syndrome
contribution of column c to row r is therefore the column rotated down by s, that is
``syn[r][i] ^= x[c][(i + s) % 256]``, and bit lane j of column c sees check lane (j - s) mod 256.

Codeword bit n is lane n mod 256 of column n / 256. Byte b of the codeword holds bits 8b to 8b + 7 with
bit 8b in its least significant position. Columns 0 to 128 are the information columns (33,024 bits).
Bytes 0 to 4,095 are user data and bytes 4,096 to 4,127 are metadata. The last four metadata bytes
(4,124 to 4,127) hold a CRC-32C of bytes 0 to 4,123 (reflected, polynomial 0x82F63B78, initial value
and final XOR 0xFFFFFFFF), stored least significant byte first. Columns 129 to C - 1 are parity.

The limits of a code are a column weight of at most 5, a layer (block row) weight of at most 48 and at
most 768 circulants. A commit refuses a code that breaks them, or whose R is outside 16 to 20.

The default code (R = 16, C = 145) is held in a generated constant table in the RTL. Its generator is
part of the reference model.

Bit-flipping decode
-------------------

A decode takes the hard page y (C x 256 bits), the code of the job's epoch and the settings of that
epoch: the thresholds T[0] to T[7] (3 bits each), the weight W (2 bits) and the iteration limit L (1 to
63). A commit refuses settings in which any T[k] is not greater than W, so that a zero syndrome never
causes a flip.

Load. The decision x starts equal to y and the syndrome S is H y. The ones count is the number of ones
in y and the zero count is C x 256 minus the ones count. The load syndrome weight is the number of ones
in S. When the decode is asked to check for an erased page and the zero count is at or below the erased
threshold, the result is erased and no decode runs. Otherwise, when S is zero the result is clean and
converged with zero iterations.

Slots. A pass visits the columns in pairs, one pair per slot. Slot j of a pass holds columns 2j and
2j + 1 (the second only when it is below C), so a pass has P = ceil(C / 2) slots (P has this meaning
only in this section). Slots are numbered t = 0, 1, 2 and so on from the start of the first pass.
Slot t belongs to pass k = t / P + 1 and uses the threshold T[min(k - 1, 7)].

Decision. In slot t, for every lane l of each column c of the pair, the unsatisfied count u is the sum,
over the circulants (r, s) of column c, of ``S_t[r][(l - s) % 256]``. The energy is u, plus W when
x[c][l] differs from y[c][l]. The bit flips when the energy is at or above the threshold. Both columns
of a pair decide on the same syndrome S_t. A flip is applied to x at once.

Flip delay. A flip decided in slot t reaches the syndrome seen by slot t + D and later, where D = 4
(the package parameter BF_FLIP_DELAY). S_{t+1} is S_t with the syndrome change of the flips decided in
slot t + 1 - D applied.

Stop. Before slot t runs, the decode converges when S_t is zero and no flip decided in slots t - D + 1
to t - 1 is still waiting to reach the syndrome. The reported iteration count is then ceil(t / P), the
number of passes of which at least one slot ran. This can happen in the middle of a pass. When t
reaches L x P the decode stops at the iteration limit. The waiting flips are then applied, and the
decode has converged when the resulting syndrome is zero. The iteration count is L.

Abort. A decode also stops, before a slot t that starts a pass (t mod P = 0), when the abort bit of its
tag is set. Convergence and the iteration limit take precedence over an abort at the same boundary.
The result of an aborted decode reports zero iterations. Its corrected bits are the ones in x XOR y
when it stopped, and they are not reported, because an aborted job completes with zero corrected bits.

Result. The result carries converged, clean, erased, aborted, the iteration count, the corrected bits
(the number of ones in x XOR y), the load syndrome weight and the ones count. Only a converged decode
that is not erased or aborted is drained to the verifier.

Verification
------------

The verifier recomputes the syndrome of the decoded codeword from its own copy of the column list and
computes the CRC-32C of bytes 0 to 4,123. A decode that converged but whose recomputed syndrome is not
zero or whose CRC does not match is a miscorrection.

Escalation
----------

Every read and decode of a job uses the tables of the epoch captured at admission.

========  ===============================================  ==================  ===================
Stage     Read offsets                                     On success          On failure
========  ===============================================  ==================  ===================
H         history offsets, zero on a miss                  CLEAN or HARD       R(0), or T with no
                                                                               retry rows
R(i)      retry row i of the page type (i below the row    RETRY               R(i + 1), T after
          count)                                                               the last row
T         valley estimate                                  RETRY               S
S         2P strobes around the stage-T offsets, where P   SOFT                UNCORRECTABLE
          is the strobe pair count of the page type
========  ===============================================  ==================  ===================

Stage H checks for an erased page, and an erased page completes ERASED. Stage H succeeds CLEAN when its
load syndrome is zero and HARD when the decode converged after at least one iteration. A success in
any stage still needs the verifier's approval. A miscorrection completes UNCORRECTABLE at once, with no
further stage.

A read that fails (a malformed page, a sense timeout or a flush of the channel) sets the sense_error
flag and counts as a failed decode of its stage, so escalation continues. When the read of stage T
fails, it is repeated at the same offsets up to T_READ_TRIES times in all (package parameter, 2),
because stage S needs a complete stage-T page as its reference. When every try has failed the job
completes UNCORRECTABLE.

The completion reports the offsets and the iterations and corrected bits of the read and decode that
decided the outcome. For an UNCORRECTABLE job that ran out of stages they are those of its last
decode and of the read that fed it, even when later reads failed (zero when no decode ran). The
steps field counts the reads issued after stage H, each try included. An ERASED job reports the
stage-H offsets. An ABORTED job reports zero iterations and corrected bits, the steps taken so far
and the offsets of its last read issued (zero before the first).

A stage S whose read or decode fails completes UNCORRECTABLE. After a RETRY or SOFT verdict the final
offsets are written to the read-level history. A CLEAN, HARD, ERASED, UNCORRECTABLE or ABORTED job
leaves the history alone.

Read rules
----------

A read request carries four signed offsets in DAC steps, a strobe count N (1, 2, 4 or 6) and a
strobe step. Offset k applies to read level k of the page type, and a page type that uses fewer
levels ignores the rest. With N = 1 the page is sensed at the offsets. A soft read has N = 2P for
the P strobe pairs (1 to 3) of the page type. The sequencer then returns N pages, and page k is
sensed at every offset plus ``(k even ? +1 : -1) x (k / 2 + 1) x step``, each sum saturated to the
signed 8-bit range. Page k carries strobe index k.

Soft regions
------------

The soft region of a bit is the 3-bit value {h, d}, where h is the bit of the stage-T read and d is the
number of soft strobes whose bit differs from h, saturated at 3. The region indexes the LLR table of
the job's epoch, page type and retention bucket. A positive LLR means bit 0, and LLRs are 5-bit two's
complement values.

Min-sum decode
--------------

The soft decoder is a layered offset min-sum decoder. It takes the channel LLR of every bit (5-bit two's
complement, -16 to 15, from the region table), the code of the job's epoch, the offset O (0 to 7), the
iteration limit L (1 to 63, with the rule for 0 in the section Commit and epochs of the chapter
Interface) and the fixed-iteration flag of that epoch. All arithmetic below is on integers, and
``sat(v, m)`` clamps v to the range -m to m.

State. Each bit n has a posterior P[n], 6-bit with the range -31 to 31, loaded as the channel LLR
clamped to -15 to 15. Each block row r and check lane i keeps the check message of every circulant of
the row in compressed form (the two smallest magnitudes of 3 bits each, the position of the smallest
and one sign per circulant). Every check message is zero before the first iteration.

Layer. An iteration visits the block rows r = 0 to R - 1 in order, and each block row is one layer.
For check lane i of layer r and each circulant (c, s) of the row, the bit is n = c x 256 + (i + s) mod
256, and

- ``Q = sat(P[n] - Rold, 31)``, where Rold is the message of this row to bit n from the previous
  iteration;
- ``m = min(|Q|, 7)`` is the magnitude that the row compares, and the sign of Q is 1 when Q is
  negative;
- ``min1`` and ``min2`` are the smallest and second-smallest m over the row's circulants (equal when the
  smallest occurs twice, and 7 for min2 in a row of one circulant), and ``S`` is the XOR of the signs;
- the new message to bit n has magnitude ``max(k - O, 0)``, where k is min2 for the circulant at which
  min1 occurred and min1 for the others, and its sign is S XOR the sign of Q;
- ``P[n] = sat(Q + Rnew, 31)``.

A block row without circulants is a layer that changes nothing and whose checks are satisfied.

The cap of 7 limits a message to 6 at an offset of 1, so the messages of a bit (at most five) sum to
at most 30, and a posterior that saturates at 31 still exceeds them with the sign of its decision.
With a larger cap a saturated posterior can hold less than its messages. When they later shrink, the
posterior falls below one of them, and Q takes the wrong sign for a bit whose decision is right.

Every P[n] of layer r is computed from the posteriors as they were after layer r - 1, so the result
of a layer does not depend on the order of its circulants, and a later layer always sees the writes
of every earlier layer. When the smallest magnitude occurs more than once the choice of its position
does not change any message.

Decision. The hard decision of bit n is 1 when P[n] is negative and 0 otherwise, and the channel
decision is that of the loaded posterior.

Stop. Iteration k is clean when, for every layer r, the check equations of row r are satisfied by the
decisions of the posteriors that layer r wrote, and no posterior write of the iteration changed a
decision. A clean iteration leaves every decision where it was through the whole iteration, so the
decisions then form a codeword. Unless
the fixed-iteration flag is set, the decode stops after the first clean iteration and reports it as its
iteration count. Otherwise, and when no iteration is clean, it stops after iteration L and reports L.
The decode has converged when its last iteration was clean.

Abort. The decode stops before a layer when the abort bit of its tag is set and reports aborted with
zero iterations and corrected bits. Convergence and the iteration limit take precedence over an abort
at the same boundary.

Result. The corrected bits are the number of ones in the decisions XOR h, where h is the hard page of
stage T. Only a converged decode that is not aborted is drained to the verifier.

Read-level history
------------------

The history holds read offsets that succeeded, for 4,096 keys in 1,024 sets of four ways. The key of a
job is {die, ptype, group} (17 bits), where the group is ``block >> HIST_CFG.group_shift``. The set is
``group[9:0] XOR ({die, ptype} << 5)``. An entry holds a valid bit, the key and four offsets.

A lookup of a key that is held in its set is a hit. It returns the entry's offsets and makes the way
the most recently used. A miss returns zero offsets and changes nothing. An update of a key that is held
overwrites its offsets, and an update of a key that is not held writes it into the victim way, which is
the lowest-numbered invalid way or, when every way is valid, the least recently used. Either way the
written way becomes the most recently used. Recency is kept as a rank per way (0 most recent, 3 least).
A way that becomes the most recently used takes rank 0, and one is added to the rank of every way
whose rank was below the old rank of that way.
A clear makes every way invalid and sets the rank of way w to w. Lookups and updates take effect one at
a time in the order in which the history accepts them.

Valley estimator
----------------

The estimator sees one observation per completed read of stages H and R that reached a decode: the read
offsets, the ones count and the load syndrome weight. A failed read and an erased page give none.
Per job it keeps the best observation (least syndrome weight, the earlier on a tie) and the second best
(the least syndrome weight among the others, the earlier on a tie). A new observation with a syndrome
weight below the best makes the best second and itself best. Any other new observation replaces the
second when there is none or when its weight is below the second's.

For read level k (0 to 3) the estimate is ``T[k] = sat8(B[k] + sat(D[k], E))``, with the page type's
estimator settings from the job's epoch (ones gain Go, syndrome gain Gs, limit E) and

- ``D[k] = Ds[k] + Do[k]``;
- ``Ds[k] = ((B[k] - S2[k]) x Gs) >>> 3`` when there is a second observation, and 0 otherwise, so that
  the estimate moves beyond the best read, away from the second best;
- ``e = ones(B) - 128 x C``, the excess of ones over half the page, and
  ``Do[k] = -(-1)^k x sign(e) x ((|e| x Go) >> 8)``, which moves the even levels down and the odd levels
  up when the page reads too many ones;

where B and S2 are the offsets of the best and second-best observations, ``>>>`` is an arithmetic shift
(floor), and ``sat8`` clamps to -128 to 127. A job with no observation is estimated at zero offsets.
