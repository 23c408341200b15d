import numpy as np
import pytest

from ugr_model import bf, bfstats, encoder, pkg
from ugr_model.bf import BfSettings, decode
from ugr_model.case import load_matrix

LIFT = 256


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


@pytest.fixture(scope="module")
def codeword(matrix):
    return encoder.encode(matrix, encoder.random_info(np.random.default_rng(11)))


def flipped(word, positions):
    word = word.copy()
    for c, lane in positions:
        word[c, lane] ^= 1
    return word


def reference_decode(matrix, y, settings):
    """Bit-by-bit transcription of the decode, independent of the vectorized model."""
    rows, cols = matrix.rows, matrix.cols
    checks = {(c, l): [r * LIFT + (l - s) % LIFT for r, s in matrix.columns[c]]
              for c in range(cols) for l in range(LIFT)}
    syn = [0] * (rows * LIFT)
    for (c, l), items in checks.items():
        if y[c, l]:
            for k in items:
                syn[k] ^= 1
    x = y.copy()
    slots = (cols + 1) // 2
    pending = []
    t = 0
    while True:
        if not any(syn) and not any(bits for _, bits in pending[-(bf.FLIP_DELAY - 1):]):
            return dict(converged=1, iterations=-(-t // slots), word=x)
        if t == settings.iter_limit * slots:
            for slot, bits in pending[-(bf.FLIP_DELAY - 1):]:
                for bit in bits:
                    for k in checks[bit]:
                        syn[k] ^= 1
            return dict(converged=int(not any(syn)), iterations=settings.iter_limit, word=x)
        threshold = settings.thresholds[min(t // slots, 7)]
        decided = []
        for c in (2 * (t % slots), 2 * (t % slots) + 1):
            if c >= cols:
                continue
            for l in range(LIFT):
                energy = sum(syn[k] for k in checks[(c, l)])
                energy += settings.weight if x[c, l] != y[c, l] else 0
                if energy >= threshold:
                    decided.append((c, l))
        for c, l in decided:
            x[c, l] ^= 1
        pending.append((t, decided))
        if t + 1 - bf.FLIP_DELAY >= 0:
            for bit in pending[t + 1 - bf.FLIP_DELAY][1]:
                for k in checks[bit]:
                    syn[k] ^= 1
        t += 1


def test_clean(matrix, codeword):
    result = decode(matrix, codeword, BfSettings()).item()
    assert (result.converged, result.clean, result.iterations, result.corrected_bits) == (1, 1, 0, 0)
    assert result.syndrome_weight == 0


@pytest.mark.parametrize("count", [1, 40, 110])
def test_corrects_random_errors(matrix, codeword, count):
    rng = np.random.default_rng(count)
    cells = rng.choice(matrix.bits, size=count, replace=False)
    y = flipped(codeword, [(n // LIFT, n % LIFT) for n in cells])
    result = decode(matrix, y, BfSettings()).item()
    assert result.converged and not result.clean
    assert result.corrected_bits == count
    assert np.array_equal(result.word, codeword)
    assert result.syndrome_weight == matrix.syndrome(y).sum()
    assert result.ones == y.sum()


def test_corrects_parity_errors(matrix, codeword):
    y = flipped(codeword, [(c, (7 * c) % LIFT) for c in range(129, 145)])
    result = decode(matrix, y, BfSettings()).item()
    assert result.converged and np.array_equal(result.word, codeword)


def test_fails_at_iteration_limit(matrix, codeword):
    rng = np.random.default_rng(2)
    noise = (rng.random(codeword.shape) < 0.03).astype(np.uint8)
    settings = BfSettings(iter_limit=7)
    result = decode(matrix, codeword ^ noise, settings).item()
    assert not result.converged
    assert result.iterations == 7
    assert result.corrected_bits == (result.word != (codeword ^ noise)).sum()


def test_stop_in_mid_pass_counts_started_passes(matrix, codeword):
    # the last column decides in slot 72, its flip reaches the syndrome in slot 76
    result = decode(matrix, flipped(codeword, [(144, 3)]), BfSettings()).item()
    assert (result.converged, result.iterations, result.corrected_bits) == (1, 2, 1)

    result = decode(matrix, flipped(codeword, [(1, 3)]), BfSettings()).item()
    assert (result.converged, result.iterations, result.corrected_bits) == (1, 1, 1)


def test_stop_waits_for_flips_in_flight(matrix, codeword):
    # with T = 1 and W = 0 the columns of slots 1 to 3 flip on the stale syndrome of the
    # error in column 1; the syndrome is zero before slot 4, but those flips are still
    # on their way, so the decode must go on
    y = flipped(codeword, [(1, 3)])
    settings = BfSettings(thresholds=(1,) * 8, weight=0, iter_limit=3)
    result = decode(matrix, y, settings).item()
    assert not (result.converged and result.iterations == 1)
    reference = reference_decode(matrix, y, settings)
    assert result.converged == reference["converged"]
    assert result.iterations == reference["iterations"]
    assert np.array_equal(result.word, reference["word"])


@pytest.mark.parametrize("seed,ber,limit", [(1, 0.004, 4), (2, 0.012, 2)])
def test_matches_bitwise_reference(matrix, codeword, seed, ber, limit):
    rng = np.random.default_rng(seed)
    y = codeword ^ (rng.random(codeword.shape) < ber).astype(np.uint8)
    settings = BfSettings(iter_limit=limit)
    result = decode(matrix, y, settings).item()
    reference = reference_decode(matrix, y, settings)
    assert result.converged == reference["converged"]
    assert result.iterations == reference["iterations"]
    assert np.array_equal(result.word, reference["word"])


def test_batch_matches_single(matrix, codeword):
    rng = np.random.default_rng(4)
    batch = np.stack([codeword ^ (rng.random(codeword.shape) < p).astype(np.uint8)
                      for p in (0.0, 0.002, 0.004, 0.03)])
    together = decode(matrix, batch, BfSettings())
    for b in range(len(batch)):
        alone = decode(matrix, batch[b], BfSettings()).item()
        item = together.item(b)
        assert (item.converged, item.iterations, item.corrected_bits) == (
            alone.converged, alone.iterations, alone.corrected_bits)


def test_erased_check(matrix):
    y = np.ones((matrix.cols, LIFT), dtype=np.uint8)
    y[3, :200] = 0
    result = decode(matrix, y, BfSettings(), erase_check=True, erased_threshold=200).item()
    assert result.erased and not result.converged and result.iterations == 0
    result = decode(matrix, y, BfSettings(), erase_check=True, erased_threshold=199).item()
    assert not result.erased


def test_abort_at_pass_boundary(matrix, codeword):
    rng = np.random.default_rng(2)
    y = codeword ^ (rng.random(codeword.shape) < 0.03).astype(np.uint8)
    result = decode(matrix, y, BfSettings(), abort_pass=[3]).item()
    assert result.aborted and not result.converged


def test_settings_checks():
    assert BfSettings().errors() == []
    assert BfSettings(thresholds=(5, 4, 3, 3, 3, 3, 3, 1), weight=1).errors() == [
        "threshold not above weight"]
    assert "iteration limit" in BfSettings(iter_limit=64).errors()
    assert BfSettings(iter_limit=0).errors() == []


def test_package_defaults_match_model():
    settings = BfSettings()
    assert pkg.const("BF_WEIGHT_DEFAULT") == settings.weight
    assert pkg.const("BF_ITER_LIMIT_DEFAULT") == settings.iter_limit
    assert tuple(reversed(pkg.const("BF_THRESH_DEFAULT"))) == settings.thresholds


def test_statistics_at_low_error_rate(matrix):
    failures, miscorrections, mean, most = bfstats.measure(matrix, BfSettings(), 0.002, 100)
    assert (failures, miscorrections) == (0, 0)
    assert 2.0 <= mean <= 4.0 and most <= BfSettings().iter_limit
