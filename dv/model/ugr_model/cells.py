import numpy as np

from .pkg import const

NUM_STATES = 16
NUM_PTYPES = 4
WL_CELLS = const("COLS_MAX") * const("LIFT")
STATE_SPACING = 64
OFFSET_MIN = -128
OFFSET_MAX = 127

# state to page bits, bit p is the bit of page type p; state 0 is erased
GRAY = (0b1111, 0b1110, 0b1100, 0b1101, 0b1001, 0b1000, 0b0000, 0b0100,
        0b0110, 0b0010, 0b1010, 0b1011, 0b0011, 0b0001, 0b0101, 0b0111)


def level_voltage(level):
    return STATE_SPACING * level - STATE_SPACING // 2


def state_mean(state):
    return -STATE_SPACING if state == 0 else STATE_SPACING * state


def _page_levels():
    levels = [[] for _ in range(NUM_PTYPES)]
    for level in range(1, NUM_STATES):
        changed = GRAY[level] ^ GRAY[level - 1]
        levels[changed.bit_length() - 1].append(level)
    return tuple(tuple(item) for item in levels)


PAGE_LEVELS = _page_levels()
LEVEL_PTYPE = {level: ptype for ptype, levels in enumerate(PAGE_LEVELS) for level in levels}
LEVEL_INDEX = {level: index for levels in PAGE_LEVELS for index, level in enumerate(levels)}

STATE_OF_BITS = np.zeros(NUM_STATES, dtype=np.int64)
for _state, _bits in enumerate(GRAY):
    STATE_OF_BITS[_bits] = _state

BITS_OF_STATE = np.array(GRAY, dtype=np.uint8)


def wordline_of(page):
    return page >> 2


def saturate(value):
    return int(min(max(value, OFFSET_MIN), OFFSET_MAX))


def sense(voltages, ptype, offsets):
    """Hard page of one page type at four signed offsets, as 0/1 uint8."""
    voltages = np.asarray(voltages)
    count = np.zeros(voltages.shape, dtype=np.uint8)
    for index, level in enumerate(PAGE_LEVELS[ptype]):
        count += (level_voltage(level) + int(offsets[index]) <= voltages)
    return (1 ^ (count & 1)).astype(np.uint8)


def strobe_offsets(offsets, strobes, step):
    """Offsets of every strobe of a read, in strobe order."""
    if strobes == 1:
        return [tuple(saturate(item) for item in offsets)]
    result = []
    for k in range(strobes):
        delta = (1 if k % 2 == 0 else -1) * (k // 2 + 1) * step
        result.append(tuple(saturate(item + delta) for item in offsets))
    return result


def sense_read(voltages, ptype, offsets, strobes=1, step=0):
    return [sense(voltages, ptype, item) for item in strobe_offsets(offsets, strobes, step)]


def valley_offsets(ptype, retention):
    """Offsets that put each read level of a page type back in the middle of its valley after
    a retention shift that moves state s down by retention x s / 15."""
    return tuple(saturate(round(-retention * (level - 0.5) / (NUM_STATES - 1)))
                 for level in PAGE_LEVELS[ptype]) + (0,) * (4 - len(PAGE_LEVELS[ptype]))


def soft_region(hard, strobe_pages):
    """3-bit region {h, d} of every bit from the stage-T page and its strobes."""
    differ = np.zeros(hard.shape, dtype=np.uint8)
    for page in strobe_pages:
        differ += (page != hard)
    return (hard.astype(np.uint8) << 2) | np.minimum(differ, 3)


def states_from_pages(pages):
    """Cell states from four page bit arrays (index = page type)."""
    bits = np.zeros(len(pages[0]), dtype=np.int64)
    for ptype in range(NUM_PTYPES):
        bits |= pages[ptype].astype(np.int64) << ptype
    return STATE_OF_BITS[bits]
