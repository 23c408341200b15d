import dataclasses

import numpy as np
import pytest

from ugr_model import encoder, pkg
from ugr_model.bf import BfSettings, decode as bf_decode
from ugr_model.case import Case, load_matrix
from ugr_model.code import EMPTY, BaseMatrix, commit_cause
from ugr_model.escalation import MsConfig, Status
from ugr_model.ms import MsSettings, decode as ms_decode

LIFT = 256
NONE = pkg.const("CODE_ERR_NONE")
ROWS = pkg.const("CODE_ERR_ROWS")
COL_WEIGHT = pkg.const("CODE_ERR_COL_WEIGHT")
LAYER_WEIGHT = pkg.const("CODE_ERR_LAYER_WEIGHT")
CIRCS = pkg.const("CODE_ERR_CIRCS")
THRESH = pkg.const("CODE_ERR_THRESH")
MS_LIMIT = pkg.const("CODE_ERR_MS_LIMIT")

LOW_WEIGHT = BfSettings(weight=3)
LIMIT_ZERO = MsConfig(iter_limit=0)


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


def with_row0(matrix, count):
    """The code with circulants added to the first count empty entries of block row 0."""
    shifts = matrix.shifts.copy()
    empty = np.flatnonzero(shifts[0] == EMPTY)[:count]
    shifts[0, empty] = 1
    return BaseMatrix(shifts)


def heavy_row0(matrix):
    """Circulants moved into row 0 from the rows below until only its layer weight breaks."""
    shifts = matrix.shifts.copy()
    limit = pkg.const("LAYER_WEIGHT_MAX")
    for col in np.flatnonzero(shifts[0] == EMPTY):
        if (shifts[0] != EMPTY).sum() > limit:
            break
        row = np.flatnonzero(shifts[1:, col] != EMPTY)[0] + 1
        shifts[0, col], shifts[row, col] = shifts[row, col], EMPTY
    return BaseMatrix(shifts)


def test_cause_codes_match_the_interface():
    assert (NONE, ROWS, COL_WEIGHT, LAYER_WEIGHT, CIRCS, THRESH, MS_LIMIT) == (0, 1, 2, 3, 4, 5, 6)


def test_each_rule_alone(matrix):
    assert commit_cause(matrix, BfSettings(), MsConfig()) == NONE
    wide = BaseMatrix(np.full((15, 144), EMPTY))
    assert commit_cause(wide, BfSettings(), MsConfig()) == ROWS
    assert commit_cause(with_row0(matrix, 1), BfSettings(), MsConfig()) == COL_WEIGHT
    assert commit_cause(heavy_row0(matrix), BfSettings(), MsConfig()) == LAYER_WEIGHT
    assert commit_cause(matrix, LOW_WEIGHT, MsConfig()) == THRESH
    assert commit_cause(matrix, BfSettings(), LIMIT_ZERO) == MS_LIMIT


def test_first_cause_in_the_order_1_4_2_3_5_6(matrix):
    over = with_row0(matrix, pkg.const("CIRCS_MAX") + 1 - 5 * matrix.cols)
    assert set(over.limit_errors()) == {"circulants", "column weight", "layer weight"}
    assert commit_cause(over, BfSettings(), MsConfig()) == CIRCS
    full = BaseMatrix(np.zeros((21, 150), dtype=np.int64))
    assert commit_cause(full, LOW_WEIGHT, LIMIT_ZERO) == ROWS
    assert commit_cause(over, LOW_WEIGHT, LIMIT_ZERO) == CIRCS
    assert commit_cause(with_row0(matrix, 1), LOW_WEIGHT, LIMIT_ZERO) == COL_WEIGHT
    assert commit_cause(heavy_row0(matrix), LOW_WEIGHT, LIMIT_ZERO) == LAYER_WEIGHT
    assert commit_cause(matrix, LOW_WEIGHT, LIMIT_ZERO) == THRESH


def test_bit_flipping_limit_of_zero_is_accepted_and_runs_no_pass(matrix):
    settings = BfSettings(iter_limit=0)
    assert settings.errors() == []
    assert commit_cause(matrix, settings, MsConfig()) == NONE
    word = encoder.encode(matrix, encoder.random_info(np.random.default_rng(4)))
    noisy = word.copy()
    noisy[3, 17] ^= 1
    result = bf_decode(matrix, np.stack([word, noisy]), settings)
    assert result.converged.tolist() == [True, False]
    assert result.iterations.tolist() == [0, 0]
    assert result.corrected_bits.tolist() == [0, 0]
    assert np.array_equal(result.word[1], noisy)


def test_min_sum_limit_of_zero_is_refused_by_the_commit_not_the_field():
    assert MsSettings(iter_limit=0).errors() == []
    with pytest.raises(ValueError):
        Case({"ms": {"iter_limit": 0}})
    with pytest.raises(ValueError):
        Case({"epochs": [{"ms": {"iter_limit": 0}}]})
    with pytest.raises(ValueError):
        Case({"ms": {"iter_limit": 64}})


def test_min_sum_decode_refuses_a_limit_of_zero(matrix):
    llr = np.full((matrix.cols, LIFT), 4)
    with pytest.raises(ValueError):
        ms_decode(matrix, llr, MsSettings(iter_limit=0), np.zeros_like(llr))


@pytest.mark.parametrize("fixed", [False, True])
def test_decode_that_runs_its_whole_limit_reports_the_limit(matrix, fixed):
    limit = (1 << pkg.const("MS_ITER_W")) - 1
    rng = np.random.default_rng(8)
    llr = rng.choice([-2, 2], (matrix.cols, LIFT))
    result = ms_decode(matrix, llr, MsSettings(iter_limit=limit, fixed=fixed), (llr < 0) * 1)
    assert (result.converged, result.iterations) == (False, limit)


def test_fixed_mode_at_63_reports_63_on_a_converging_codeword(matrix):
    word = encoder.encode(matrix, encoder.random_info(np.random.default_rng(6)))
    llr = np.where(word == 1, -6, 6)
    llr[5, :12] = -llr[5, :12]
    hard = (llr < 0).astype(np.uint8)
    early = ms_decode(matrix, llr, MsSettings(iter_limit=63), hard)
    fixed = ms_decode(matrix, llr, MsSettings(iter_limit=63, fixed=True), hard)
    assert early.converged and early.iterations < 63
    assert (fixed.converged, fixed.iterations) == (True, 63)
    assert np.array_equal(fixed.word, word)


def test_case_with_a_bit_flipping_limit_of_zero(tmp_path):
    case = Case({"bf": {"iter_limit": 0},
                 "jobs": [{"kind": "clean"}, {"kind": "errors", "errors": 4}]})
    case.write(tmp_path)
    lines = [line.split() for line in (tmp_path / "cpl.txt").read_text().splitlines()]
    status = [Status(int(line[3], 16)) for line in lines]
    assert status == [Status.CLEAN, Status.UNCORRECTABLE]
    assert "W 1604 100 0" in (tmp_path / "apb.txt").read_text().splitlines()
