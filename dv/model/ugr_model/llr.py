import numpy as np

from .pkg import const

NUM_REGIONS = const("NUM_REGIONS")
LLR_MIN = -(1 << (const("LLR_W") - 1))
LLR_MAX = (1 << (const("LLR_W") - 1)) - 1
STROBE_DIFF_MAX = 3


def region_index(hard, differ):
    """Region {h, d} from the stage-T bit h and the count d of strobes that differ from it."""
    return (np.asarray(hard, dtype=np.int64) << 2) | np.minimum(differ, STROBE_DIFF_MAX)


def map_regions(regions, row):
    """Channel LLR of every bit, row[{h, d}] of the job's LLR table; positive means bit 0."""
    regions = np.asarray(regions)
    row = np.asarray(row, dtype=np.int64)
    if row.shape != (NUM_REGIONS,):
        raise ValueError(f"an LLR row has {NUM_REGIONS} entries")
    if row.min() < LLR_MIN or row.max() > LLR_MAX:
        raise ValueError("LLR outside the 5-bit range")
    if regions.min(initial=0) < 0 or regions.max(initial=0) >= NUM_REGIONS:
        raise ValueError("region outside 0 to 7")
    return row[regions]


def quantize(channel, scale, limit=LLR_MAX):
    """5-bit table from real region LLRs: round(scale x LLR), clamped to -limit to limit."""
    return tuple(int(v) for v in np.clip(np.rint(scale * np.asarray(channel)), -limit, limit))
