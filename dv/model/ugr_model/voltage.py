import dataclasses

import numpy as np

from . import cells
from .cells import NUM_STATES, PAGE_LEVELS, WL_CELLS, level_voltage, state_mean

VOLTAGE_MIN = -32768
VOLTAGE_MAX = 32767


@dataclasses.dataclass(frozen=True)
class CellModel:
    sigma: float = 10.0
    sigma_erased: float = 24.0
    # bucket 0 is fresh, and bucket 7 moves the top state past its lower read level
    retention: tuple = (0, 6, 12, 18, 24, 32, 40, 48)
    disturb: float = 0.0


def _to_int(voltages):
    return np.clip(np.rint(voltages), VOLTAGE_MIN, VOLTAGE_MAX).astype(np.int16)


def states_of(pages):
    """States of a word line from its four pages of WL_CELLS bits."""
    return cells.states_from_pages(pages)


def program(states, model, bucket, rng):
    """Gaussian program states, retention shift of the bucket and read-disturb noise."""
    states = np.asarray(states)
    means = np.where(states == 0, state_mean(0), cells.STATE_SPACING * states).astype(float)
    sigmas = np.where(states == 0, model.sigma_erased, model.sigma)
    voltages = means + sigmas * rng.standard_normal(states.shape)

    # retention moves higher states further down
    voltages -= np.where(states > 0, model.retention[bucket] * states / (NUM_STATES - 1), 0.0)

    # read disturb pushes the low states up
    if model.disturb > 0:
        low = states < 4
        scale = model.disturb * (4 - states[low]) / 4
        voltages[low] += rng.exponential(scale)
    return _to_int(voltages)


def boundaries(offsets_by_ptype=None):
    """Voltage of every read level k (index 1 to 15) after the given per-page offsets."""
    bounds = np.array([level_voltage(k) for k in range(NUM_STATES)], dtype=float)
    if offsets_by_ptype:
        for ptype, offsets in offsets_by_ptype.items():
            for index, level in enumerate(PAGE_LEVELS[ptype]):
                bounds[level] += offsets[index]
    return bounds


def placed(states, rng, offsets_by_ptype=None, spread=6.0, margin=2):
    """Voltages packed close to the read levels moved by the given offsets.

    Every cell reads its own state at exactly those offsets and lies within a few
    times spread of one of its state's two levels, so other offsets cause many errors.
    """
    states = np.asarray(states)
    bounds = boundaries(offsets_by_ptype)
    lower = np.where(states > 0, bounds[np.maximum(states, 1)], bounds[1] - 4 * cells.STATE_SPACING)
    upper = np.where(states < NUM_STATES - 1,
                     bounds[np.minimum(states + 1, NUM_STATES - 1)] - 1,
                     bounds[NUM_STATES - 1] + 4 * cells.STATE_SPACING)
    if np.any(upper - lower < 2 * margin):
        raise ValueError("offsets leave a state no room between its levels")
    distance = margin + rng.exponential(spread, size=states.shape)
    near_lower = rng.random(states.shape) < 0.5
    voltages = np.where(near_lower, lower + distance, upper - distance)
    voltages = np.clip(voltages, lower + margin, upper - margin)
    return _to_int(voltages)


def centred(states, rng, sigma=8.0, margin=4):
    """Voltages near the state means that read without error at zero offsets."""
    states = np.asarray(states)
    bounds = boundaries()
    lower = np.where(states > 0, bounds[np.maximum(states, 1)], -10 * cells.STATE_SPACING)
    upper = np.where(states < NUM_STATES - 1, bounds[np.minimum(states + 1, NUM_STATES - 1)] - 1,
                     20 * cells.STATE_SPACING)
    means = np.where(states == 0, state_mean(0), cells.STATE_SPACING * states)
    voltages = means + sigma * rng.standard_normal(states.shape)
    return _to_int(np.clip(voltages, lower + margin, upper - margin))


def inject_errors(voltages, states, ptype, count, rng, cols_bits=WL_CELLS, depth=4):
    """Move exactly count cells of the first cols_bits across a level of one page type."""
    voltages = np.array(voltages, dtype=np.int16)
    states = np.asarray(states)
    levels = PAGE_LEVELS[ptype]
    down = np.isin(states, levels)
    up = np.isin(states + 1, levels)
    candidates = np.flatnonzero((down | up)[:cols_bits])
    chosen = rng.choice(candidates, size=count, replace=False)
    for cell in chosen:
        state = int(states[cell])
        go_down = down[cell] and (not up[cell] or rng.random() < 0.5)
        if go_down:
            voltages[cell] = level_voltage(state) - 1 - rng.integers(0, depth)
        else:
            voltages[cell] = level_voltage(state + 1) + rng.integers(0, depth)
    return voltages


def erased(rng, model):
    return program(np.zeros(WL_CELLS, dtype=np.int64), model, 0, rng)
