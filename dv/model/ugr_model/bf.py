import collections
import dataclasses

import numpy as np

from .code import LIFT
from .pkg import const

FLIP_DELAY = const("BF_FLIP_DELAY")
NUM_THRESHOLDS = const("BF_THRESHOLDS")


@dataclasses.dataclass(frozen=True)
class BfSettings:
    thresholds: tuple = (5, 4, 3, 3, 3, 3, 3, 3)
    weight: int = 1
    iter_limit: int = 10

    def errors(self):
        """Reasons a commit refuses these settings."""
        errors = []
        if len(self.thresholds) != NUM_THRESHOLDS or any(
                not 0 <= t < 1 << const("BF_THRESH_W") for t in self.thresholds):
            errors.append("thresholds")
        if not 0 <= self.weight < 1 << const("BF_WEIGHT_W"):
            errors.append("weight")
        if not 0 <= self.iter_limit < 1 << const("BF_ITER_W"):
            errors.append("iteration limit")
        if any(t <= self.weight for t in self.thresholds):
            errors.append("threshold not above weight")
        return errors


@dataclasses.dataclass
class BfResult:
    converged: np.ndarray
    clean: np.ndarray
    erased: np.ndarray
    aborted: np.ndarray
    iterations: np.ndarray
    corrected_bits: np.ndarray
    syndrome_weight: np.ndarray
    ones: np.ndarray
    word: np.ndarray

    def item(self, index=0):
        """Result of one codeword of the batch as plain values."""
        fields = {field.name: getattr(self, field.name)[index]
                  for field in dataclasses.fields(self)}
        return BfOutcome(**{name: (value if name == "word" else int(value))
                            for name, value in fields.items()})


@dataclasses.dataclass
class BfOutcome:
    converged: int
    clean: int
    erased: int
    aborted: int
    iterations: int
    corrected_bits: int
    syndrome_weight: int
    ones: int
    word: np.ndarray


def decode(matrix, hard, settings, erase_check=False, erased_threshold=0, abort_pass=None):
    """Bit-flipping decode of a batch of hard pages hard[B, C, Z].

    abort_pass[b], when given, is the pass before which the abort bit of codeword b is seen
    (0 for none).
    """
    y = np.asarray(hard, dtype=np.uint8)
    if y.ndim == 2:
        y = y[None]
    batch = y.shape[0]
    cols = matrix.cols
    pass_slots = (cols + 1) // 2

    # load
    x = y.copy()
    syn = matrix.syndrome(y)
    ones = y.sum(axis=(1, 2)).astype(np.int64)
    zeros = cols * LIFT - ones
    syndrome_weight = syn.sum(axis=(1, 2)).astype(np.int64)
    erased = np.full(batch, bool(erase_check)) & (zeros <= erased_threshold)
    clean = ~erased & (syndrome_weight == 0)
    converged = clean.copy()
    aborted = np.zeros(batch, dtype=bool)
    iterations = np.zeros(batch, dtype=np.int64)
    abort_pass = np.zeros(batch, dtype=np.int64) if abort_pass is None else np.asarray(abort_pass)
    active = ~erased & ~clean

    waiting = collections.deque()
    t = 0
    while active.any():
        # stop on a zero syndrome with no flip still on its way
        in_flight = np.zeros(batch, dtype=bool)
        for _, _, moved in waiting:
            in_flight |= moved
        done = active & ~syn.any(axis=(1, 2)) & ~in_flight
        converged |= done
        iterations[done] = -(-t // pass_slots)
        active &= ~done

        # iteration limit
        if t == settings.iter_limit * pass_slots:
            while waiting:
                _apply(matrix, syn, *waiting.popleft())
            converged |= active & ~syn.any(axis=(1, 2))
            iterations[active] = settings.iter_limit
            break

        # abort at a pass boundary
        if t % pass_slots == 0:
            stop = active & (abort_pass == t // pass_slots + 1)
            aborted |= stop
            active &= ~stop
        if not active.any():
            break

        # decide both columns of the slot on the same syndrome
        threshold = settings.thresholds[min(t // pass_slots, NUM_THRESHOLDS - 1)]
        pair = [c for c in (2 * (t % pass_slots), 2 * (t % pass_slots) + 1) if c < cols]
        flips = np.zeros((batch, len(pair), LIFT), dtype=np.uint8)
        for i, c in enumerate(pair):
            energy = matrix.unsatisfied(syn, c) + settings.weight * (x[:, c] != y[:, c])
            flips[:, i] = (energy >= threshold) & active[:, None]
            x[:, c] ^= flips[:, i]

        # flips of slot t reach the syndrome of slot t + D
        waiting.append((pair, flips, flips.any(axis=(1, 2))))
        if len(waiting) == FLIP_DELAY:
            _apply(matrix, syn, *waiting.popleft())
        t += 1

    corrected = (x != y).sum(axis=(1, 2)).astype(np.int64)
    return BfResult(converged=converged & ~aborted, clean=clean, erased=erased, aborted=aborted,
                    iterations=iterations, corrected_bits=corrected,
                    syndrome_weight=syndrome_weight, ones=ones, word=x)


def _apply(matrix, syn, pair, flips, moved):
    if moved.any():
        for i, c in enumerate(pair):
            matrix.flip(syn, c, flips[:, i])
