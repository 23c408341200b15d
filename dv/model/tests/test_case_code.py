import tomllib

import pytest

from ugr_model import regs
from ugr_model.case import Case
from ugr_model.code import EMPTY
from ugr_model.escalation import Status
from ugr_model.pkg import const

CODE_DIM = const("UGR_REG_CODE_DIM")
CODE_WINDOW = const("UGR_WIN_CODE")
ROW_STRIDE = const("UGR_WIN_CODE_ROW_STRIDE")
COL_STRIDE = const("UGR_WIN_CODE_COL_STRIDE")

CASE = """
seed = 9
epoch_count = 3

[[epochs]]
code = "code_r20.txt"
bf.iter_limit = 12

[[epochs]]
code = "code_r16.txt"

[[jobs]]
channel = 0
kind = "noise"
count = 2

[[jobs]]
channel = 1
kind = "noise"
count = 2
code = "code_r20.txt"
"""


@pytest.fixture(scope="module")
def case():
    return Case(tomllib.loads(CASE))


def code_writes(lines):
    """CODE_DIM and the (row, col) of every entry write, in order."""
    dims = [data for op, address, data, _ in lines if op == "W" and address == CODE_DIM]
    entries = [divmod(address - CODE_WINDOW, ROW_STRIDE) for op, address, _, _ in lines
               if op == "W" and address >= CODE_WINDOW]
    return dims, [(row, offset // COL_STRIDE) for row, offset in entries]


def test_code_settings_follow_the_epoch(case):
    assert [case.matrix_of(number).rows for number in (1, 2, 3)] == [16, 20, 16]
    assert [case.epoch_of(number).code.cols for number in (1, 2, 3)] == [145, 149, 145]
    # epoch 3 names no settings, so it keeps the CODE_BF of epoch 2
    assert [case.epoch_of(number).bf.iter_limit for number in (1, 2, 3)] == [10, 12, 12]


def test_page_decodes_in_the_code_it_was_written_with(case):
    for job in case.jobs:
        own = 1 if job.code == "code_r16.txt" else 2
        other = 3 - own
        assert case.run(job, own, None).status in (Status.CLEAN, Status.HARD)
        done = case.run(job, other, None)
        assert done.status == Status.UNCORRECTABLE and done.info is None


def test_read_senses_the_columns_of_the_epoch(case):
    job = case.jobs[0]
    assert case.read_page(job, bits=case.matrix_of(2).bits)((0, 0, 0, 0)).shape == (149, 256)
    assert case.read_page(job)((0, 0, 0, 0)).shape == (145, 256)


def test_epoch_scripts_write_only_inside_the_window(case):
    dims, entries = code_writes(case.table_lines(2))
    assert dims == [20 << const("UGR_CODE_DIM_ROWS_LSB")]
    assert entries and all(row < 20 and col < 149 for row, col in entries)
    assert any(op == "W" and address == const("UGR_REG_CODE_BF")
               for op, address, _, _ in case.table_lines(2))

    dims, entries = code_writes(case.table_lines(3))
    assert dims == [16 << const("UGR_CODE_DIM_ROWS_LSB")]
    assert entries and all(row < 16 and col < 145 for row, col in entries)
    assert not any(op == "W" and address == const("UGR_REG_CODE_BF")
                   for op, address, _, _ in case.table_lines(3))


def test_shadow_after_the_scripts_holds_the_code_of_the_epoch(case):
    image = {}
    for row, col, shift in ((r, c, int(case.matrix.shifts[r, c])) for r in range(16)
                            for c in range(145)):
        image[(row, col)] = shift
    for number in (2, 3):
        for op, address, data, _ in case.table_lines(number):
            if op == "W" and address >= CODE_WINDOW:
                row, offset = divmod(address - CODE_WINDOW, ROW_STRIDE)
                valid = data >> const("UGR_CODE_ENTRY_VALID_LSB") & 1
                image[(row, offset // COL_STRIDE)] = data & 0xFF if valid else EMPTY
        matrix = case.matrix_of(number)
        assert all(image.get((r, c), EMPTY) == matrix.shifts[r, c]
                   for r in range(matrix.rows) for c in range(matrix.cols))
    # rows 16 to 19 keep the entries of the code with 20 rows
    assert any(image.get((19, c), EMPTY) != EMPTY for c in range(149))


def test_epochs_list_must_not_cycle_into_other_code_settings():
    description = tomllib.loads(CASE)
    description["epoch_count"] = 4
    del description["epochs"][0]["bf"]
    description["epochs"][1]["bf"] = {"iter_limit": 14}
    with pytest.raises(ValueError, match="comes back round"):
        Case(description)
