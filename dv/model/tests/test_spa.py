import math

import numpy as np
import pytest

from ugr_model import accuracy, cells, encoder, spa
from ugr_model.case import load_matrix
from ugr_model.voltage import CellModel

LIFT = 256


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


def test_check_messages_follow_tanh_rule():
    rng = np.random.default_rng(1)
    q = rng.normal(0, 4, (3, 7, 5))
    q[0, 2, 1] = 0.0
    q[1, :, 3] = 25.0
    messages = spa.check_messages(q)
    for b in range(3):
        for j in range(7):
            others = np.delete(q[b], j, axis=0)
            product = np.prod(np.tanh(others / 2), axis=0)
            expected = 2 * np.arctanh(np.clip(product, -1 + 1e-15, 1 - 1e-15))
            assert np.allclose(messages[b, j], expected, atol=1e-6)


def test_region_likelihoods_of_the_valley_read():
    sigma = 17.0
    likelihood = spa.region_likelihoods(CellModel(sigma=sigma, sigma_erased=sigma), 2,
                                        (0, 0, 0, 0), 3, 8)
    assert np.allclose(likelihood.sum(axis=1), 1.0)

    # the four levels of page type 2 sit halfway between equal Gaussians, so the regions
    # of h = 1 mirror those of h = 0
    llrs = spa.channel_llrs(likelihood)
    assert np.allclose(llrs[4:], -llrs[:4])
    assert all(llrs[:4] > 0) and all(np.diff(llrs[:4]) < 0)

    # a rounded voltage crosses level k at v >= 64k - 32, so the errors are 31.5 and 32.5 steps away
    ber = 4 / 16 * (q_function(31.5 / sigma) + q_function(32.5 / sigma))
    assert spa.hard_error_rate(likelihood) == pytest.approx(ber, rel=1e-5)


def test_region_likelihoods_match_sensed_cells(matrix):
    sigma = 18.0
    rng = np.random.default_rng(4)
    words, hard, regions = accuracy.soft_pages(matrix, sigma, rng, 8)
    likelihood = spa.region_likelihoods(accuracy.cell_model(sigma), accuracy.PTYPE,
                                        accuracy.OFFSETS, accuracy.PAIRS, accuracy.STEP)
    for bit in (0, 1):
        seen = np.bincount(regions[words == bit], minlength=8)
        total = seen.sum()
        spread = np.sqrt(total * likelihood[bit] * (1 - likelihood[bit]))
        assert np.all(np.abs(seen - total * likelihood[bit]) <= 5 * spread + 2)
    assert (hard != words).mean() == pytest.approx(spa.hard_error_rate(likelihood), rel=0.1)


def test_soft_read_regions_use_strobe_offsets():
    # step 8 puts the strobes of level 7 (416) at 424, 408, 432, 400, 440 and 392
    volts = np.array([380, 395, 405, 415, 416, 425, 433, 450])
    hard = cells.sense(volts, 2, (0, 0, 0, 0))
    strobes = cells.sense_read(volts, 2, (0, 0, 0, 0), 6, 8)
    assert cells.soft_region(hard, strobes).tolist() == [0, 1, 2, 3, 7, 6, 5, 4]


def test_mutual_information_of_a_hard_read():
    likelihood = spa.region_likelihoods(CellModel(sigma=16.0, sigma_erased=16.0), 2,
                                        (0, 0, 0, 0), 1, 0)
    p = spa.hard_error_rate(likelihood)
    entropy = -p * math.log2(p) - (1 - p) * math.log2(1 - p)
    assert spa.mutual_information(likelihood) == pytest.approx(1 - entropy, rel=1e-9)


def test_decodes_codewords(matrix):
    rng = np.random.default_rng(6)
    words = np.stack([encoder.encode(matrix, encoder.random_info(rng)) for _ in range(3)])
    sign = np.where(words == 1, -1.0, 1.0)
    llr = sign * 4.0

    # unit noise around +-2.3 has the LLR 2 x 2.3 x y
    llr[1] = 4.6 * sign[1] * (2.3 + rng.normal(0, 1.0, sign[1].shape))
    llr[2] = rng.normal(0, 1.0, sign[2].shape)
    assert (llr[1] * sign[1] < 0).sum() > 150

    result = spa.decode_batch(matrix, llr, iter_limit=6)
    assert result.converged.tolist() == [True, True, False]
    assert result.iterations[0] == 1 and 1 < result.iterations[1] < 6 and result.iterations[2] == 6
    assert np.array_equal(result.word[:2], words[:2])
