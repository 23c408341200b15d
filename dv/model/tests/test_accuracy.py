import numpy as np
import pytest

from ugr_model import accuracy, encoder, ms


@pytest.fixture(scope="module")
def matrix():
    accuracy._start_worker(accuracy.DEFAULT_CODE)
    return accuracy._matrix


def test_turned_codeword_is_a_codeword(matrix):
    word = encoder.encode(matrix, encoder.random_info(np.random.default_rng(3)))
    for shift in (1, 77, 255):
        assert not matrix.syndrome(np.roll(word, shift, axis=1)).any()


def test_accumulator_errors_xor_distinct_patterns(matrix):
    shape = (matrix.cols, 256)
    one = np.zeros(shape, dtype=np.uint8)
    one[3, 10] = 1
    two = np.zeros(shape, dtype=np.uint8)
    two[7, 20] = 1
    pool = [np.packbits(one), np.packbits(two)]
    errors = accuracy.accumulator_errors(pool, 2, np.random.default_rng(1), 4)
    assert errors.shape == (4,) + shape
    assert (errors.sum(axis=(1, 2)) == 2).all()
    assert (errors[:, 3].sum(axis=1) == 1).all() and (errors[:, 7].sum(axis=1) == 1).all()


def test_prior_magnitude():
    assert accuracy.prior_magnitude(0.5, 1.25) == 0
    assert accuracy.prior_magnitude(0.02, 1.25) == 5
    assert accuracy.prior_magnitude(1e-9, 1.25) == 15


def test_assisted_chunk_follows_the_accumulator(matrix, monkeypatch):
    monkeypatch.setattr(accuracy, "CHUNK", 6)
    table = accuracy.fixed_table(40.0, 1.25)
    zero = [np.packbits(np.zeros((matrix.cols, 256), dtype=np.uint8))]
    ones = [np.packbits(np.ones((matrix.cols, 256), dtype=np.uint8))]
    task = ("assist", 40.0, 0, table, ms.MsSettings(), ms.MAG_MAX)
    plain, raw = accuracy.run_chunk(("ms",) + task[1:])
    right, _ = accuracy.run_chunk(task + (zero, 1, 15))
    wrong, _ = accuracy.run_chunk(task + (ones, 1, 15))
    assert raw > 0 and plain == 6
    assert right == 0 and wrong == 6


def test_member_pool_keeps_only_failed_decisions(matrix, monkeypatch):
    monkeypatch.setattr(accuracy, "CHUNK", 3)
    settings = ms.MsSettings()
    clean = accuracy.member_chunk((10.0, 0, accuracy.fixed_table(10.0, 1.25), settings, ms.MAG_MAX))
    noisy = accuracy.member_chunk((40.0, 0, accuracy.fixed_table(40.0, 1.25), settings, ms.MAG_MAX))
    assert clean == [] and len(noisy) == 3
    assert all(np.unpackbits(item).sum() > 0 for item in noisy)


def test_late_pages_keep_fresh_pages_unchanged(matrix):
    assert accuracy.cell_model(17.0).retention == (0,) * 8
    first = accuracy.soft_pages(matrix, 17.0, np.random.default_rng(4), 2)
    again = accuracy.soft_pages(matrix, 17.0, np.random.default_rng(4), 2, bucket=0)
    late = accuracy.soft_pages(matrix, 17.0, np.random.default_rng(4), 2, bucket=4)
    assert all(np.array_equal(a, b) for a, b in zip(first, again))
    assert np.array_equal(first[0], late[0]) and (first[1] != late[1]).any()


def test_sample_chunk_counts_good_decodes(matrix):
    fresh = accuracy.fixed_table(9.0, 1.25)
    found = accuracy.sample_chunk((9.0, 0, fresh, ms.MsSettings(), ms.MAG_MAX, 4, 3))
    assert len(found) == 3
    assert all(sum(counts) == matrix.cols * 256 for counts in found)

    # at bucket 4 bit 0 reaches region 3 (h = 0, three strobes differ) more often than bit 1
    total = np.sum(found, axis=0)
    assert total[3] > total[8 + 3] > 0
    assert accuracy.sample_chunk((30.0, 0, fresh, ms.MsSettings(), ms.MAG_MAX, 4, 2)) == []
