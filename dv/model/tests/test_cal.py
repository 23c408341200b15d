import numpy as np
import pytest

from ugr_model import cal, codegen
from ugr_model.escalation import Status

SHADOW = [(3, 8)] * 4


def row_bins(zeros, ones):
    return np.array(list(zeros) + list(ones), dtype=np.int64)


def loaded(ptype, bucket, bins, pairs=3, step=8):
    histogram = cal.Histogram()
    histogram.records[ptype] = cal.Record(True, pairs, step)
    histogram.bins[cal.row_index(ptype, bucket)] = bins
    return histogram


# worked by hand from T[f] = round(256 x log2(1 + f/64))
@pytest.mark.parametrize("n, value", [
    (1, 0), (2, 256), (3, 406), (63, 1530), (64, 1536), (65, 1542), (1 << 31, 7936),
    ((1 << 32) - 1, 8189)])
def test_log(n, value):
    assert cal.log2_fixed(n) == value


def test_log_table():
    assert len(cal.LOG_TABLE) == 64
    assert cal.LOG_TABLE[:4] == (0, 6, 11, 17)
    assert cal.LOG_TABLE[16] == 82 and cal.LOG_TABLE[32] == 150 and cal.LOG_TABLE[63] == 253
    assert all(b > a for a, b in zip(cal.LOG_TABLE, cal.LOG_TABLE[1:]))


def test_log_rom_generator_matches():
    assert codegen.log_table() == list(cal.LOG_TABLE)


@pytest.mark.parametrize("n", [0, 1 << 32])
def test_log_range(n):
    with pytest.raises(ValueError):
        cal.log2_fixed(n)


def test_log_follows_log2():
    for n in np.random.default_rng(5).integers(1, 1 << 32, 2000):
        # the bits below the six are dropped, so L is low by at most log2(65/64)
        error = cal.log2_fixed(int(n)) / 256 - np.log2(int(n))
        assert -np.log2(65 / 64) - 1 / 512 <= error <= 1 / 512


def test_fit_at_one_pair_writes_empty_regions_as_zero():
    # regions with d of 2 and 3 cannot occur at P = 1
    bins = row_bins((1000, 100, 0, 0, 10, 50, 0, 0), (10, 50, 0, 0, 1000, 100, 0, 0))
    histogram = loaded(1, 5, bins, pairs=1, step=6)
    shadow = [(3, 8), (1, 6), (3, 8), (3, 8)]
    result = cal.fit(histogram, 0b0010, shadow, 55, 1)
    assert result.rows[(1, 5)] == (6, 1, 0, 0, -6, -1, 0, 0)
    assert (1, 5) not in result.skipped_rows
    assert result.rows_skipped == 7 and result.rows_written == 1
    assert result.skipped_ptypes == []


def test_fit_at_three_pairs_skips_the_same_row():
    bins = row_bins((1000, 100, 0, 0, 10, 50, 0, 0), (10, 50, 0, 0, 1000, 100, 0, 0))
    result = cal.fit(loaded(1, 5, bins), 0b0010, SHADOW, 55, 1)
    assert result.rows == {}
    assert (1, 5) in result.skipped_rows and result.rows_skipped == 8


def test_fit_subtracts_the_totals_on_skewed_data():
    # N0 = 34680 and N1 = 2040 shift every entry by L(N1) - L(N0) = 2813 - 3857
    zeros = (32768, 1024, 512, 256, 64, 32, 16, 8)
    ones = (8, 16, 32, 64, 256, 512, 1024, 128)
    result = cal.fit(loaded(2, 0, row_bins(zeros, ones)), 0b0100, SHADOW, 55, 1)
    assert result.rows[(2, 0)] == (7, 2, 0, -2, -5, -7, -9, -7)

    # without the totals regions 2 and 3 would read 3 and 2
    assert cal.fit_region(512, 32, 1, 1, 55) == 3
    assert cal.fit_region(256, 64, 1, 1, 55) == 2


def test_fit_saturates_and_clamps():
    zeros = (5000, 1, 0, 3, 7, 1, 1, 1)
    ones = (0, 4000, 9, 3, 2, 1, 1, 1)
    row = cal.fit(loaded(0, 3, row_bins(zeros, ones)), 1, SHADOW, 55, 1).rows[(0, 3)]
    assert row[0] == 15 and row[2] == -15

    # L(5014) = 3145 and L(4000) = L(4017) = 3063
    assert row[1] == -11
    assert row[3] == cal.fit_region(3, 3, 5014, 4017, 55) == 0
    assert cal.fit_region(1 << 31, 1, 1 << 31, 1 << 31, 255) == 15
    assert cal.fit_region(1, 1 << 31, 1 << 31, 1 << 31, 255) == -15


def test_fit_rounds_half_up():
    assert cal.fit_region(2, 2, 1, 2, 64) == 1
    assert cal.fit_region(2, 2, 2, 1, 64) == -1

    # L(92) - L(65) = 1670 - 1542 = 128, so S = 64 gives exactly half a step either way
    assert cal.LOG_TABLE[28] == 134 and cal.LOG_TABLE[1] == 6
    assert cal.fit_region(92, 1, 65, 1, 64) == 1
    assert cal.fit_region(65, 1, 92, 1, 64) == 0
    assert cal.fit_region(92, 1, 65, 1, 63) == 0


def test_fit_min_skips_the_row():
    zeros = (100, 2, 50, 3, 10, 10, 10, 10)
    ones = (1, 2, 1, 1, 100, 10, 10, 10)
    histogram = loaded(3, 7, row_bins(zeros, ones))
    assert cal.fit(histogram, 8, SHADOW, 55, 5).skipped_rows == [(3, b) for b in range(8)]
    assert (3, 7) in cal.fit(histogram, 8, SHADOW, 55, 4).rows
    with pytest.raises(ValueError):
        cal.fit(histogram, 8, SHADOW, 55, 0)


def test_fit_skips_page_types_without_matching_record():
    histogram = cal.Histogram()
    histogram.records[1] = cal.Record(True, 3, 8)
    histogram.records[2] = cal.Record(True, 3, 9)
    histogram.records[3] = cal.Record(True, 2, 8)
    result = cal.fit(histogram, 0b1111, SHADOW, 55, 1)
    assert result.skipped_ptypes == [0, 2, 3]
    assert result.ptypes_skipped_mask == 0b1101
    assert result.skipped_rows == [(1, b) for b in range(8)] and result.rows == {}


def test_add_and_halving():
    histogram = cal.Histogram(age=16)
    counts = [0] * 16
    counts[0] = 60000
    assert histogram.add_sample(0, 2, counts, True, 3, 8) == "added"
    assert histogram.row(0, 2)[0] == 60000

    # the sum reaches 2^16, so the whole row halves after the addition
    counts = [0] * 16
    counts[3] = 5535
    counts[9] = 1
    histogram.add_sample(0, 2, counts, True, 3, 8)
    row = histogram.row(0, 2)
    assert row[0] == 30000 and row[3] == 2767 and row[9] == 0 and sum(row) == 32767
    assert histogram.added == 2


def test_halving_depends_on_order():
    first = [0] * 16
    first[0] = 6
    second = [0] * 16
    second[0] = 4
    ends = []
    for order in ((first, second), (second, first)):
        histogram = cal.Histogram(age=16)
        histogram.bins[0, 8] = 65530
        histogram.records[0] = cal.Record(True, 3, 8)
        for counts in order:
            histogram.add_sample(0, 0, counts, True, 3, 8)
        ends.append(histogram.row(0, 0)[0])
    assert ends == [7, 5]


def test_record_rules():
    histogram = cal.Histogram()
    counts = [1] * 16
    assert histogram.add_sample(2, 0, counts, False, 2, 5) == "added"
    assert histogram.records[2] == cal.Record(True, 2, 5)
    assert histogram.add_sample(2, 3, counts, False, 2, 5) == "added"
    histogram.add_sample(1, 3, counts, True, 3, 8)

    # another step from an older epoch is dropped and changes nothing
    before = histogram.bins.copy()
    assert histogram.add_sample(2, 3, counts, False, 2, 6) == "dropped"
    assert np.array_equal(histogram.bins, before)
    assert histogram.records[2] == cal.Record(True, 2, 5) and histogram.dropped == 1

    # from the active epoch it clears the page type's rows first
    counts = list(range(16))
    assert histogram.add_sample(2, 3, counts, True, 3, 5) == "added"
    assert histogram.records[2] == cal.Record(True, 3, 5)
    assert histogram.row(2, 3) == tuple(counts) and histogram.row(2, 0) == (0,) * 16
    assert histogram.row(1, 3) == (1,) * 16
    assert histogram.added == 4


def test_counters_saturate_and_clear():
    histogram = cal.Histogram()
    histogram.added = histogram.dropped = 0xFFFF
    histogram.add_sample(0, 0, [0] * 16, True, 3, 8)
    histogram.drop_sample()
    assert (histogram.added, histogram.dropped) == (0xFFFF, 0xFFFF)
    histogram.clear_samples()
    assert (histogram.added, histogram.dropped) == (0, 0)


def test_clear():
    histogram = cal.Histogram()
    for ptype in range(4):
        histogram.add_sample(ptype, 7, [2] * 16, True, 3, 8)
    histogram.clear([0, 3])
    assert histogram.row(0, 7) == (0,) * 16 and histogram.row(3, 7) == (0,) * 16
    assert histogram.row(1, 7) == (2,) * 16
    assert not histogram.records[0].valid and histogram.records[1].valid


def test_sample_counts_mask_columns():
    regions = np.zeros((4, 256), dtype=int)
    word = np.zeros((4, 256), dtype=int)
    regions[0, :3] = 5
    word[0, 1:3] = 1
    regions[2, :] = 7
    word[3, :] = 1
    counts = cal.sample_counts(regions, word, 3)
    assert counts[0] == 253 + 256 and counts[5] == 1 and counts[8 + 5] == 2 and counts[7] == 256
    assert sum(counts) == 3 * 256


def test_regions_from_the_soft_read():
    hard = np.array([1, 0, 0, 1])
    strobes = [np.array([0, 1, 0, 1]), np.array([1, 1, 0, 1]), np.array([1, 1, 1, 1])]
    assert cal.regions_of_strobes(hard, strobes).tolist() == [5, 3, 1, 4]
    assert cal.regions_of(hard, [2, 3, 1, 0]).tolist() == [6, 3, 1, 4]


def test_expected_bins_replays_calibrated_jobs():
    rng = np.random.default_rng(2)
    jobs = []
    for ptype, pairs in ((0, 3), (0, 3), (2, 1), (0, 2)):
        regions = rng.integers(0, 8, (149, 256))
        word = rng.integers(0, 2, (149, 256))
        jobs.append(cal.CalJob(ptype, 4, pairs, 8, regions, word, 148))
    histogram = cal.expected_bins(jobs)
    assert histogram.row(0, 4) == jobs[3].counts()
    assert histogram.row(2, 4) == jobs[2].counts()
    assert histogram.records[0] == cal.Record(True, 2, 8)
    assert histogram.added == 4


def test_sample_ended_without_verdict():
    histogram = cal.Histogram()
    histogram.add_sample(0, 0, [1] * 16, True, 3, 8)
    before = histogram.bins.copy()

    # an aborted sample moves neither counter
    assert histogram.end_sample(Status.ABORTED) == "ended"
    assert (histogram.added, histogram.dropped) == (1, 0)

    # a soft decode that did not converge is dropped
    assert histogram.end_sample(Status.UNCORRECTABLE) == "dropped"
    assert histogram.end_sample(Status.PARITY) == "dropped"
    assert (histogram.added, histogram.dropped) == (1, 2)
    assert np.array_equal(histogram.bins, before)

    histogram.dropped = 0xFFFF
    histogram.end_sample(Status.UNCORRECTABLE)
    assert histogram.dropped == 0xFFFF


def test_fit_takes_another_table():
    table = list(cal.LOG_TABLE)
    assert cal.fit_region(92, 1, 65, 1, 64, table) == 1
    table[28] -= 1
    assert cal.fit_region(92, 1, 65, 1, 64, table) == 0
    assert cal.log2_fixed(92, table) == cal.log2_fixed(92) - 1
