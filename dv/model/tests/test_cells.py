import numpy as np

from ugr_model import cells, voltage
from ugr_model.cells import GRAY, PAGE_LEVELS, WL_CELLS, level_voltage, sense


def test_gray_code():
    assert GRAY[0] == 0b1111
    assert sorted(GRAY) == list(range(16))
    for level in range(1, 16):
        assert bin(GRAY[level] ^ GRAY[level - 1]).count("1") == 1
    assert sorted(len(levels) for levels in PAGE_LEVELS) == [3, 4, 4, 4]
    assert sorted(level for levels in PAGE_LEVELS for level in levels) == list(range(1, 16))


def test_sense_rule_counts_levels_at_or_below():
    # page type 3 has levels 6, 10 and 12 at 352, 608 and 736
    volts = np.array([351, 352, 607, 608, 735, 736, -500, 2000])
    assert sense(volts, 3, (0, 0, 0, 0)).tolist() == [1, 0, 0, 1, 1, 0, 1, 0]

    # page type 0 levels 1 and 3 (32 and 160) moved past each other to 159 and 33
    volts = np.array([20, 33, 158, 159, 287, 288])
    assert sense(volts, 0, (127, -127, 0, 0)).tolist() == [1, 0, 0, 1, 1, 0]
    assert sense(np.array([362]), 3, (10, 0, 0, 99)).tolist() == [0]
    assert sense(np.array([361]), 3, (10, 0, 0, 99)).tolist() == [1]


def test_zero_noise_reads_written_data():
    rng = np.random.default_rng(5)
    pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(4)]
    states = voltage.states_of(pages)
    model = voltage.CellModel(sigma=0.0, sigma_erased=0.0)
    volts = voltage.program(states, model, 0, rng)
    for ptype in range(4):
        assert np.array_equal(sense(volts, ptype, (0, 0, 0, 0)), pages[ptype])


def test_erased_reads_ones():
    rng = np.random.default_rng(6)
    volts = voltage.erased(rng, voltage.CellModel())
    for ptype in range(4):
        assert sense(volts, ptype, (0, 0, 0, 0)).sum() >= WL_CELLS - 4


def test_strobe_order_and_saturation():
    offsets = (0, 100, -120, 5)
    strobes = cells.strobe_offsets(offsets, 4, 10)
    assert strobes == [(10, 110, -110, 15), (-10, 90, -128, -5),
                       (20, 120, -100, 25), (-20, 80, -128, -15)]
    assert cells.strobe_offsets(offsets, 6, 200)[4] == (127, 127, 127, 127)
    assert cells.strobe_offsets(offsets, 1, 10) == [offsets]


def test_soft_region():
    hard = np.array([0, 1, 1, 0])
    strobes = [np.array([0, 1, 0, 1]), np.array([1, 1, 0, 1]), np.array([1, 1, 0, 1]),
               np.array([1, 1, 0, 1])]
    assert cells.soft_region(hard, strobes).tolist() == [3, 4, 7, 3]


def test_exact_error_count():
    rng = np.random.default_rng(7)
    pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(4)]
    states = voltage.states_of(pages)
    base = voltage.centred(states, rng)
    for ptype in range(4):
        assert np.array_equal(sense(base, ptype, (0, 0, 0, 0)), pages[ptype])
    volts = voltage.inject_errors(base, states, 2, 77, rng, cols_bits=37120)
    assert (sense(volts, 2, (0, 0, 0, 0)) != pages[2]).sum() == 77
    assert (sense(volts, 2, (0, 0, 0, 0))[37120:] != pages[2][37120:]).sum() == 0
    for ptype in (0, 1, 3):
        assert np.array_equal(sense(volts, ptype, (0, 0, 0, 0)), pages[ptype])


def test_placed_clean_only_at_its_offsets():
    rng = np.random.default_rng(8)
    pages = [rng.integers(0, 2, WL_CELLS, dtype=np.uint8) for _ in range(4)]
    states = voltage.states_of(pages)
    row = (-20, -18, -22, -20)
    volts = voltage.placed(states, rng, {1: row})
    assert np.array_equal(sense(volts, 1, row), pages[1])
    for other in [(0, 0, 0, 0), (-12, -12, -12, -12), (-28, -28, -28, -28)]:
        assert (sense(volts, 1, other) != pages[1]).mean() > 0.01


def test_retention_moves_levels_down():
    states = np.full(20000, 15)
    rng = np.random.default_rng(9)
    model = voltage.CellModel(sigma=4.0, retention=(0, 0, 0, 0, 0, 0, 0, 30))
    assert abs(voltage.program(states, model, 7, rng).mean() - (960 - 30)) < 1
    assert abs(voltage.program(states, model, 0, rng).mean() - 960) < 1
    assert level_voltage(15) == 928
