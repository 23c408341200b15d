import numpy as np
import pytest

from ugr_model import encoder, floor, pkg
from ugr_model.case import load_matrix
from ugr_model.code import EMPTY, BaseMatrix
from ugr_model.ms import MAG_MAX, WIDE_MAG_MAX, MsSettings, decode, decode_batch

LIFT = 256


def flat_matrix(rows, cols, members):
    """Base matrix with shift 0 at (r, c) for every c in members[r]."""
    shifts = np.full((rows, cols), EMPTY)
    for r, items in enumerate(members):
        shifts[r, list(items)] = 0
    return BaseMatrix(shifts)


def column_llrs(values):
    return np.repeat(np.array(values)[:, None], LIFT, axis=1)


def channel_hard(llr):
    return (np.asarray(llr) < 0).astype(np.uint8)


def run(matrix, values, settings, abort=None, magnitude_max=MAG_MAX):
    llr = column_llrs(values)
    return decode(matrix, llr, settings, channel_hard(llr), abort_before_layer=abort,
                  magnitude_max=magnitude_max)


def assert_posterior(result, values):
    assert np.array_equal(result.posterior, column_llrs(values))


def sat(value, limit):
    return max(-limit, min(limit, value))


def reference_decode(matrix, llr, settings, hard, abort_before_layer=None, cap=7):
    """Check-by-check transcription of the min-sum rules, independent of the vectorized model."""
    post = {(c, l): sat(int(llr[c, l]), 15) for c in range(matrix.cols) for l in range(LIFT)}
    circulants = [[(c, int(matrix.shifts[r, c])) for c in range(matrix.cols)
                   if matrix.shifts[r, c] != EMPTY] for r in range(matrix.rows)]
    message = {}
    layers_run = 0
    converged = False
    iterations = 0
    for iteration in range(1, settings.iter_limit + 1):
        clean = True
        for r in range(matrix.rows):
            if abort_before_layer == layers_run:
                word = np.array([[int(post[c, l] < 0) for l in range(LIFT)]
                                 for c in range(matrix.cols)], dtype=np.uint8)
                return dict(converged=False, iterations=0, corrected_bits=0, aborted=True, word=word)
            updates = {}
            for i in range(LIFT):
                bits = [(c, (i + s) % LIFT) for c, s in circulants[r]]
                q = [sat(post[bit] - message.get((r, i, bit), 0), 31) for bit in bits]
                m = [min(abs(value), cap) for value in q]
                ordered = sorted(m)
                min1, min2 = ordered[0], (ordered + [cap])[1]
                first = m.index(min1)
                parity = sum(value < 0 for value in q) % 2
                decisions = 0
                for j, bit in enumerate(bits):
                    k = min2 if j == first else min1
                    magnitude = max(k - settings.offset, 0)
                    sign = parity ^ int(q[j] < 0)
                    new = -magnitude if sign else magnitude
                    message[(r, i, bit)] = new
                    updates[bit] = sat(q[j] + new, 31)
                    decisions ^= int(updates[bit] < 0)
                    if (updates[bit] < 0) != (post[bit] < 0):
                        clean = False
                if decisions:
                    clean = False
            post.update(updates)
            layers_run += 1
        iterations = iteration
        if clean and not settings.fixed:
            converged = True
            break
        converged = clean
    word = np.array([[int(post[c, l] < 0) for l in range(LIFT)] for c in range(matrix.cols)],
                    dtype=np.uint8)
    return dict(converged=converged, iterations=iterations,
                corrected_bits=int((word != hard).sum()), aborted=False, word=word)


def same(result, expected):
    assert result.converged == expected["converged"]
    assert result.iterations == expected["iterations"]
    assert result.corrected_bits == expected["corrected_bits"]
    assert result.aborted == expected["aborted"]
    assert np.array_equal(result.word, expected["word"])


@pytest.fixture(scope="module")
def default_code():
    return load_matrix("code_r16.txt")


@pytest.fixture(scope="module")
def small_code():
    # column weight 3, row weight 9; the all-zero word is a codeword of any matrix
    shifts = np.random.default_rng(3).integers(0, LIFT, (4, 12))
    shifts[np.arange(12) % 4, np.arange(12)] = EMPTY
    return BaseMatrix(shifts)


def noisy_llrs(rng, matrix, spreads):
    spreads = np.array(spreads, dtype=float)[:, None, None]
    llr = np.rint(4 + spreads * rng.standard_normal((len(spreads), matrix.cols, LIFT)))
    return np.clip(llr, -16, 15).astype(np.int64)


def test_defaults_match_package():
    settings = MsSettings()
    assert settings.offset == pkg.const("MS_OFFSET_DEFAULT") == 1
    assert settings.iter_limit == pkg.const("MS_ITER_LIMIT_DEFAULT") == 10
    assert not settings.fixed
    assert settings.errors() == []
    assert MsSettings(offset=8).errors() == ["offset"]
    assert MsSettings(iter_limit=0).errors() == []
    assert MsSettings(iter_limit=64).errors() == ["iteration limit"]


def test_zero_q_is_positive_and_a_changed_decision_is_not_clean():
    # Q = 0, 5, -7 gives S = 1; the zero bit takes -(min2) = -5 and flips, and the row is
    # then satisfied, but iteration 1 changed a decision, so iteration 2 is the clean one
    matrix = flat_matrix(1, 3, [(0, 1, 2)])
    result = run(matrix, [0, 5, -7], MsSettings(offset=0))
    assert_posterior(result, [-5, 5, -7])
    assert (result.converged, result.iterations, result.aborted) == (True, 2, False)
    assert result.corrected_bits == LIFT


def test_repeated_min1_gives_min1_everywhere():
    # m = 3, 3, 8, 9 has min1 = min2 = 3, so every message has magnitude 3 - 1
    matrix = flat_matrix(1, 4, [(0, 1, 2, 3)])
    result = run(matrix, [3, 3, 8, -9], MsSettings(iter_limit=1))
    assert_posterior(result, [1, 1, 6, -7])
    assert (result.converged, result.iterations) == (False, 1)


def test_offset_floor_at_zero():
    # k = 4, 2, 2 against O = 3 leaves a message only at the min1 position
    matrix = flat_matrix(1, 3, [(0, 1, 2)])
    result = run(matrix, [2, 4, -6], MsSettings(offset=3, iter_limit=1))
    assert_posterior(result, [1, 4, -6])
    result = run(matrix, [2, 4, -6], MsSettings(offset=7, iter_limit=4))
    assert_posterior(result, [2, 4, -6])
    assert (result.converged, result.iterations) == (False, 4)


def test_channel_llr_clamped_to_15():
    # -16 loads as -15, and both -15 and 9 compare as 7, so bit 1 takes -7 and flips
    matrix = flat_matrix(1, 3, [(0, 1, 2)])
    result = run(matrix, [-16, 5, 9], MsSettings(offset=0, iter_limit=1))
    assert_posterior(result, [-10, -2, 4])
    assert (result.converged, result.iterations) == (False, 1)


def test_compared_magnitude_stops_at_7():
    # m = 7, 7, 7 for Q = 8, -7, 12, so min1 = min2 = 7 and every message is 7 - 1
    matrix = flat_matrix(1, 3, [(0, 1, 2)])
    result = run(matrix, [8, -7, 12], MsSettings(iter_limit=1))
    assert_posterior(result, [2, -1, 6])
    assert (result.converged, result.iterations) == (False, 1)

    # m = 6 against 7 still picks out the smallest
    result = run(matrix, [6, -7, 12], MsSettings(iter_limit=1))
    assert_posterior(result, [0, -2, 7])


def test_single_circulant_row_takes_min2_as_7():
    # row 1 holds column 0 alone, so it sends 7 - 1 with the sign of Q = 1
    matrix = flat_matrix(2, 2, [(0, 1), (0,)])
    result = run(matrix, [-3, 5], MsSettings(iter_limit=1))
    assert_posterior(result, [7, 3])
    assert (result.converged, result.iterations) == (False, 1)


def test_posterior_saturates_at_31():
    # three rows add 6 each to 15, 15 and 12; 33 saturates and the rows are satisfied
    matrix = flat_matrix(3, 3, [(0, 1, 2)] * 3)
    result = run(matrix, [15, 15, 12], MsSettings())
    assert_posterior(result, [31, 31, 30])
    assert (result.converged, result.iterations, result.corrected_bits) == (True, 1, 0)


def test_fixed_mode_runs_every_iteration():
    matrix = flat_matrix(2, 3, [(0, 1, 2), (0, 1, 2)])
    result = run(matrix, [15, 15, 12], MsSettings(iter_limit=3, fixed=True))
    assert_posterior(result, [27, 27, 24])
    assert (result.converged, result.iterations) == (True, 3)


def test_q_saturates_at_31():
    # bit 0 ends iteration 1 at -31 holding +6 from row 0; Q = -37 saturates to -31, so row 0
    # leaves -25 and rows 1 to 4 then see Q = -19
    matrix = flat_matrix(5, 6, [(0, 1), (0, 2), (0, 3), (0, 4), (0, 5)])
    values = [-15, 15, -15, -15, -15, -15]
    result = run(matrix, values, MsSettings(iter_limit=1))
    assert_posterior(result, [-31, 9, -21, -21, -21, -21])
    result = run(matrix, values, MsSettings(iter_limit=2, fixed=True))
    assert_posterior(result, [-25, 9, -21, -21, -21, -21])
    assert (result.converged, result.iterations, result.corrected_bits) == (False, 2, 0)


def test_wide_messages_of_the_earlier_rule():
    # with a cap of 15 the same rows send 14 and the posteriors reach 31 in two layers
    matrix = flat_matrix(2, 3, [(0, 1, 2), (0, 1, 2)])
    result = run(matrix, [15, 15, 12], MsSettings(), magnitude_max=WIDE_MAG_MAX)
    assert_posterior(result, [31, 31, 31])
    result = run(matrix, [15, 15, 12], MsSettings(), abort=1, magnitude_max=WIDE_MAG_MAX)
    assert_posterior(result, [26, 26, 26])


def test_abort_before_a_layer():
    matrix = flat_matrix(2, 3, [(0, 1, 2), (0, 1, 2)])
    result = run(matrix, [15, 15, 12], MsSettings(), abort=0)
    assert (result.aborted, result.converged, result.iterations, result.corrected_bits) == (
        True, False, 0, 0)
    assert_posterior(result, [15, 15, 12])

    result = run(matrix, [15, 15, 12], MsSettings(), abort=1)
    assert (result.aborted, result.converged, result.iterations) == (True, False, 0)
    assert_posterior(result, [21, 21, 18])

    # fixed mode does not stop at the clean iteration, so the boundary abort is taken
    result = run(matrix, [15, 15, 12], MsSettings(iter_limit=3, fixed=True), abort=2)
    assert (result.aborted, result.converged, result.iterations) == (True, False, 0)

    result = run(matrix, [15, 15, 12], MsSettings(), abort=99)
    assert (result.aborted, result.converged, result.iterations) == (False, True, 1)


def test_convergence_and_limit_win_over_abort():
    matrix = flat_matrix(2, 3, [(0, 1, 2), (0, 1, 2)])
    result = run(matrix, [15, 15, 12], MsSettings(), abort=2)
    assert (result.aborted, result.converged, result.iterations) == (False, True, 1)

    matrix = flat_matrix(1, 3, [(0, 1, 2)])
    result = run(matrix, [2, 4, -6], MsSettings(offset=7, iter_limit=2), abort=2)
    assert (result.aborted, result.converged, result.iterations) == (False, False, 2)
    result = run(matrix, [2, 4, -6], MsSettings(offset=7, iter_limit=2), abort=1)
    assert (result.aborted, result.converged, result.iterations) == (True, False, 0)


def test_noiseless_codeword_converges_in_one_iteration(default_code):
    word = encoder.encode(default_code, encoder.random_info(np.random.default_rng(5)))
    llr = np.where(word == 1, -7, 7)
    result = decode(default_code, llr, MsSettings(), word)
    assert (result.converged, result.iterations, result.corrected_bits) == (True, 1, 0)
    assert np.array_equal(result.word, word)


def test_corrects_noisy_codeword(default_code):
    rng = np.random.default_rng(8)
    word = encoder.encode(default_code, encoder.random_info(rng))
    sign = np.where(word == 1, -1, 1)
    llr = np.clip(np.rint(sign * (4 + rng.normal(0, 1.5, word.shape))), -16, 15).astype(int)
    hard = channel_hard(llr)
    assert (hard != word).sum() > 100
    result = decode(default_code, llr, MsSettings(), hard)
    assert result.converged and 1 < result.iterations < 10
    assert np.array_equal(result.word, word)
    assert result.corrected_bits == (hard != word).sum()


def test_codeword_lost_to_saturation_with_wide_messages(default_code):
    word, hard, llr = floor.regression_codeword(default_code)
    assert 250 < (hard != word).sum() < 400
    wide = decode(default_code, llr, MsSettings(), hard, magnitude_max=WIDE_MAG_MAX)
    assert not wide.converged and (wide.word != word).sum() > 30000
    result = decode(default_code, llr, MsSettings(), hard)
    assert result.converged and result.iterations < 10
    assert np.array_equal(result.word, word)


@pytest.mark.parametrize("settings", [MsSettings(iter_limit=6),
                                      MsSettings(offset=2, iter_limit=3, fixed=True)])
def test_matches_check_by_check_reference(small_code, settings):
    rng = np.random.default_rng(21)
    llr = noisy_llrs(rng, small_code, [1.5, 2.1, 3.0])
    outcomes = set()
    for b in range(len(llr)):
        hard = channel_hard(llr[b])
        result = decode(small_code, llr[b], settings, hard)
        same(result, reference_decode(small_code, llr[b], settings, hard))
        outcomes.add((result.converged, result.iterations))
    assert len(outcomes) > 1

    hard = channel_hard(llr[0])
    result = decode(small_code, llr[0], settings, hard, abort_before_layer=5)
    same(result, reference_decode(small_code, llr[0], settings, hard, abort_before_layer=5))


def test_batch_matches_single(small_code, default_code):
    rng = np.random.default_rng(9)
    for matrix, spreads in ((small_code, [1.5, 2.0, 2.2, 3.0, 1.8, 2.0, 2.1, 1.0]),
                            (default_code, [1.2, 1.4, 1.5, 4.0, 1.45, 1.4, 1.6, 1.0])):
        llr = noisy_llrs(rng, matrix, spreads)
        hard = (rng.random(llr.shape) < 0.5).astype(np.uint8)
        aborts = [None, None, 3, None, 0, 17, 2 * matrix.rows, None]
        for settings in (MsSettings(), MsSettings(offset=0, iter_limit=4, fixed=True)):
            together = decode_batch(matrix, llr, settings, hard, abort_before_layer=aborts)
            iterations = set()
            for b in range(len(llr)):
                alone = decode(matrix, llr[b], settings, hard[b], abort_before_layer=aborts[b])
                item = together[b]
                assert (item.converged, item.iterations, item.corrected_bits, item.aborted) == (
                    alone.converged, alone.iterations, alone.corrected_bits, alone.aborted)
                assert np.array_equal(item.word, alone.word)
                assert np.array_equal(item.posterior, alone.posterior)
                iterations.add((item.converged, item.iterations))
            assert len(iterations) > 2

        plain = decode_batch(matrix, llr, MsSettings(), hard)
        assert not any(item.aborted for item in plain)


def test_rejects_out_of_range_llr(small_code):
    llr = np.zeros((small_code.cols, LIFT), dtype=int)
    llr[0, 0] = 16
    with pytest.raises(ValueError):
        decode(small_code, llr, MsSettings(), channel_hard(llr))


def test_row_without_circulant_changes_nothing():
    values = [1, -2, 3]
    alone = run(flat_matrix(1, 3, [(0, 1, 2)]), values, MsSettings(fixed=True, iter_limit=3))
    padded = run(flat_matrix(2, 3, [(0, 1, 2), ()]), values, MsSettings(fixed=True, iter_limit=3))
    assert np.array_equal(alone.posterior, padded.posterior)
    assert (alone.converged, alone.iterations) == (padded.converged, padded.iterations)
