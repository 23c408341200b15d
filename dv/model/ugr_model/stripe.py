import dataclasses
import enum

import numpy as np

from .crc import crc32c
from .encoder import CRC_BYTES, CRC_OFFSET
from .llr import LLR_MAX, LLR_MIN
from .pkg import const

STRIPES = const("STRIPES")
GENERATIONS = 1 << const("STRIPE_GEN_W")
MEMBERS_MAX = const("STRIPE_MEMBERS_MAX")
NUM_DIES = const("NUM_DIES")
PRIORS = const("PRIORS")
PRIOR_MAX = (1 << const("PRIOR_W")) - 1

# CRC-32C of the zero payload, the constant term of the affine CRC
K = crc32c(bytes(CRC_OFFSET))


class Role(enum.IntEnum):
    NONE = const("ROLE_NONE")
    MEMBER = const("ROLE_MEMBER")
    PARITY = const("ROLE_PARITY")
    TARGET = const("ROLE_TARGET")


class State(enum.IntEnum):
    FREE = const("STRIPE_FREE")
    OPEN = const("STRIPE_OPEN")
    READY = const("STRIPE_READY")
    BROKEN = const("STRIPE_BROKEN")


@dataclasses.dataclass(frozen=True)
class StripeField:
    role: Role = Role.NONE
    slot: int = 0
    generation: int = 0

    def value(self):
        return ((int(self.role) << (const("STRIPE_W") + const("STRIPE_GEN_W")))
                | (self.slot << const("STRIPE_GEN_W")) | self.generation)


NO_STRIPE = StripeField()


def crc_correction(count):
    """What the stored CRC of a bound parity page is compared with, XORed onto its own CRC."""
    return 0 if count % 2 else K


def parity_crc(payload, count):
    """CRC field of the parity page of count data pages with the given parity payload."""
    return crc32c(payload) ^ crc_correction(count)


def crc_field_ok(info, correction=0):
    info = bytes(info)
    stored = int.from_bytes(info[CRC_OFFSET:CRC_OFFSET + CRC_BYTES], "little")
    return crc32c(info[:CRC_OFFSET]) ^ correction == stored


def prior_of(prior_row, failed):
    """A[min(m, 4)] of one LLR_PRIOR row, A[1] first."""
    return int(prior_row[min(failed, PRIORS) - 1])


def assisted_llrs(channel, accumulator, magnitude):
    """+A where the accumulator bit is 0, -A where it is 1, saturated to the LLR range."""
    channel = np.asarray(channel, dtype=np.int64)
    bias = np.where(np.asarray(accumulator) == 0, magnitude, -magnitude)
    return np.clip(channel + bias, LLR_MIN, LLR_MAX)


@dataclasses.dataclass
class Binding:
    """A job with a role, as its slot saw it at acceptance."""
    role: Role
    slot: int
    bound: bool
    refused: bool = False
    accepted: bool = False
    stripe_error: bool = False


@dataclasses.dataclass
class Slot:
    state: State = State.FREE
    generation: int = 0
    expected: int = 0
    reserved: int = 0
    accumulated: int = 0
    failed: int = 0
    mask: int = 0
    cols: int = None
    live: int = 0
    target: Binding = None
    accumulator: np.ndarray = None

    def status(self):
        """STRIPE_STATUS of the slot."""
        fields = ((int(self.state), "STATE"), (int(self.target is not None), "TARGET"),
                  (self.generation, "GENERATION"), (self.expected, "EXPECTED"),
                  (self.accumulated, "ACCUMULATED"), (self.failed, "FAILED"),
                  (self.live, "LIVE"))
        return sum(value << const(f"UGR_STRIPE_STATUS_{name}_LSB") for value, name in fields)


class TargetOutcome(enum.Enum):
    WAIT = "wait"
    REFUSED = "refused"
    REBUILD = "rebuild"
    ASSIST = "assist"


class Slots:
    """The four stripe slots, driven one event at a time in the order the block takes them."""

    def __init__(self):
        self.slots = [Slot() for _ in range(STRIPES)]

    def open(self, slot, count):
        """STRIPE_OPEN write; the new generation, or None when it is refused."""
        item = self.slots[slot]
        if item.state != State.FREE or item.live or not 1 <= count <= MEMBERS_MAX:
            return None
        generation = (item.generation + 1) % GENERATIONS
        self.slots[slot] = Slot(state=State.OPEN, generation=generation, expected=count)
        return generation

    def close(self, slot):
        self.slots[slot].state = State.FREE

    def accept(self, stripe):
        """Binding of a request at acceptance; a target is bound only when it is recorded."""
        item = self.slots[stripe.slot]
        bound = item.state != State.FREE and stripe.generation == item.generation
        binding = Binding(role=stripe.role, slot=stripe.slot, bound=bound)
        if stripe.role == Role.TARGET:
            if bound and item.target is None:
                item.target = binding
            else:
                binding.bound = False
                binding.refused = True
                binding.stripe_error = True
        if binding.bound:
            item.live += 1
        return binding

    def drain(self, binding, die, cols, word):
        """First pair of a member's final decode: accept, break or reject it.

        die is channel x 8 + die. Returns True when the member is accumulated.
        """
        item = self.slots[binding.slot]
        if (not binding.bound or item.state != State.OPEN or item.reserved >= item.expected
                or item.mask >> die & 1):
            binding.stripe_error = True
            return False
        if item.cols is not None and cols != item.cols:
            item.state = State.BROKEN
            binding.stripe_error = True
            return False
        word = np.asarray(word, dtype=np.uint8)
        if item.cols is None:
            item.cols = cols
            item.accumulator = word.copy()
        else:
            item.accumulator = item.accumulator ^ word
        item.reserved += 1
        item.mask |= 1 << die
        binding.accepted = True
        return True

    def verdict(self, binding, success):
        """Verdict of an accumulated member; the slot is ready once N members are counted."""
        if not binding.accepted:
            return
        item = self.slots[binding.slot]
        item.accumulated += 1
        item.failed += 0 if success else 1
        if item.state == State.OPEN and item.accumulated == item.expected:
            item.state = State.READY

    def end(self, binding, break_slot=False, aborted=False):
        """Completion command of a member: break_slot for ERASED or no final decode."""
        item = self.slots[binding.slot]
        if break_slot and not aborted:
            binding.stripe_error = True
            if binding.bound and item.state == State.OPEN:
                item.state = State.BROKEN
        if binding.bound:
            item.live -= 1

    def target_leaves(self, binding):
        """Outcome of a recorded target whose slot is ready, broken or free, or WAIT."""
        if binding.refused:
            return TargetOutcome.REFUSED
        item = self.slots[binding.slot]
        if item.state == State.OPEN:
            return TargetOutcome.WAIT
        if item.state != State.READY:
            binding.stripe_error = True
            return TargetOutcome.REFUSED
        return TargetOutcome.ASSIST if item.failed else TargetOutcome.REBUILD

    def admitted(self, binding, cols):
        """An admitted target with another C than the slot's is refused without a read."""
        if cols != self.slots[binding.slot].cols:
            binding.stripe_error = True
            return False
        return True

    def target_done(self, binding):
        """Completion of the target, whatever its status: the slot is freed."""
        item = self.slots[binding.slot]
        if binding.bound:
            item.live -= 1
            item.state = State.FREE

    def status(self, slot):
        return self.slots[slot].status()
