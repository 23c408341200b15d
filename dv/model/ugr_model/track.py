import dataclasses

from .pkg import const

NUM_SETS = const("HIST_SETS")
NUM_WAYS = const("HIST_WAYS")
SET_W = const("HIST_SET_W")
PTYPE_W = const("PTYPE_W")
NUM_LEVELS = const("NUM_LEVELS")
LIFT = const("LIFT")
ZERO_OFFSETS = (0,) * NUM_LEVELS
OFFSET_MIN = -(1 << (const("OFFSET_W") - 1))
OFFSET_MAX = (1 << (const("OFFSET_W") - 1)) - 1


def clamp(value, low, high):
    return max(low, min(high, value))


@dataclasses.dataclass
class Way:
    valid: bool
    key: tuple
    offsets: tuple
    rank: int


class History:
    """Read-level history: 1,024 sets of four ways with a rank per way for LRU."""

    def __init__(self, group_shift=0):
        self.group_shift = group_shift
        self.clear()

    def clear(self):
        self.sets = [[Way(False, None, ZERO_OFFSETS, w) for w in range(NUM_WAYS)]
                     for _ in range(NUM_SETS)]

    def key(self, die, block, ptype):
        return (die, ptype, block >> self.group_shift)

    def set_of(self, die, block, ptype):
        group = block >> self.group_shift
        return ((group & (NUM_SETS - 1)) ^ (((die << PTYPE_W) | ptype) << 5)) & (NUM_SETS - 1)

    def ways(self, index):
        return self.sets[index]

    def _find(self, die, block, ptype):
        key = self.key(die, block, ptype)
        ways = self.sets[self.set_of(die, block, ptype)]
        for way in ways:
            if way.valid and way.key == key:
                return ways, way
        return ways, None

    @staticmethod
    def _touch(ways, chosen):
        for way in ways:
            if way.rank < chosen.rank:
                way.rank += 1
        chosen.rank = 0

    def lookup(self, die, block, ptype):
        ways, way = self._find(die, block, ptype)
        if way is None:
            return False, ZERO_OFFSETS
        self._touch(ways, way)
        return True, way.offsets

    def update(self, die, block, ptype, offsets):
        ways, way = self._find(die, block, ptype)
        if way is None:
            invalid = [w for w in ways if not w.valid]
            way = invalid[0] if invalid else max(ways, key=lambda w: w.rank)
            way.valid = True
            way.key = self.key(die, block, ptype)
        way.offsets = tuple(int(o) for o in offsets)
        self._touch(ways, way)


@dataclasses.dataclass(frozen=True)
class Observation:
    offsets: tuple
    ones: int
    syndrome_weight: int


class Estimator:
    """Best and second-best observation of one job, and the valley estimate from them."""

    def __init__(self):
        self.best = None
        self.second = None

    def observe(self, first, offsets, ones, syndrome_weight):
        seen = Observation(tuple(int(o) for o in offsets), int(ones), int(syndrome_weight))
        if first or self.best is None:
            self.best, self.second = seen, None
        elif seen.syndrome_weight < self.best.syndrome_weight:
            self.best, self.second = seen, self.best
        elif self.second is None or seen.syndrome_weight < self.second.syndrome_weight:
            self.second = seen

    def estimate(self, cols, gain_ones, gain_syn, limit):
        if self.best is None:
            return ZERO_OFFSETS
        best = self.best.offsets
        excess = self.best.ones - (LIFT // 2) * cols
        sign = (excess > 0) - (excess < 0)
        ones_step = (abs(excess) * gain_ones) >> 8
        result = []
        for k in range(NUM_LEVELS):
            syn_step = 0
            if self.second is not None:
                syn_step = ((best[k] - self.second.offsets[k]) * gain_syn) >> 3
            ones_move = (-1 if k % 2 == 0 else 1) * sign * ones_step
            move = clamp(syn_step + ones_move, -limit, limit)
            result.append(clamp(best[k] + move, OFFSET_MIN, OFFSET_MAX))
        return tuple(result)
