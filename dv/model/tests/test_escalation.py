import numpy as np
import pytest

from ugr_model import encoder
from ugr_model.bf import BfSettings
from ugr_model.case import load_matrix
from ugr_model.escalation import Epoch, Request, Status, run_job

ROWS = ((-8, -8, -8, -8), (-16, -16, -16, -16), (-24, -24, -24, -24))
REQUEST = Request(tag=9, die=1, plane=2, block=3, page=4 * 17 + 2, ptype=2, bucket=1)


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


@pytest.fixture(scope="module")
def info():
    return encoder.random_info(np.random.default_rng(21))


@pytest.fixture(scope="module")
def codeword(matrix, info):
    return encoder.encode(matrix, info)


def epoch(matrix, rows=ROWS):
    return Epoch(number=5, code=matrix, bf=BfSettings(), retry=((), (), rows, ()))


def reader(pages):
    """Pages by offsets; any other offsets read as noise."""
    def read(offsets):
        return pages.get(tuple(offsets), "noise")
    return read


def noisy(word, ber, seed):
    rng = np.random.default_rng(seed)
    return word ^ (rng.random(word.shape) < ber).astype(np.uint8)


def run(matrix, pages, rows=ROWS, hopeless=None):
    def read(offsets, strobes=1, step=0):
        page = pages.get(tuple(offsets), "noise")
        page = hopeless if isinstance(page, str) else page
        if strobes == 1 or page is None:
            return page
        return [page] * strobes
    return run_job(REQUEST, epoch(matrix, rows), read, erased_threshold=256)


def test_clean_and_hard(matrix, codeword, info):
    done = run(matrix, {(0, 0, 0, 0): codeword})
    assert (done.status, done.steps, done.iterations, done.epoch, done.tag) == (
        Status.CLEAN, 0, 0, 5, 9)
    assert done.info == info
    done = run(matrix, {(0, 0, 0, 0): noisy(codeword, 0.002, 1)})
    assert done.status == Status.HARD and done.corrected_bits > 0 and done.iterations > 0
    assert done.info == info


def test_retry_row_decides(matrix, codeword):
    hopeless = noisy(codeword, 0.05, 3)
    pages = {ROWS[1]: noisy(codeword, 0.001, 2)}
    done = run(matrix, pages, hopeless=hopeless)
    assert (done.status, done.steps, done.final_offsets) == (Status.RETRY, 2, ROWS[1])
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1"]


def test_rows_exhausted(matrix, codeword):
    # every read gives the same page, so the estimate is the stage-H offsets and the zero LLR
    # table decodes to the all-zero word, whose CRC fails
    hopeless = noisy(codeword, 0.05, 4)
    done = run(matrix, {}, hopeless=hopeless)
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "R2", "T", "S"]
    assert (done.status, done.steps, done.final_offsets) == (Status.UNCORRECTABLE, 5, (0, 0, 0, 0))
    assert done.iterations == 1 and done.corrected_bits == int(hopeless.sum())
    assert done.info is None and done.history_write is None


def test_no_retry_rows(matrix, codeword):
    done = run(matrix, {}, rows=(), hopeless=noisy(codeword, 0.05, 4))
    assert [stage for stage, _, _ in done.stages] == ["H", "T", "S"]
    assert (done.status, done.steps, done.final_offsets) == (Status.UNCORRECTABLE, 2, (0, 0, 0, 0))


def test_bad_crc_stops_escalation(matrix):
    bad = encoder.random_info(np.random.default_rng(5), good_crc=False)
    word = encoder.encode(matrix, bad)
    done = run(matrix, {(0, 0, 0, 0): word})
    assert (done.status, done.steps, done.iterations) == (Status.UNCORRECTABLE, 0, 0)
    done = run(matrix, {ROWS[0]: noisy(word, 0.001, 6)}, hopeless=noisy(word, 0.05, 7))
    assert (done.status, done.steps) == (Status.UNCORRECTABLE, 1)
    assert len(done.stages) == 2


def test_erased(matrix):
    page = np.ones((matrix.cols, 256), dtype=np.uint8)
    page[0, :100] = 0
    done = run(matrix, {(0, 0, 0, 0): page})
    assert (done.status, done.steps, done.iterations, done.corrected_bits) == (Status.ERASED, 0, 0, 0)


def test_failed_read_sets_sense_error(matrix, codeword):
    done = run(matrix, {ROWS[0]: codeword}, hopeless=None)
    assert (done.status, done.sense_error, done.steps, done.flags) == (Status.RETRY, 1, 1, 1)
    assert done.stages[0][2] == "read failed"


def test_failed_last_read_reports_last_decode(matrix, codeword):
    # the last row fails to read, stage T reads at the stage-H offsets and stage S decodes
    hopeless = noisy(codeword, 0.05, 8)
    pages = {(0, 0, 0, 0): hopeless, ROWS[0]: hopeless, ROWS[1]: hopeless}
    done = run(matrix, pages, hopeless=None)
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "R2", "T", "S"]
    assert (done.status, done.sense_error, done.steps) == (Status.UNCORRECTABLE, 1, 5)
    assert done.final_offsets == (0, 0, 0, 0)
    assert done.iterations == 1


def test_failed_stage_t_reads_report_last_decode(matrix, codeword):
    hopeless = noisy(codeword, 0.05, 8)
    count = [0]

    def read(offsets, strobes=1, step=0):
        count[0] += 1
        return None if count[0] > 4 else hopeless
    done = run_job(REQUEST, epoch(matrix), read, erased_threshold=256)
    assert [stage for stage, _, _ in done.stages] == ["H", "R0", "R1", "R2", "T", "T"]
    assert (done.status, done.sense_error, done.steps) == (Status.UNCORRECTABLE, 1, 5)
    assert done.final_offsets == ROWS[2]
    assert done.iterations == BfSettings().iter_limit
