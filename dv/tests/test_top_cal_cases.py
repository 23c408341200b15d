import pathlib
import sys
import tomllib

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from ugr_model import cal  # noqa: E402
from ugr_model.case import Case  # noqa: E402
from ugr_model.escalation import Status  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parent / "cases"
PTYPE = 0


def generated(name, tmp_path):
    with open(CASES / f"{name}.toml", "rb") as handle:
        case = Case(tomllib.load(handle))
    case.write(tmp_path)
    return case


def rows_of(path):
    return {int(line.split()[0], 16): [int(v, 16) for v in line.split()[1:]]
            for line in path.read_text().splitlines()}


def completions(path):
    return [line.split() for line in path.read_text().splitlines()]


@pytest.mark.parametrize("name, pairs", [("top_cal_basic", 3), ("top_cal_p1", 1),
                                         ("top_cal_p2", 2), ("top_cal_skewed", 3),
                                         ("top_cal_errors", 3), ("top_cal_aging", 3)])
def test_cal_case_fits_the_bins_it_expects(name, pairs, tmp_path):
    case = generated(name, tmp_path)
    assert case.tables[2][PTYPE][0] == pairs
    bins = rows_of(tmp_path / "cal_bins_before.txt")
    llr = rows_of(tmp_path / "cal_llr.txt")
    plan = [int(v, 16) for v in (tmp_path / "cal_plan.txt").read_text().split()]
    _, hold, mask, written, skipped, ptypes_skipped, _ = plan

    # the fit of the bins the test reads back before the apply
    histogram = cal.Histogram()
    histogram.bins[:] = np.array([bins[row] for row in range(cal.ROWS)])
    histogram.records[PTYPE] = cal.Record(True, pairs, case.tables[2][PTYPE][1])
    settings = case.calibration.settings
    fit = cal.fit(histogram, mask, case.tables[2], settings.scale, settings.minimum)
    assert (fit.rows_written, fit.rows_skipped, fit.ptypes_skipped_mask) == (
        written, skipped, ptypes_skipped)
    assert written >= 1 and ptypes_skipped == mask & ~(1 << PTYPE)
    for (ptype, bucket), row in fit.rows.items():
        assert [v & 0x1F for v in row] == llr[cal.row_index(ptype, bucket)]
        # regions with d above P are written as 0
        assert all(row[r] == 0 for r in range(cal.NUM_REGIONS) if r % 4 > pairs)
    for ptype, bucket in fit.skipped_rows:
        shadow = case.tables[3][ptype][bucket]
        assert [v & 0x1F for v in shadow] == llr[cal.row_index(ptype, bucket)]

    # every SOFT job is calibrated, the epoch 2 jobs all decode with the fitted rows
    lines = completions(tmp_path / "cpl.txt")
    assert len(lines) == len(case.jobs)
    for index, line in enumerate(lines):
        status, epoch, flags = int(line[3], 16), int(line[11], 16), int(line[12], 16)
        assert epoch == (1 if index < hold else 2)
        assert flags == (0x10 if status == Status.SOFT else 0)
        if epoch == 2 or name != "top_cal_errors":
            assert status == Status.SOFT
    state = (tmp_path / "cal_state_before.txt").read_text().split()
    assert int(state[0], 16) == sum(int(line[12], 16) >> 4 for line in lines[:hold])


def test_skewed_case_fits_other_rows_than_the_plain_ratio(tmp_path):
    case = generated("top_cal_skewed", tmp_path)
    bins = rows_of(tmp_path / "cal_bins_before.txt")[cal.row_index(PTYPE, 0)]
    zeros, ones = bins[:cal.NUM_REGIONS], bins[cal.NUM_REGIONS:]
    assert sum(zeros) > 8 * sum(ones)
    # without the totals every entry moves towards 0, which the fit of the case must not do
    plain = [cal.fit_region(n0, n1, 1, 1, cal.SCALE_DEFAULT)
             for n0, n1 in zip(zeros, ones)]
    fitted = case.calibration.fit.rows[(PTYPE, 0)]
    assert plain != list(fitted)
    assert fitted[4] < 0 and plain[4] > fitted[4]


def test_existing_cases_carry_no_calibrated_flag(tmp_path):
    generated("top_soft", tmp_path)
    for line in completions(tmp_path / "cpl.txt"):
        assert int(line[12], 16) & 0x10 == 0


def test_errors_case_drops_a_sample_and_skips_a_used_row(tmp_path):
    case = generated("top_cal_errors", tmp_path)
    added, dropped = (int(v, 16) for v in
                      (tmp_path / "cal_state_before.txt").read_text().split()[:2])
    assert added >= 1 and dropped == 1
    bins = rows_of(tmp_path / "cal_bins_before.txt")
    used = [row for row in range(cal.ROWS) if any(bins[row])]
    fit = case.calibration.fit
    assert any(row in used for row in (cal.row_index(*key) for key in fit.skipped_rows))
    assert any(cal.row_index(*key) in used for key in fit.rows)
    # the skipped row keeps the shadow of epoch 1, the write the test makes there differs
    llr = rows_of(tmp_path / "cal_llr.txt")
    assert llr[1] == [v & 0x1F for v in case.tables[3][PTYPE][1]] and llr[1][:4] != [5] * 4
    cleared = rows_of(tmp_path / "cal_bins_cleared.txt")
    assert not any(any(cleared[row]) for row in range(cal.NUM_BUCKETS))
    state = (tmp_path / "cal_state_cleared.txt").read_text().splitlines()
    assert state[0] == (tmp_path / "cal_state_end.txt").read_text().splitlines()[0]
    assert state[1 + PTYPE] == "0 0 0"


def test_aging_case_halves_its_rows(tmp_path):
    case = generated("top_cal_aging", tmp_path)
    assert case.calibration.settings.age == 16
    bins = rows_of(tmp_path / "cal_bins_before.txt")
    calibrated = sum(1 for job in case.jobs[:case.calibration.hold]
                     if job.request.bucket == 0 and job.first_run.status == Status.SOFT)
    codeword = case.matrix.cols * 256
    assert calibrated >= 3 and sum(bins[0]) < 1 << 16 < calibrated * codeword
