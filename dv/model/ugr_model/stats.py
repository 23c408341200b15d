from .pkg import const

NUM_DIES = const("NUM_DIES")
NUM_COUNTERS = const("STAT_COUNTERS")
COUNTER_MAX = (1 << const("STAT_W")) - 1

CODEWORDS = 0
CORR_SUM = 1
CORR_MAX = 2
ITER_SUM = 3
ITER_HIST = 4
STATUS_BASE = 9
ITER_BUCKET_LOW = (0, 1, 4, 8, 16)
DECODED = (const("CPL_CLEAN"), const("CPL_HARD"), const("CPL_RETRY"), const("CPL_SOFT"),
           const("CPL_UNCORRECTABLE"))


def iteration_bucket(iterations):
    return max(b for b, low in enumerate(ITER_BUCKET_LOW) if iterations >= low)


class DieStats:
    """The saturating counters of every die, as ugr_verify keeps them."""

    def __init__(self):
        self.values = [[0] * NUM_COUNTERS for _ in range(NUM_DIES)]

    def clear(self, die):
        self.values[die] = [0] * NUM_COUNTERS

    def _add(self, die, counter, amount):
        self.values[die][counter] = min(COUNTER_MAX, self.values[die][counter] + amount)

    def add(self, completion):
        die = completion.die
        status = int(completion.status)
        self._add(die, CODEWORDS, 1)
        self._add(die, STATUS_BASE + status, 1)
        if status not in DECODED:
            return
        self._add(die, CORR_SUM, completion.corrected_bits)
        self.values[die][CORR_MAX] = max(self.values[die][CORR_MAX], completion.corrected_bits)
        self._add(die, ITER_SUM, completion.iterations)
        self._add(die, ITER_HIST + iteration_bucket(completion.iterations), 1)

    def counters(self, die):
        return list(self.values[die])
