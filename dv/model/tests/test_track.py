import pytest

from ugr_model.track import Estimator, History

OFFS = [(k, -k, 2 * k, 0) for k in range(1, 9)]


def keys_in_set(history, target, count):
    """count distinct (die, block, ptype) keys whose set is target, from different dies."""
    keys = []
    for die in range(8):
        for ptype in range(4):
            block = target ^ (((die << 2) | ptype) << 5)
            keys.append((die, block << history.group_shift, ptype))
            if len(keys) == count:
                return keys
    raise AssertionError("not enough keys")


def test_set_index():
    history = History(group_shift=0)
    assert history.set_of(0, 0x155, 0) == 0x155
    assert history.set_of(5, 0x3FF, 2) == 0x3FF ^ (((5 << 2) | 2) << 5)
    # only group bits 9 to 0 take part in the set
    assert history.set_of(1, 0xC12, 3) == history.set_of(1, 0x012, 3)
    grouped = History(group_shift=3)
    assert grouped.set_of(2, 0x108, 1) == grouped.set_of(2, 0x10F, 1) == 0x21 ^ (9 << 5)


def test_miss_hit_and_group():
    history = History(group_shift=2)
    assert history.lookup(3, 0x40, 1) == (False, (0, 0, 0, 0))
    history.update(3, 0x40, 1, OFFS[0])
    assert history.lookup(3, 0x43, 1) == (True, OFFS[0])
    assert history.lookup(3, 0x44, 1)[0] is False
    assert history.lookup(3, 0x40, 2)[0] is False
    assert history.lookup(2, 0x40, 1)[0] is False
    # blocks that differ above bit 9 of the group share the set but not the key
    assert history.lookup(3, 0x40 + (0x400 << 2), 1)[0] is False
    history.update(3, 0x41, 1, OFFS[1])
    assert history.lookup(3, 0x40, 1) == (True, OFFS[1])


def test_victim_is_lowest_invalid_then_lru():
    history = History()
    keys = keys_in_set(history, 0x2A, 6)
    index = history.set_of(*keys[0])
    for key, offsets in zip(keys[:4], OFFS):
        history.update(*key, offsets)
    ways = history.ways(index)
    assert [w.key for w in ways] == [history.key(*k) for k in keys[:4]]
    assert [w.rank for w in ways] == [3, 2, 1, 0]

    # a hit makes way 0 most recent, so way 1 is the victim
    assert history.lookup(*keys[0]) == (True, OFFS[0])
    assert [w.rank for w in ways] == [0, 3, 2, 1]
    history.update(*keys[4], OFFS[4])
    assert ways[1].key == history.key(*keys[4])
    assert history.lookup(*keys[1])[0] is False
    assert [w.rank for w in ways] == [1, 0, 3, 2]

    # a miss changes no rank, an update of a held key overwrites in place
    history.lookup(*keys[5])
    assert [w.rank for w in ways] == [1, 0, 3, 2]
    history.update(*keys[3], OFFS[5])
    assert ways[3].offsets == OFFS[5] and [w.rank for w in ways] == [2, 1, 3, 0]
    history.update(*keys[5], OFFS[6])
    assert ways[2].key == history.key(*keys[5])


def test_clear():
    history = History()
    keys = keys_in_set(history, 7, 4)
    for key, offsets in zip(keys, OFFS):
        history.update(*key, offsets)
    history.clear()
    assert [(w.valid, w.rank) for w in history.ways(7)] == [(False, w) for w in range(4)]
    assert history.lookup(*keys[0])[0] is False
    history.update(*keys[2], OFFS[2])
    assert history.ways(7)[0].key == history.key(*keys[2])


def test_estimator_without_observation():
    assert Estimator().estimate(145, 4, 8, 32) == (0, 0, 0, 0)


def test_estimator_best_and_second():
    est = Estimator()
    est.observe(True, (0, 0, 0, 0), 18560, 900)
    est.observe(False, (-8, -8, -8, -8), 18560, 500)
    est.observe(False, (-16, -16, -16, -16), 18560, 700)
    assert est.best.offsets == (-8,) * 4 and est.second.offsets == (-16,) * 4
    # ties keep the earlier observation
    est.observe(False, (4, 4, 4, 4), 18560, 700)
    assert est.second.offsets == (-16,) * 4
    est.observe(False, (-12, -12, -12, -12), 18560, 500)
    assert est.best.offsets == (-8,) * 4 and est.second.offsets == (-12,) * 4
    # the balance of ones is exact (128 x 145 = 18,560), so only the syndrome term moves
    assert est.estimate(145, 15, 8, 127) == (-4, -4, -4, -4)
    assert est.estimate(145, 0, 12, 127) == (-2, -2, -2, -2)
    # a first observation starts again
    est.observe(True, (1, 2, 3, 4), 18560, 999)
    assert est.second is None and est.estimate(145, 15, 15, 100) == (1, 2, 3, 4)


def test_estimator_ones_term_and_limits():
    est = Estimator()
    est.observe(True, (10, 10, -10, 120), 18560 + 1000, 50)
    # |e| x Go >> 8 = 1000 x 5 >> 8 = 19; even levels move down, odd levels up
    assert est.estimate(145, 5, 0, 100) == (-9, 29, -29, 127)
    assert est.estimate(145, 5, 0, 7) == (3, 17, -17, 127)
    est.observe(True, (-120, 0, 0, 0), 18560 - 1000, 50)
    assert est.estimate(145, 5, 0, 100) == (-101, -19, 19, -19)
    est.observe(True, (-120, 0, 0, 0), 18560 + 1000, 50)
    assert est.estimate(145, 5, 0, 100)[0] == -128


def test_estimator_syndrome_term_floors():
    est = Estimator()
    est.observe(True, (0, 0, 0, 0), 149 * 128, 300)
    est.observe(False, (3, -3, 5, 0), 149 * 128, 100)
    # (B - S2) x Gs >>> 3 with B - S2 = (3, -3, 5, 0) and Gs = 3 gives (1, -2, 1, 0)
    assert est.estimate(149, 9, 3, 50) == (4, -5, 6, 0)


@pytest.mark.parametrize("shift", [0, 4])
def test_every_set_reached(shift):
    history = History(group_shift=shift)
    seen = {history.set_of(die, block << shift, ptype)
            for die in range(8) for ptype in range(4) for block in range(0, 1024, 31)}
    assert len(seen) > 900
