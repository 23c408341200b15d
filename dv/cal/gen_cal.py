#!/usr/bin/env python3
"""Stimulus and expected values of the ugr_cal unit test, from the reference model.

usage: gen_cal.py OUT_DIR SEED...
Each seed gets OUT_DIR/SEED with ops.txt (one operation a line), cols.hex (h line and d word of
every loaded column) and words.hex (decoded line of every drained column).
"""

import argparse
import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from ugr_model import cal  # noqa: E402
from ugr_model.escalation import Status  # noqa: E402
from ugr_model.pkg import const  # noqa: E402

LIFT = const("LIFT")
COLS_MAX = const("COLS_MAX")
NUM_TAGS = const("NUM_TAGS")
NUM_SLOTS = const("NUM_SLOTS")
NUM_PTYPES = const("NUM_PTYPES")
NUM_BUCKETS = const("NUM_BUCKETS")
LLR_W = const("LLR_W")
K_MAX = (1 << const("CAL_K_W")) - 1
RANDOM = 0xFFFFFFFF
SETTLE = 16
SATURATE = (1 << 16) + 3
BURST_GAP = 8
STORM_SAMPLES = 30
STORM_GAP = 6
TABLE_SCALE = 255
TABLE_COLS = 149

# verdict checks as bits: converged, syndrome good, CRC good
CONVERGED, SYNDROME_OK, CRC_OK = 4, 2, 1
PASSED = CONVERGED | SYNDROME_OK | CRC_OK


def hex_lanes(values, width):
    value = 0
    for lane, item in enumerate(values):
        value |= int(item) << (lane * width)
    return f"{value:0{(len(values) * width + 3) // 4}x}"


def verdict_success(checks):
    """The success bit of ugr_verify: converged, syndrome good and CRC good."""
    return checks == PASSED


def llr_word(row):
    value = 0
    for index, item in enumerate(row):
        value |= (int(item) & ((1 << LLR_W) - 1)) << (index * LLR_W)
    return value


class Stimulus:
    def __init__(self, seed):
        self.rng = np.random.default_rng([0xCA1, seed])
        self.ops = []
        self.cols = []
        self.words = []
        self.model = cal.Histogram()
        self.enable = 1
        self.k = 0
        self.age = cal.AGE_DEFAULT
        self.scale = cal.SCALE_DEFAULT
        self.minimum = 1
        self.skip = 0
        self.active = 0
        self.shadow = [(3, 8)] * NUM_PTYPES
        self.seq_cfg = [[(3, 8)] * NUM_PTYPES for _ in range(NUM_SLOTS)]
        self.next_tag = 0

    # primitive operations
    def op(self, name, *fields):
        self.ops.append(" ".join([name] + [f"{int(v):x}" for v in fields]))

    def tag(self):
        self.next_tag = (self.next_tag + 7) % NUM_TAGS
        return self.next_tag

    def config(self, enable=None, k=None, age=None, scale=None, minimum=None):
        self.enable = self.enable if enable is None else enable
        self.k = self.k if k is None else k
        self.age = self.age if age is None else age
        self.scale = self.scale if scale is None else scale
        self.minimum = self.minimum if minimum is None else minimum
        self.model.age = self.age
        self.op("cfg", self.enable, self.k, self.age, self.scale, self.minimum)

    def set_shadow(self, ptype, pairs, step):
        self.shadow[ptype] = (pairs, step)
        self.op("shadow", ptype, pairs, step)

    def set_seq_cfg(self, slot, ptype, pairs, step):
        self.seq_cfg[slot][ptype] = (pairs, step)
        self.op("seqcfg", slot, ptype, pairs, step)

    def set_active(self, slot):
        self.active = slot
        self.op("active", slot)

    def load(self, tag, slot, ptype, bucket, busy):
        """A ugr_ms load; returns whether the model's sampling rule takes it."""
        self.op("load", tag, slot, ptype, bucket)
        if not self.enable:
            return False
        if not busy and self.skip >= self.k:
            self.skip = 0
            return True
        self.skip = min(self.skip + 1, K_MAX)
        return False

    def columns(self, tag, regions):
        self.op("cols", tag, len(regions), len(self.cols))
        for column in regions:
            hard = column >> 2
            self.cols.append(hex_lanes(column & 3, 2) + hex_lanes(hard, 1))

    def drain(self, tag, word, other=None):
        first = len(self.words)
        for column in word:
            self.words.append(hex_lanes(column, 1))
        if other is None:
            self.op("drain", tag, len(word), first)
        else:
            self.op("drain2", tag, len(word), first, other[0], other[1], RANDOM)

    def check_row(self, ptype, bucket):
        self.op("bins", ptype, bucket, *self.model.row(ptype, bucket))

    def check_status(self):
        self.op("status", self.model.added, self.model.dropped)

    def check_records(self):
        for ptype, record in enumerate(self.model.records):
            self.op("record", ptype, int(record.valid), record.pairs if record.valid else 0,
                    record.step if record.valid else 0)

    def check_all(self):
        for ptype in range(NUM_PTYPES):
            for bucket in range(NUM_BUCKETS):
                self.check_row(ptype, bucket)
        self.check_records()
        self.check_status()

    # codewords
    def codeword(self, cols, pairs, kind=None):
        """Regions and decoded bits of one sampled codeword, with some regions left empty."""
        rng = self.rng
        kind = kind or rng.choice(["even", "skewed", "zeros", "ones", "sparse"])
        ones = {"even": 0.5, "skewed": 0.06, "zeros": 0.0, "ones": 1.0,
                "sparse": rng.random()}[kind]
        word = (rng.random((cols, LIFT)) < ones).astype(np.int64)
        reach = pairs if rng.random() < 0.8 else 3
        regions = np.zeros((cols, LIFT), dtype=np.int64)
        for bit in (0, 1):
            allowed = np.array([r for r in range(8) if r % 4 <= reach])
            weights = rng.dirichlet(np.ones(len(allowed)) * 0.7)
            if kind == "sparse":
                weights[rng.random(len(allowed)) < 0.3] = 0
                if weights.sum() == 0:
                    weights[0] = 1
                weights /= weights.sum()
            picks = rng.choice(allowed, size=(cols, LIFT), p=weights)
            regions = np.where(word == bit, picks, regions)
        return regions, word

    # one job
    def complete(self, tag, status):
        self.op("out", tag, int(status))

    def job(self, slot=None, ptype=None, bucket=None, cols=None, success=None, mode="plain",
            kind=None, checks=None, status=None, sample=None):
        """Load, columns, drain and verdict of one job while no sample is in flight."""
        rng = self.rng
        slot = self.active if slot is None else slot
        ptype = int(rng.integers(NUM_PTYPES)) if ptype is None else ptype
        bucket = int(rng.integers(NUM_BUCKETS)) if bucket is None else bucket
        cols = int(rng.integers(2, COLS_MAX + 1)) if cols is None else cols
        success = bool(rng.random() < 0.85) if success is None else success
        pairs, step = self.seq_cfg[slot][ptype]
        tag = self.tag()
        sampled = self.load(tag, slot, ptype, bucket, False)
        regions, word = self.codeword(cols, pairs, kind) if sample is None else sample
        self.columns(tag, regions)

        # another load of the decoder while the sample decodes
        other = None
        if mode in ("overlap", "interleave"):
            other = self.tag()
            assert sampled
            self.load(other, self.active, int(rng.integers(NUM_PTYPES)), 0, True)
            self.op("cols", other, int(rng.integers(1, COLS_MAX + 1)), RANDOM)
            if mode == "overlap":
                self.complete(other, rng.choice([Status.ABORTED, Status.UNCORRECTABLE,
                                                 Status.SOFT]))

        # a completion with no verdict drops the sample unless it was aborted
        if mode == "nodrain":
            if status is None:
                status = rng.choice([Status.ABORTED, Status.UNCORRECTABLE])
            self.op("wait", int(rng.integers(1, 20)))
            self.complete(tag, status)
            self.op("wait", 2)
            outcome = self.model.end_sample(status) if sampled else "none"
            return tag, sampled, outcome

        self.drain(tag, word, (other, int(rng.integers(1, COLS_MAX + 1)))
                   if mode == "interleave" else None)
        self.op("wait", int(rng.integers(0, 12)))

        # the counts waiting for a verdict end the same way
        if mode == "noverdict":
            self.complete(tag, status)
            self.op("wait", 2)
            return tag, sampled, self.model.end_sample(status) if sampled else "none"
        if mode == "interleave":
            self.op("verdict", other, 1, 0, PASSED)
        outcome = self.verdict(tag, sampled, success, ptype, bucket, slot, pairs, step,
                               regions, word, cols, checks)

        # the completion after the verdict changes nothing
        if rng.random() < 0.5:
            self.complete(tag, Status.SOFT if outcome == "added" else Status.UNCORRECTABLE)
        return tag, sampled, outcome

    def failed_checks(self):
        """Checks of a failed verdict, a third of them a drain that did not converge but passes
        both checks."""
        if self.rng.random() < 1 / 3:
            return SYNDROME_OK | CRC_OK
        return int(self.rng.choice([c for c in range(8) if c not in (PASSED, SYNDROME_OK | CRC_OK)]))

    def verdict(self, tag, sampled, success, ptype, bucket, slot, pairs, step, regions, word,
                cols, checks=None):
        if checks is None:
            checks = PASSED if success else self.failed_checks()
        success = verdict_success(checks)
        outcome = "none"
        if sampled and success:
            counts = cal.sample_counts(regions, word, cols)
            outcome = self.model.add_sample(ptype, bucket, counts, slot == self.active, pairs,
                                            step)
        elif sampled:
            outcome = self.model.drop_sample()
        self.op("verdict", tag, int(success), int(outcome == "added"), checks)
        self.op("wait", SETTLE)
        self.check_row(ptype, bucket)
        self.check_status()
        return outcome

    def burst(self, count, ptype, bucket, success, gap, checks=None):
        """Samples of two columns back to back, each the same codeword."""
        if checks is None:
            checks = PASSED if success else self.failed_checks()
        success = verdict_success(checks)
        pairs, step = self.seq_cfg[self.active][ptype]
        regions, word = self.codeword(2, pairs)
        counts = cal.sample_counts(regions, word, 2)
        first_col, first_word = len(self.cols), len(self.words)
        self.columns(0, regions)
        self.ops.pop()
        self.drain(0, word)
        self.ops.pop()
        self.op("burst", count, self.tag(), self.active, ptype, bucket, 2, first_col, first_word,
                int(success), gap, checks)
        for _ in range(count):
            if success:
                self.model.add_sample(ptype, bucket, counts, True, pairs, step)
            else:
                self.model.drop_sample()

    def apply(self, mask, scale_after=None, minimum_after=None):
        result = cal.fit(self.model, mask, self.shadow, self.scale, self.minimum)
        scale_after = self.scale if scale_after is None else scale_after
        minimum_after = self.minimum if minimum_after is None else minimum_after
        self.op("apply", mask, result.rows_written, result.rows_skipped,
                result.ptypes_skipped_mask, len(result.rows), scale_after, minimum_after)
        for (ptype, bucket), row in sorted(result.rows.items()):
            self.op("llr", ptype, bucket, llr_word(row))
        self.scale, self.minimum = scale_after, minimum_after
        return result

    def clear(self, mask):
        self.op("clear", mask)
        self.model.clear([p for p in range(NUM_PTYPES) if mask >> p & 1])

    def storm(self, count, ptype, apply_ptype, clear_ptype):
        """An apply and a clear while samples are added and bins read, on three page types.

        The rows of each page type are touched by one of them only, so the model's order does not
        matter.
        """
        assert len({ptype, apply_ptype, clear_ptype}) == 3
        rng = self.rng
        pairs, step = self.seq_cfg[self.active][ptype]
        bucket = int(rng.integers(NUM_BUCKETS))
        read_bucket = int(rng.integers(NUM_BUCKETS))
        regions, word = self.codeword(2, pairs)
        counts = cal.sample_counts(regions, word, 2)
        first_col, first_word = len(self.cols), len(self.words)
        self.columns(0, regions)
        self.ops.pop()
        self.drain(0, word)
        self.ops.pop()

        self.model.clear([clear_ptype])
        result = cal.fit(self.model, 1 << apply_ptype, self.shadow, self.scale, self.minimum)
        read_row = self.model.row(apply_ptype, read_bucket)
        for _ in range(count):
            assert self.model.add_sample(ptype, bucket, counts, True, pairs, step) == "added"
        self.op("storm", count, self.tag(), self.active, ptype, bucket, 2, first_col,
                first_word, STORM_GAP, 1 << clear_ptype, apply_ptype, read_bucket,
                1 << apply_ptype, result.rows_written, result.rows_skipped,
                result.ptypes_skipped_mask, len(result.rows))
        for (row_ptype, row_bucket), row in sorted(result.rows.items()):
            self.op("llr", row_ptype, row_bucket, llr_word(row))
        self.op("bins", apply_ptype, read_bucket, *read_row)
        return result

    def sample_of_counts(self, counts, cols):
        """Regions and decoded bits of a codeword whose bins are the given counts."""
        lanes = np.repeat(np.arange(cal.BINS), counts)
        assert len(lanes) == cols * LIFT
        self.rng.shuffle(lanes)
        lanes = lanes.reshape(cols, LIFT)
        return lanes % cal.NUM_REGIONS, lanes // cal.NUM_REGIONS


def changed_table(entry, delta):
    table = list(cal.LOG_TABLE)
    table[entry] = (table[entry] + delta) % 256
    return table


TABLE_CHANGES = [(entry, delta) for entry in range(64) for delta in (-1, 1)]


def changes_caught(bins, scale):
    expected = cal.fit_row(bins, 3, scale, 1)
    return {change for change in TABLE_CHANGES
            if cal.fit_row(bins, 3, scale, 1, changed_table(*change)) != expected}


def table_row(rng, changes, scale, cols):
    """Bins of one codeword in which region i tells T[f] from T[f] + delta, for the i-th change.

    n0 of the region takes the entry f, and n1 is searched with the totals held, which the last
    bin of decoded 1 absorbs.
    """
    zeros = [int(64 + f) << int(rng.integers(0, 5)) for f, _ in changes]
    zeros += [int(rng.integers(100, 2000)) for _ in range(cal.NUM_REGIONS - len(zeros))]
    ones = [int(rng.integers(50, 2000)) for _ in range(cal.NUM_REGIONS)]
    total0 = sum(zeros)
    total1 = cols * LIFT - total0
    for region, (entry, delta) in enumerate(changes):
        table = changed_table(entry, delta)
        for n1 in rng.permutation(np.arange(1, 3000)):
            n1 = int(n1)
            value = cal.fit_region(zeros[region], n1, total0, total1, scale)
            other = cal.fit_region(zeros[region], n1, total0, total1, scale, table)
            if value != other and abs(value) < cal.LLR_MAX:
                ones[region] = n1
                break
    ones[-1] = total1 - sum(ones[:-1])
    assert ones[-1] > 0
    return zeros + ones


def table_rows(rng, scale, cols):
    """Rows that together catch a change of any single entry of the log table by one."""
    caught = set()
    rows = []
    while len(caught) < len(TABLE_CHANGES):
        missing = [change for change in TABLE_CHANGES if change not in caught]
        bins = table_row(rng, missing[:cal.NUM_REGIONS - 1], scale, cols)
        new = changes_caught(bins, scale) - caught
        if new:
            rows.append(bins)
            caught |= new
    return rows


def build(seed):
    s = Stimulus(seed)
    rng = s.rng

    # page types at P = 1, 2 and 3
    pairs_of = [1, 2, 3, int(rng.integers(1, 4))]
    rng.shuffle(pairs_of)
    s.op("phase", 1)
    s.config(1, 0, cal.AGE_DEFAULT, cal.SCALE_DEFAULT, 1)
    for ptype in range(NUM_PTYPES):
        step = int(rng.integers(2, 16))
        s.set_shadow(ptype, pairs_of[ptype], step)
        for slot in range(NUM_SLOTS):
            s.set_seq_cfg(slot, ptype, pairs_of[ptype], step)
    s.set_active(0)
    s.check_all()

    # random samples, C odd and even, other tags loaded and drained beside them
    s.op("phase", 2)
    for index in range(28):
        mode = ["plain", "plain", "overlap", "interleave"][index % 4]
        cols = [COLS_MAX, COLS_MAX - 1, None, None, 3][index % 5]
        s.job(cols=cols, mode=mode)

    # drains that did not converge but pass the syndrome and CRC checks are dropped
    for _ in range(3):
        tag, sampled, outcome = s.job(success=False, checks=SYNDROME_OK | CRC_OK)
        assert sampled and outcome == "dropped"

    # a sample with no drain ends at its completion, and the next load is sampled
    s.op("phase", 3)
    for mode in ("nodrain", "nodrain", "noverdict"):
        for status in (Status.ABORTED, Status.UNCORRECTABLE):
            tag, sampled, outcome = s.job(mode=mode, status=status)
            assert sampled and outcome == ("ended" if status == Status.ABORTED else "dropped")
            s.check_status()
            s.job(success=True)

    # the next load after the last pair is sampled while the counts wait for the verdict
    s.op("phase", 4)
    for _ in range(3):
        slot, ptype, bucket = s.active, int(rng.integers(NUM_PTYPES)), int(rng.integers(8))
        cols = int(rng.integers(2, COLS_MAX + 1))
        pairs, step = s.seq_cfg[slot][ptype]
        tag = s.tag()
        assert s.load(tag, slot, ptype, bucket, False)
        regions, word = s.codeword(cols, pairs)
        s.columns(tag, regions)
        s.drain(tag, word)
        s.op("wait", 2)
        nxt = s.tag()
        nxt_ptype = int(rng.integers(NUM_PTYPES))
        nxt_cols = int(rng.integers(2, COLS_MAX + 1))
        nxt_pairs, nxt_step = s.seq_cfg[slot][nxt_ptype]
        assert s.load(nxt, slot, nxt_ptype, 1, False)
        nxt_regions, nxt_word = s.codeword(nxt_cols, nxt_pairs)
        s.columns(nxt, nxt_regions)
        s.verdict(tag, True, True, ptype, bucket, slot, pairs, step, regions, word, cols)
        s.complete(tag, Status.SOFT)
        s.drain(nxt, nxt_word)
        s.op("wait", 3)
        s.verdict(nxt, True, True, nxt_ptype, 1, slot, nxt_pairs, nxt_step, nxt_regions,
                  nxt_word, nxt_cols)

    # every (K + 1)-th load is sampled, and loads while disabled are not counted
    s.op("phase", 5)
    for k in (1, 2, int(rng.integers(3, 6))):
        s.config(k=k)
        for _ in range(2 * k + 3):
            s.job(success=True, cols=int(rng.integers(2, 40)))
        s.config(enable=0)
        for _ in range(2):
            s.job(success=True, cols=int(rng.integers(2, 40)))
        s.config(enable=1)
    s.config(k=0)

    # a sample in flight finishes when calibration is disabled
    for _ in range(2):
        slot, ptype, bucket = s.active, int(rng.integers(NUM_PTYPES)), int(rng.integers(8))
        pairs, step = s.seq_cfg[slot][ptype]
        tag = s.tag()
        assert s.load(tag, slot, ptype, bucket, False)
        regions, word = s.codeword(30, pairs)
        s.columns(tag, regions)
        s.config(enable=0)
        s.drain(tag, word)
        s.verdict(tag, True, True, ptype, bucket, slot, pairs, step, regions, word, 30)
        s.config(enable=1)
    s.check_all()

    # fits of the rows read back, then with other settings latched at the start
    s.op("phase", 6)
    s.apply(0xF)
    s.check_all()

    # an apply and a clear meet additions and bin reads at the histogram port
    s.op("phase", 11)
    fits = {p: cal.fit(s.model, 1 << p, s.shadow, s.scale, s.minimum).rows_written
            for p in range(NUM_PTYPES)}
    apply_ptype = max(fits, key=fits.get)
    assert fits[apply_ptype] > 0
    others = [p for p in range(NUM_PTYPES) if p != apply_ptype]
    rng.shuffle(others)
    s.storm(STORM_SAMPLES, others[0], apply_ptype, others[1])
    s.check_all()
    s.op("phase", 6)
    for _ in range(4):
        scale = int(rng.integers(1, 256))
        minimum = int(rng.choice([1, 2, int(rng.integers(1, 3000)), int(rng.integers(1, 1 << 20))]))
        s.config(scale=scale, minimum=minimum)
        s.apply(int(rng.integers(1, 16)), int(rng.integers(1, 256)), int(rng.integers(1, 100)))
    s.config(scale=cal.SCALE_DEFAULT, minimum=1)

    # CAL_MIN at and just above the smallest region of a row
    for ptype, bucket in [(p, b) for p in range(NUM_PTYPES) for b in range(NUM_BUCKETS)]:
        record = s.model.records[ptype]
        if not record.valid or (record.pairs, record.step) != s.shadow[ptype]:
            continue
        row = s.model.row(ptype, bucket)
        smallest = min(row[r] + row[8 + r] for r in range(8) if r % 4 <= record.pairs)
        if smallest > 0:
            s.config(minimum=smallest)
            assert (ptype, bucket) in s.apply(1 << ptype).rows
            s.config(minimum=smallest + 1)
            assert (ptype, bucket) in s.apply(1 << ptype).skipped_rows
            break
    else:
        raise RuntimeError("no row for the CAL_MIN boundary")
    s.config(minimum=1)

    # a page type whose shadow strobes differ is skipped whole
    ptype = int(rng.integers(NUM_PTYPES))
    pairs, step = s.shadow[ptype]
    s.set_shadow(ptype, pairs, (step + 1) & 0xFF)
    s.apply(0xF)
    s.set_shadow(ptype, pairs, step)

    # P and step rules with the active and an older epoch
    s.op("phase", 7)
    ptype = int(rng.integers(NUM_PTYPES))
    pairs, step = s.seq_cfg[0][ptype]
    new_pairs = 1 + pairs % 3
    s.job(slot=0, ptype=ptype, success=True)
    s.set_seq_cfg(1, ptype, new_pairs, step)
    s.set_seq_cfg(2, ptype, pairs, step + 1)
    s.job(slot=1, ptype=ptype, success=True)
    s.set_active(1)
    s.job(slot=1, ptype=ptype, success=True)
    s.job(slot=0, ptype=ptype, success=True)
    for bucket in range(NUM_BUCKETS):
        s.check_row(ptype, bucket)
    s.check_records()

    # the epoch in the verdict cycle decides
    for slot, load_active, verdict_active, cols, bucket in ((2, 1, 2, 60, 5), (1, 1, 2, 61, 6)):
        s.set_active(load_active)
        slot_pairs, slot_step = s.seq_cfg[slot][ptype]
        tag = s.tag()
        regions, word = s.codeword(cols, slot_pairs)
        assert s.load(tag, slot, ptype, bucket, False)
        s.columns(tag, regions)
        s.drain(tag, word)
        s.set_active(verdict_active)
        s.verdict(tag, True, True, ptype, bucket, slot, slot_pairs, slot_step, regions, word,
                  cols)
    s.check_records()
    s.set_shadow(ptype, pairs, step + 1)
    s.apply(1 << ptype)

    # aging at small W, one sample at a time, first with a sum of exactly 2^W
    s.op("phase", 8)
    s.config(age=16)
    ptype, bucket = int(rng.integers(NUM_PTYPES)), int(rng.integers(NUM_BUCKETS))
    s.clear(1 << ptype)
    s.check_records()
    for _ in range(2):
        s.job(slot=s.active, ptype=ptype, bucket=bucket, cols=128, success=True, kind="even")
    assert sum(s.model.row(ptype, bucket)) < 1 << 16
    for age in (16, 17, 16):
        s.config(age=age)
        ptype, bucket = int(rng.integers(NUM_PTYPES)), int(rng.integers(NUM_BUCKETS))
        for _ in range(5):
            s.job(ptype=ptype, bucket=bucket, cols=int(rng.choice([COLS_MAX, 148, 75])),
                  success=True, kind="even")
    s.config(age=cal.AGE_DEFAULT)
    s.apply(0xF)

    # clears
    s.op("phase", 9)
    mask = int(rng.integers(1, 15))
    s.clear(mask)
    s.check_all()
    s.apply(0xF)
    s.op("sclear")
    s.model.clear_samples()
    s.check_status()
    for _ in range(6):
        s.job(success=True)
    s.check_all()
    s.apply(0xF)

    # the sample counters saturate
    s.op("sclear")
    s.model.clear_samples()
    ptype, bucket = int(rng.integers(NUM_PTYPES)), int(rng.integers(NUM_BUCKETS))
    for checks in (SYNDROME_OK | CRC_OK, PASSED):
        s.burst(SATURATE, ptype, bucket, checks == PASSED, BURST_GAP, checks)
        s.check_status()
    s.check_row(ptype, bucket)

    # reset clears everything
    s.op("phase", 10)
    s.op("reset")
    s.model = cal.Histogram(s.age)
    s.skip = 0
    s.check_all()
    s.job(success=True)

    # the skip count starts from zero after the reset
    s.config(k=2)
    for _ in range(4):
        s.job(success=True, cols=int(rng.integers(2, 20)))
    s.config(k=0)
    s.check_status()

    # every entry of the log table one step up or down changes a fitted row
    s.op("phase", 12)
    ptype = int(rng.integers(NUM_PTYPES))
    s.set_seq_cfg(s.active, ptype, 3, 9)
    s.set_shadow(ptype, 3, 9)
    rows = table_rows(rng, TABLE_SCALE, TABLE_COLS)
    s.config(scale=TABLE_SCALE)
    for first in range(0, len(rows), NUM_BUCKETS):
        s.clear(1 << ptype)
        for bucket, bins in enumerate(rows[first:first + NUM_BUCKETS]):
            sample = s.sample_of_counts(bins, TABLE_COLS)
            s.job(ptype=ptype, bucket=bucket, cols=TABLE_COLS, success=True, sample=sample)
        written = s.apply(1 << ptype).rows
        assert all((ptype, bucket) in written for bucket in range(len(rows[first:first + 8])))
    s.config(scale=cal.SCALE_DEFAULT)
    s.op("end")
    return s


def build_gap(seed):
    """The next sample's first pair a few cycles after a good verdict, which frees the counts."""
    s = Stimulus(seed)
    s.op("phase", 1)
    s.config(1, 0, cal.AGE_DEFAULT, cal.SCALE_DEFAULT, 1)
    for ptype in range(NUM_PTYPES):
        s.set_shadow(ptype, 3, 8)
        s.set_seq_cfg(0, ptype, 3, 8)
    s.set_active(0)
    ptype, bucket = int(s.rng.integers(NUM_PTYPES)), int(s.rng.integers(NUM_BUCKETS))
    for gap in (0, 1, 2, 3, 4):
        s.op("phase", 2 + gap)
        s.burst(4, ptype, bucket, True, gap)
        s.check_status()
        s.check_row(ptype, bucket)
    s.op("end")
    return s


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("seeds", type=int, nargs="+")
    parser.add_argument("--case", choices=("main", "gap"), default="main")
    args = parser.parse_args()
    for seed in args.seeds:
        s = build(seed) if args.case == "main" else build_gap(seed)
        out = pathlib.Path(args.out) / str(seed)
        out.mkdir(parents=True, exist_ok=True)
        (out / "ops.txt").write_text("\n".join(s.ops) + "\n")
        (out / "cols.hex").write_text("\n".join(s.cols) + "\n")
        (out / "words.hex").write_text("\n".join(s.words) + "\n")
        print(f"seed {seed}: {len(s.ops)} operations, {len(s.cols)} columns, "
              f"added {s.model.added}")


if __name__ == "__main__":
    main()
