import numpy as np
import pytest

from ugr_model import cells, encoder, ms
from ugr_model.bf import BfSettings
from ugr_model.case import load_matrix
from ugr_model.escalation import Epoch, MsConfig, Request, Status, run_job

ROWS = ((-8, -8, -8, -8), (8, 8, 8, 8))
REQUEST = Request(tag=3, die=6, plane=0, block=77, page=4 * 9 + 1, ptype=1, bucket=5)
LLR_ROW = (12, 7, 3, 1, -12, -7, -3, -1)
GAINS = (4, 8, 24)


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


@pytest.fixture(scope="module")
def codeword(matrix):
    return encoder.encode(matrix, encoder.random_info(np.random.default_rng(41)))


def epoch(matrix, pairs=2, step=5):
    llr = tuple(tuple(LLR_ROW if (p, b) == (1, 5) else (0,) * 8 for b in range(8))
                for p in range(4))
    return Epoch(number=2, code=matrix, bf=BfSettings(), retry=((), ROWS, (), ()),
                 estimator=((0, 0, 0),) + (GAINS,) * 3, llr=llr,
                 soft=((1, 0), (pairs, step), (1, 0), (1, 0)), ms=MsConfig(iter_limit=12))


def noisy(word, ber, seed):
    rng = np.random.default_rng(seed)
    return word ^ (rng.random(word.shape) < ber).astype(np.uint8)


class Reader:
    """Pages by offsets, the rest noisy; reads listed in fail are lost."""

    def __init__(self, pages, other, fail=(), strobes=None):
        self.pages, self.other, self.fail = pages, other, set(fail)
        self.strobes = strobes
        self.calls = []

    def __call__(self, offsets, strobes=1, step=0):
        self.calls.append((tuple(offsets), strobes, step))
        if len(self.calls) - 1 in self.fail:
            return None
        if strobes > 1:
            return self.strobes
        return self.pages.get(tuple(offsets), self.other)


def observations(matrix, pages):
    """Estimate by hand: the page of least load syndrome weight, earlier on a tie."""
    weights = [int(matrix.syndrome(page).sum()) for _, page in pages]
    order = sorted(range(len(pages)), key=lambda i: (weights[i], i))
    return [pages[i] for i in order[:2]]


def test_stage_t_decides_where_rows_fail(matrix, codeword):
    hopeless = noisy(codeword, 0.03, 1)
    row_page = noisy(codeword, 0.02, 2)
    (best, best_page), (second, _) = observations(
        matrix, [((0, 0, 0, 0), hopeless), (ROWS[0], row_page), (ROWS[1], hopeless)])
    assert best == ROWS[0] and second == (0, 0, 0, 0)
    excess = int(best_page.sum()) - 128 * matrix.cols
    ones_move = (abs(excess) * GAINS[0]) >> 8
    sign = (excess > 0) - (excess < 0)
    tracked = tuple(max(-128, min(127, best[k] + max(-24, min(24, ((best[k] - second[k]) * 8 >> 3)
                                                              - (-1) ** k * sign * ones_move))))
                    for k in range(4))
    good = noisy(codeword, 0.001, 3)
    reader = Reader({(0, 0, 0, 0): hopeless, ROWS[0]: row_page, ROWS[1]: hopeless, tracked: good},
                    hopeless)
    done = run_job(REQUEST, epoch(matrix), reader, erased_threshold=256)
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "T"]
    assert (done.status, done.steps, done.final_offsets) == (Status.RETRY, 3, tracked)
    assert done.history_write == tracked and done.sense_error == 0


def test_stage_t_read_repeated(matrix, codeword):
    hopeless = noisy(codeword, 0.03, 4)
    good = noisy(codeword, 0.001, 5)
    reader = Reader({}, hopeless, fail={3})
    reader.pages = {(0, 0, 0, 0): hopeless, ROWS[0]: noisy(codeword, 0.025, 10),
                    ROWS[1]: noisy(codeword, 0.035, 11)}
    first = run_job(REQUEST, epoch(matrix), Reader(dict(reader.pages), hopeless),
                    erased_threshold=256)
    tracked = first.stages[3][1]
    assert tracked not in reader.pages
    reader.pages[tracked] = good
    done = run_job(REQUEST, epoch(matrix), reader, erased_threshold=256)
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "T", "T"]
    assert done.stages[3][2] == "read failed"
    assert (done.status, done.steps, done.sense_error) == (Status.RETRY, 4, 1)
    assert reader.calls[3] == reader.calls[4] == (tracked, 1, 0)


def test_stage_s_maps_regions_of_the_job(matrix, codeword):
    hard = noisy(codeword, 0.012, 6)
    rng = np.random.default_rng(7)
    # the strobes disagree with the hard read mostly where it is wrong
    wrong = hard != codeword
    strobes = [hard ^ (rng.random(hard.shape) < np.where(wrong, 0.6, 0.004)).astype(np.uint8)
               for _ in range(4)]
    reader = Reader({}, hard, strobes=strobes)
    done = run_job(REQUEST, epoch(matrix, pairs=2, step=5), reader, erased_threshold=256)
    tracked = done.stages[-2][1]
    assert reader.calls[-1] == (tracked, 4, 5)

    # regions and LLRs by hand
    differ = sum((page != hard).astype(np.int64) for page in strobes)
    regions = hard.astype(np.int64) * 4 + np.minimum(differ, 3)
    channel = np.array(LLR_ROW)[regions]
    expected = ms.decode(matrix, channel, ms.MsSettings(iter_limit=12), hard)
    assert expected.converged
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "T", "S"]
    assert (done.status, done.steps, done.final_offsets) == (Status.SOFT, 4, tracked)
    assert (done.iterations, done.corrected_bits) == (expected.iterations, expected.corrected_bits)
    assert done.history_write == tracked
    assert done.info == encoder.columns_to_bytes(codeword[:129])


def test_stage_s_failure_and_lost_read(matrix, codeword):
    hard = noisy(codeword, 0.06, 8)
    reader = Reader({}, hard, strobes=[hard] * 4)
    done = run_job(REQUEST, epoch(matrix), reader, erased_threshold=256)
    assert (done.status, done.steps) == (Status.UNCORRECTABLE, 4)
    assert done.iterations == 12 and done.history_write is None
    lost = run_job(REQUEST, epoch(matrix), Reader({}, hard, fail={4}), erased_threshold=256)
    assert (lost.status, lost.steps, lost.sense_error) == (Status.UNCORRECTABLE, 4, 1)
    assert lost.iterations == BfSettings().iter_limit and lost.stages[-1][2] == "read failed"


def test_history_start_and_erased(matrix, codeword):
    start = (3, -5, 7, 0)
    good = noisy(codeword, 0.001, 9)
    done = run_job(REQUEST, epoch(matrix), Reader({start: good}, None), erased_threshold=256,
                   start=start)
    assert (done.status, done.final_offsets, done.history_write) == (Status.HARD, start, None)
    erased = np.ones_like(codeword)
    done = run_job(REQUEST, epoch(matrix), Reader({start: erased}, None), erased_threshold=256,
                   start=start)
    assert (done.status, done.final_offsets, done.steps) == (Status.ERASED, start, 0)


def test_valley_offsets():
    assert cells.valley_offsets(0, 30) == (-1, -5, -9, -21)
    assert cells.valley_offsets(3, 0) == (0, 0, 0, 0)
