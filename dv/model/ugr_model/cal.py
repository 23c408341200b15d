import dataclasses
import math

import numpy as np

from . import cells
from .escalation import Status
from .llr import NUM_REGIONS, region_index
from .pkg import const

NUM_PTYPES = const("NUM_PTYPES")
NUM_BUCKETS = const("NUM_BUCKETS")
ROWS = const("CAL_ROWS")
BINS = const("CAL_BINS")
BIN_MAX = (1 << const("CAL_BIN_W")) - 1
COUNT_MAX = (1 << const("CAL_COUNT_W")) - 1
STATUS_MAX = COUNT_MAX
LOG_FRAC = const("CAL_LOG_FRAC")
LOG_INDEX_W = const("CAL_LOG_INDEX_W")
LLR_MAX = const("CAL_LLR_MAX")
AGE_MIN = const("CAL_AGE_MIN")
AGE_MAX = (1 << const("CAL_AGE_W")) - 1
AGE_DEFAULT = const("CAL_AGE_DEFAULT")
SCALE_DEFAULT = const("CAL_SCALE_DEFAULT")
SCALE_FRAC = 6
PRODUCT_FRAC = LOG_FRAC + SCALE_FRAC
LIFT = const("LIFT")

# log2(1 + f/64) with 8 fraction bits
LOG_TABLE = tuple(int(math.floor(256 * math.log2(1 + f / 64) + 0.5)) for f in range(64))


def log2_fixed(n, table=LOG_TABLE):
    """L(n): leading-one position with 8 fraction bits from the six bits below it."""
    n = int(n)
    if not 1 <= n <= BIN_MAX:
        raise ValueError("L(n) takes n from 1 to 2^32 - 1")
    k = n.bit_length() - 1
    f = ((n << LOG_INDEX_W) >> k) & ((1 << LOG_INDEX_W) - 1)
    return (k << LOG_FRAC) + table[f]


def row_index(ptype, bucket):
    return ptype * NUM_BUCKETS + bucket


def bin_index(bit, region):
    return bit * NUM_REGIONS + region


def regions_of(hard, differ):
    """Region 4h + d of every lane, d the saturated count of strobes that differ from h."""
    return region_index(hard, differ)


def regions_of_strobes(hard, strobes):
    return cells.soft_region(np.asarray(hard), strobes)


def sample_counts(regions, word, cols):
    """Counts of a sampled codeword, index b x 8 + r, over the first cols columns only."""
    regions = np.asarray(regions, dtype=np.int64)[:cols]
    word = np.asarray(word, dtype=np.int64)[:cols]
    if regions.shape != word.shape:
        raise ValueError("regions and decoded word differ in shape")
    counts = np.bincount((word * NUM_REGIONS + regions).ravel(), minlength=BINS)
    if counts.max(initial=0) > COUNT_MAX:
        raise ValueError("a sample count overflows 16 bits")
    return tuple(int(v) for v in counts)


@dataclasses.dataclass
class Record:
    valid: bool = False
    pairs: int = 0
    step: int = 0


class Histogram:
    """Rows of ugr_cal, the P and step record of each page type and the sample counters."""

    def __init__(self, age=AGE_DEFAULT):
        self.bins = np.zeros((ROWS, BINS), dtype=np.int64)
        self.records = [Record() for _ in range(NUM_PTYPES)]
        self.age = age
        self.added = 0
        self.dropped = 0

    def row(self, ptype, bucket):
        return tuple(int(v) for v in self.bins[row_index(ptype, bucket)])

    def drop(self):
        self.dropped = min(self.dropped + 1, STATUS_MAX)
        return "dropped"

    def add_sample(self, ptype, bucket, counts, epoch_is_active, pairs, step, age=None):
        """Counts of a sample with a good verdict; returns added or dropped."""
        age = self.age if age is None else age
        if not AGE_MIN <= age <= AGE_MAX:
            raise ValueError("W outside 16 to 31")
        counts = np.asarray(counts, dtype=np.int64)
        if counts.shape != (BINS,) or counts.min() < 0 or counts.max() > COUNT_MAX:
            raise ValueError("a sample has 16 counts of 16 bits")

        # the page type's record
        record = self.records[ptype]
        if record.valid and (record.pairs, record.step) != (pairs, step):
            if not epoch_is_active:
                return self.drop()
            self.clear([ptype])
        self.records[ptype] = Record(True, pairs, step)

        # addition, then aging
        index = row_index(ptype, bucket)
        row = self.bins[index] + counts
        if int(row.sum()) >= 1 << age:
            row >>= 1
        if row.max() > BIN_MAX:
            raise ValueError("a bin overflows 32 bits")
        self.bins[index] = row
        self.added = min(self.added + 1, STATUS_MAX)
        return "added"

    def drop_sample(self):
        """A sampled decode whose verdict failed."""
        return self.drop()

    def end_sample(self, status):
        """A sampled job completed with no verdict: dropped unless it was aborted."""
        if Status(status) == Status.ABORTED:
            return "ended"
        return self.drop()

    def clear(self, ptypes):
        for ptype in ptypes:
            first = row_index(ptype, 0)
            self.bins[first:first + NUM_BUCKETS] = 0
            self.records[ptype] = Record()

    def clear_samples(self):
        self.added = 0
        self.dropped = 0


@dataclasses.dataclass
class FitResult:
    rows: dict
    skipped_rows: list
    skipped_ptypes: list

    @property
    def rows_written(self):
        return len(self.rows)

    @property
    def rows_skipped(self):
        return len(self.skipped_rows)

    @property
    def ptypes_skipped_mask(self):
        return sum(1 << ptype for ptype in self.skipped_ptypes)


def fit_region(n0, n1, total0, total1, scale, table=LOG_TABLE):
    """One entry of a row from its bins and the row's totals."""
    if n1 == 0:
        return LLR_MAX
    if n0 == 0:
        return -LLR_MAX
    difference = ((log2_fixed(n0, table) - log2_fixed(total0, table))
                  - (log2_fixed(n1, table) - log2_fixed(total1, table)))
    value = (scale * difference + (1 << (PRODUCT_FRAC - 1))) >> PRODUCT_FRAC
    return max(-LLR_MAX, min(LLR_MAX, value))


def fit_row(bins, pairs, scale, minimum, table=LOG_TABLE):
    """LLR row of one histogram row, or None when a region that can occur is below minimum."""
    bins = [int(v) for v in bins]
    zeros, ones = bins[:NUM_REGIONS], bins[NUM_REGIONS:]
    total0, total1 = sum(zeros), sum(ones)
    row = []
    for region in range(NUM_REGIONS):
        if region % 4 > pairs:
            row.append(0)
            continue
        n0, n1 = zeros[region], ones[region]
        if n0 + n1 < minimum:
            return None
        row.append(fit_region(n0, n1, total0, total1, scale, table))
    return tuple(row)


def fit(histogram, ptypes, shadow_llr_cfg, scale=SCALE_DEFAULT, cal_min=1):
    """CAL_APPLY over the page types in ptypes (a mask or a list) against their shadow (P, step)."""
    if isinstance(ptypes, int):
        ptypes = [p for p in range(NUM_PTYPES) if ptypes >> p & 1]
    if cal_min < 1:
        raise ValueError("CAL_MIN is at least 1")
    result = FitResult(rows={}, skipped_rows=[], skipped_ptypes=[])
    for ptype in sorted(set(ptypes)):
        record = histogram.records[ptype]
        if not record.valid or (record.pairs, record.step) != tuple(shadow_llr_cfg[ptype]):
            result.skipped_ptypes.append(ptype)
            continue
        for bucket in range(NUM_BUCKETS):
            row = fit_row(histogram.row(ptype, bucket), record.pairs, scale, cal_min)
            if row is None:
                result.skipped_rows.append((ptype, bucket))
            else:
                result.rows[(ptype, bucket)] = row
    return result


@dataclasses.dataclass
class CalJob:
    """A job that completed calibrated: its sample's page type, bucket, strobes and codeword."""
    ptype: int
    bucket: int
    pairs: int
    step: int
    regions: np.ndarray
    word: np.ndarray
    cols: int

    def counts(self):
        return sample_counts(self.regions, self.word, self.cols)


def expected_bins(jobs, age=AGE_DEFAULT, histogram=None):
    """Histogram after the calibrated jobs, in verdict order.

    A calibrated job was added, so its epoch was active whenever its P or step changed the
    record.
    """
    histogram = Histogram(age) if histogram is None else histogram
    for job in jobs:
        outcome = histogram.add_sample(job.ptype, job.bucket, job.counts(), True, job.pairs,
                                       job.step, age)
        assert outcome == "added"
    return histogram
