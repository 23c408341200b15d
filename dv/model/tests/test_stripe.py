import numpy as np
import pytest

from ugr_model import encoder, ms, stripe
from ugr_model.bf import BfSettings
from ugr_model.case import load_matrix
from ugr_model.escalation import Epoch, MsConfig, Request, Status, run_job
from ugr_model.stripe import Role, Slots, State, StripeField, TargetOutcome
from ugr_model.verify import verify

LLR_ROW = (10, 5, 3, 1, -10, -5, -3, -1)
PRIOR = (3, 5, 7, 9)
REQUEST = Request(tag=9, die=2, plane=0, block=40, page=4 * 7 + 2, ptype=2, bucket=0)


@pytest.fixture(scope="module")
def matrix():
    return load_matrix("code_r16.txt")


def bitwise_crc32c(data):
    value = 0xFFFFFFFF
    for byte in data:
        value ^= byte
        for _ in range(8):
            value = (value >> 1) ^ (0x82F63B78 if value & 1 else 0)
    return value ^ 0xFFFFFFFF


def epoch(matrix, prior=PRIOR, iter_limit=10):
    llr = tuple(tuple(LLR_ROW for _ in range(8)) for _ in range(4))
    priors = tuple(prior if p == 2 else (0,) * 4 for p in range(4))
    return Epoch(number=1, code=matrix, bf=BfSettings(), llr=llr, soft=((3, 8),) * 4,
                 ms=MsConfig(iter_limit=iter_limit), prior=priors)


def noisy(word, ber, rng):
    return word ^ (rng.random(word.shape) < ber).astype(np.uint8)


class Reader:
    """The same hard page at every offset, and strobes that mostly mark its errors."""

    def __init__(self, hard, strobes):
        self.hard, self.strobes = hard, strobes

    def __call__(self, offsets, strobes=1, step=0):
        return self.hard if strobes == 1 else self.strobes


def soft_read(codeword, ber, rng):
    hard = noisy(codeword, ber, rng)
    wrong = hard != codeword
    strobes = [hard ^ (rng.random(hard.shape) < np.where(wrong, 0.5, 0.01)).astype(np.uint8)
               for _ in range(6)]
    return hard, strobes


def channel_by_hand(hard, strobes):
    differ = sum((page != hard).astype(np.int64) for page in strobes)
    return np.array(LLR_ROW)[hard.astype(np.int64) * 4 + np.minimum(differ, 3)]


def test_k_is_the_crc_of_a_zero_payload():
    assert stripe.K == bitwise_crc32c(bytes(4124))
    assert stripe.K == 0xC382593F


@pytest.mark.parametrize("count", [1, 2, 3, 4, 7, 8, 30, 31])
def test_parity_crc_rule_on_random_stripes(matrix, count):
    rng = np.random.default_rng(100 + count)
    infos = [encoder.random_info(rng) for _ in range(count)]
    parity = bytes(np.bitwise_xor.reduce([np.frombuffer(i, dtype=np.uint8) for i in infos]))
    assert stripe.crc_field_ok(parity, stripe.crc_correction(count))
    assert not stripe.crc_field_ok(parity, stripe.crc_correction(count + 1))
    assert stripe.parity_crc(parity[:4124], count).to_bytes(4, "little") == parity[4124:]

    # the XOR of the codewords is the codeword of the XOR, and passes the verifier's rule
    word = np.bitwise_xor.reduce([encoder.encode(matrix, info) for info in infos])
    assert (word == encoder.encode(matrix, parity)).all()
    assert verify(matrix, word, stripe.crc_correction(count)).ok
    assert verify(matrix, word).ok == (count % 2 == 1)


@pytest.mark.parametrize("count", [1, 2, 5, 6, 31])
def test_rebuild_from_any_members_in_any_order(matrix, count):
    rng = np.random.default_rng(count)
    data = [encoder.encode(matrix, encoder.random_info(rng)) for _ in range(count)]
    parity = np.bitwise_xor.reduce(data)
    target = int(rng.integers(count))
    members = [word for k, word in enumerate(data) if k != target] + [parity]
    order = rng.permutation(count)
    slots = Slots()
    assert slots.open(0, count) == 1
    bindings = [slots.accept(StripeField(Role.MEMBER, 0, 1)) for _ in range(count)]
    goal = slots.accept(StripeField(Role.TARGET, 0, 1))
    for k in order:
        assert slots.drain(bindings[k], int(k), matrix.cols, members[k])
        assert slots.target_leaves(goal) == TargetOutcome.WAIT
        slots.verdict(bindings[k], True)
    assert slots.target_leaves(goal) == TargetOutcome.REBUILD
    assert (slots.slots[0].accumulator == data[target]).all()
    verdict = verify(matrix, slots.slots[0].accumulator)
    assert verdict.ok and verdict.info == encoder.columns_to_bytes(data[target][:129])


def test_assisted_llrs_saturate():
    channel = np.array([15, 15, -16, -16, 0, 0, 7, -7, 12, -13])
    accumulator = np.array([0, 1, 0, 1, 0, 1, 0, 1, 0, 1])
    assert stripe.assisted_llrs(channel, accumulator, 15).tolist() == [
        15, 0, -1, -16, 15, -15, 15, -16, 15, -16]
    assert stripe.assisted_llrs(channel, accumulator, 3).tolist() == [
        15, 12, -13, -16, 3, -3, 10, -10, 15, -16]
    assert stripe.assisted_llrs(channel, accumulator, 0).tolist() == channel.tolist()
    assert [stripe.prior_of(PRIOR, m) for m in range(1, 8)] == [3, 5, 7, 9, 9, 9, 9]


def test_member_final_decode_is_the_decoder_output_at_the_limit(matrix):
    rng = np.random.default_rng(11)
    codeword = encoder.encode(matrix, encoder.random_info(rng))
    hard, strobes = soft_read(codeword, 0.06, rng)
    done = run_job(REQUEST, epoch(matrix, iter_limit=7), Reader(hard, strobes), 256)
    expected = ms.decode(matrix, channel_by_hand(hard, strobes), ms.MsSettings(iter_limit=7), hard)
    assert not expected.converged and done.status == Status.UNCORRECTABLE
    assert not done.final_converged and done.iterations == 7
    assert (done.final_word == expected.word).all()
    assert (done.final_word != codeword).any() and done.parity_assist == 0


@pytest.mark.parametrize("failed", [1, 2, 5])
def test_assisted_stage_s_by_hand(matrix, failed):
    rng = np.random.default_rng(20 + failed)
    codeword = encoder.encode(matrix, encoder.random_info(rng))
    hard, strobes = soft_read(codeword, 0.06, rng)
    accumulator = noisy(codeword, 0.01, rng)
    done = run_job(REQUEST, epoch(matrix), Reader(hard, strobes), 256,
                   assist=(accumulator, failed))
    magnitude = PRIOR[min(failed, 4) - 1]
    channel = np.clip(channel_by_hand(hard, strobes) + np.where(accumulator == 0, magnitude,
                                                                -magnitude), -16, 15)
    expected = ms.decode(matrix, channel, ms.MsSettings(), hard)
    plain = run_job(REQUEST, epoch(matrix), Reader(hard, strobes), 256)
    assert done.parity_assist == 1 and plain.parity_assist == 0
    assert [stage for stage, _, _ in done.stages] == ["H", "T", "S"]
    assert (done.iterations, done.corrected_bits) == (expected.iterations, expected.corrected_bits)
    assert (done.final_word == expected.word).all()
    assert done.status == (Status.SOFT if expected.converged else Status.UNCORRECTABLE)
    # the plain decode of this page fails, and the prior corrects it
    assert plain.status == Status.UNCORRECTABLE and done.status == Status.SOFT
    assert done.info == encoder.columns_to_bytes(codeword[:129])


def test_assist_with_zero_prior_is_the_plain_decode(matrix):
    rng = np.random.default_rng(31)
    codeword = encoder.encode(matrix, encoder.random_info(rng))
    hard, strobes = soft_read(codeword, 0.03, rng)
    done = run_job(REQUEST, epoch(matrix, prior=(0, 0, 0, 0)), Reader(hard, strobes), 256,
                   assist=(1 - codeword, 2))
    plain = run_job(REQUEST, epoch(matrix), Reader(hard, strobes), 256)
    assert (done.final_word == plain.final_word).all()
    assert (done.status, done.iterations) == (plain.status, plain.iterations)
    assert done.parity_assist == 1


def test_parity_member_crc_checked_with_k_only_when_even(matrix):
    rng = np.random.default_rng(41)
    infos = [encoder.random_info(rng) for _ in range(2)]
    word = encoder.encode(matrix, infos[0]) ^ encoder.encode(matrix, infos[1])
    reader = Reader(word, None)
    even = run_job(REQUEST, epoch(matrix), reader, 256, crc_correction=stripe.crc_correction(2))
    plain = run_job(REQUEST, epoch(matrix), reader, 256)
    assert even.status == Status.CLEAN and even.final_converged
    assert plain.status == Status.UNCORRECTABLE and plain.final_converged
    assert (plain.final_word == word).all() and plain.info is None


def open_slot(slots, slot=0, count=3):
    generation = slots.open(slot, count)
    return generation, (lambda role=Role.MEMBER, gen=None: slots.accept(
        StripeField(role, slot, generation if gen is None else gen)))


def test_open_generation_and_refusals():
    slots = Slots()
    assert slots.open(1, 0) is None and slots.open(1, 32) is None
    assert slots.open(1, 31) == 1
    assert slots.open(1, 2) is None
    member = slots.accept(StripeField(Role.MEMBER, 1, 1))
    slots.close(1)
    assert slots.slots[1].state == State.FREE
    assert slots.open(1, 2) is None
    slots.end(member, aborted=True)
    assert slots.open(1, 2) == 2
    for generation in range(3, 16):
        slots.close(1)
        assert slots.open(1, 1) == generation
    slots.close(1)
    assert slots.open(1, 1) == 0
    status = slots.status(1)
    assert status & 3 == State.OPEN and (status >> 4) & 15 == 0 and (status >> 8) & 31 == 1


def test_binding_and_stale_requests():
    slots = Slots()
    free = slots.accept(StripeField(Role.MEMBER, 2, 0))
    assert not free.bound
    before = slots.accept(StripeField(Role.MEMBER, 2, 1))
    generation, accept = open_slot(slots, 2)
    assert generation == 1 and not before.bound
    stale = accept(gen=5)
    bound = accept()
    assert not stale.bound and bound.bound and slots.slots[2].live == 1
    word = np.ones((145, 256), dtype=np.uint8)
    assert not slots.drain(stale, 0, 145, word)
    assert stale.stripe_error and slots.slots[2].reserved == 0
    slots.end(stale)
    assert slots.slots[2].live == 1


def test_member_table():
    slots = Slots()
    _, accept = open_slot(slots, 0, count=3)
    word = np.zeros((145, 256), dtype=np.uint8)
    first, repeat, other, extra, late = (accept() for _ in range(5))
    assert slots.drain(first, 9, 145, word + 1)
    assert (slots.slots[0].accumulator == 1).all()
    # die already in the mask
    assert not slots.drain(repeat, 9, 145, word) and repeat.stripe_error
    assert slots.drain(other, 10, 145, word + 1) and not other.stripe_error
    assert (slots.slots[0].accumulator == 0).all()
    assert slots.drain(extra, 11, 145, word)
    # N already reserved
    assert not slots.drain(late, 12, 145, word) and late.stripe_error
    assert slots.slots[0].state == State.OPEN
    for binding, success in ((first, True), (other, False), (extra, True)):
        slots.verdict(binding, success)
    slot = slots.slots[0]
    assert (slot.state, slot.accumulated, slot.failed, slot.mask) == (
        State.READY, 3, 1, 0b1110 << 8)
    # a member after the slot is ready
    again = accept()
    assert not slots.drain(again, 13, 145, word) and again.stripe_error
    status = slots.status(0)
    assert (status >> 13) & 31 == 3 and (status >> 18) & 31 == 1 and (status >> 23) & 127 == 6


def test_cols_mismatch_and_erased_member_break_the_slot():
    slots = Slots()
    _, accept = open_slot(slots, 3, count=4)
    word = np.zeros((145, 256), dtype=np.uint8)
    first, wide = accept(), accept()
    assert slots.drain(first, 0, 145, word)
    assert not slots.drain(wide, 1, 149, np.zeros((149, 256), dtype=np.uint8))
    assert wide.stripe_error and slots.slots[3].state == State.BROKEN

    slots = Slots()
    _, accept = open_slot(slots, 3, count=4)
    erased, stale, aborted = accept(), accept(gen=7), accept()
    slots.end(aborted, aborted=True)
    assert not aborted.stripe_error and slots.slots[3].state == State.OPEN
    slots.end(stale, break_slot=True)
    assert stale.stripe_error and slots.slots[3].state == State.OPEN
    slots.end(erased, break_slot=True)
    assert erased.stripe_error and slots.slots[3].state == State.BROKEN
    assert slots.slots[3].live == 0


def test_target_rules():
    slots = Slots()
    refused = slots.accept(StripeField(Role.TARGET, 1, 1))
    assert refused.refused and refused.stripe_error
    assert slots.target_leaves(refused) == TargetOutcome.REFUSED
    _, accept = open_slot(slots, 1, count=1)
    target = accept(Role.TARGET)
    second = accept(Role.TARGET)
    stale = accept(Role.TARGET, gen=9)
    assert target.bound and not target.refused
    assert second.refused and stale.refused and not second.bound
    assert slots.slots[1].live == 1 and slots.slots[1].target is target
    assert slots.target_leaves(target) == TargetOutcome.WAIT

    # closed while it waits
    slots.close(1)
    assert slots.target_leaves(target) == TargetOutcome.REFUSED and target.stripe_error
    slots.target_done(target)
    assert slots.slots[1].live == 0 and slots.open(1, 1) == 2


def test_target_outcomes_and_freeing():
    word = np.zeros((145, 256), dtype=np.uint8)
    for failed, outcome in ((0, TargetOutcome.REBUILD), (1, TargetOutcome.ASSIST)):
        slots = Slots()
        _, accept = open_slot(slots, 0, count=2)
        target, a, b = accept(Role.TARGET), accept(), accept(Role.PARITY)
        for k, binding in enumerate((a, b)):
            slots.drain(binding, k, 145, word)
            slots.verdict(binding, k >= failed)
            slots.end(binding)
        assert slots.target_leaves(target) == outcome
        assert slots.slots[0].failed == failed
        assert slots.admitted(target, 145) and not target.stripe_error
        assert slots.open(0, 2) is None
        slots.target_done(target)
        assert slots.slots[0].state == State.FREE and slots.slots[0].live == 0
        assert slots.status(0) & 4
        assert slots.open(0, 2) == 2 and not slots.status(0) & 4

    slots = Slots()
    _, accept = open_slot(slots, 0, count=1)
    target, member = accept(Role.TARGET), accept()
    slots.drain(member, 0, 149, np.zeros((149, 256), dtype=np.uint8))
    slots.verdict(member, True)
    assert slots.target_leaves(target) == TargetOutcome.REBUILD
    assert not slots.admitted(target, 145) and target.stripe_error


def test_broken_slot_refuses_its_target():
    slots = Slots()
    _, accept = open_slot(slots, 2, count=2)
    target, member = accept(Role.TARGET), accept()
    slots.end(member, break_slot=True)
    assert slots.target_leaves(target) == TargetOutcome.REFUSED and target.stripe_error
    slots.target_done(target)
    assert slots.slots[2].state == State.FREE
