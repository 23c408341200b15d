from ugr_model.escalation import Completion, Status
from ugr_model.stats import COUNTER_MAX, DieStats


def completion(die, status, corrected=0, iterations=0):
    return Completion(tag=1, status=status, corrected_bits=corrected, iterations=iterations,
                      die=die)


def test_counters_per_die():
    stats = DieStats()
    stats.add(completion(2, Status.CLEAN))
    stats.add(completion(2, Status.HARD, 40, 3))
    stats.add(completion(2, Status.RETRY, 12, 4))
    stats.add(completion(2, Status.SOFT, 300, 10))
    stats.add(completion(2, Status.UNCORRECTABLE, 900, 16))
    stats.add(completion(2, Status.ERASED, 0, 0))
    stats.add(completion(2, Status.ABORTED, 0, 0))
    stats.add(completion(5, Status.HARD, 7, 8))
    assert stats.counters(2) == [7, 1252, 900, 33, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0]
    assert stats.counters(5) == [1, 7, 7, 8, 0, 0, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0, 0]
    assert stats.counters(0) == [0] * 17


def test_parity_counts_only_its_status():
    stats = DieStats()
    stats.add(completion(6, Status.PARITY, 0, 0))
    stats.add(completion(6, Status.PARITY, 0, 0))
    assert stats.counters(6) == [2] + [0] * 15 + [2]


def test_histogram_edges():
    stats = DieStats()
    for iterations in (0, 1, 3, 4, 7, 8, 15, 16, 63):
        stats.add(completion(1, Status.HARD, 0, iterations))
    assert stats.counters(1)[4:9] == [1, 2, 2, 2, 2]


def test_saturation_and_clear():
    stats = DieStats()
    stats.values[3][1] = COUNTER_MAX - 5
    stats.add(completion(3, Status.SOFT, 10, 2))
    assert stats.counters(3)[1] == COUNTER_MAX and stats.counters(3)[2] == 10
    stats.clear(3)
    assert stats.counters(3) == [0] * 17
