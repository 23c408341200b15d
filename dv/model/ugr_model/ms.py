import dataclasses

import numpy as np

from .code import LIFT
from .pkg import const

LLR_MIN = -(1 << (const("LLR_W") - 1))
LLR_MAX = (1 << (const("LLR_W") - 1)) - 1
POST_MAX = (1 << (const("MS_POST_W") - 1)) - 1
CHANNEL_MAX = LLR_MAX

# Compared magnitudes stop at 7, so five messages of at most 6 fit in a posterior of 31. The cap
# of 15 is kept only to measure the error floor it caused.
MAG_MAX = (1 << const("MS_MAG_W")) - 1
WIDE_MAG_MAX = 15


@dataclasses.dataclass(frozen=True)
class MsSettings:
    offset: int = const("MS_OFFSET_DEFAULT")
    iter_limit: int = const("MS_ITER_LIMIT_DEFAULT")
    fixed: bool = False

    def errors(self):
        """Values that the CODE_MS fields cannot hold."""
        errors = []
        if not 0 <= self.offset < 1 << const("MS_OFFSET_W"):
            errors.append("offset")
        if not 0 <= self.iter_limit < 1 << const("MS_ITER_W"):
            errors.append("iteration limit")
        return errors


@dataclasses.dataclass
class MsResult:
    converged: bool
    iterations: int
    corrected_bits: int
    aborted: bool
    word: np.ndarray
    posterior: np.ndarray = None


def _layer_index(matrix):
    """Flat bit index n = c x Z + (i + s) mod Z of every circulant and check lane, per row."""
    cached = getattr(matrix, "_ms_layer_index", None)
    if cached is None:
        lanes = np.arange(LIFT)
        cached = []
        for r in range(matrix.rows):
            cols = np.flatnonzero(matrix.shifts[r] >= 0)
            shifts = matrix.shifts[r, cols]
            cached.append(cols[:, None] * LIFT + (lanes[None, :] + shifts[:, None]) % LIFT)
        matrix._ms_layer_index = cached
    return cached


def _check_inputs(matrix, llr, hard, batch_shape):
    llr = np.asarray(llr)
    hard = np.asarray(hard)
    shape = batch_shape + (matrix.cols, LIFT)
    if llr.shape != shape or hard.shape != shape:
        raise ValueError(f"llr and hard must have shape {shape}")
    if llr.min(initial=0) < LLR_MIN or llr.max(initial=0) > LLR_MAX:
        raise ValueError("channel LLR outside the 5-bit range")
    return llr, hard


def _run(matrix, llr, settings, hard, abort_at, magnitude_max):
    """Layered offset min-sum over a batch llr[N, C, Z]; abort_at[N] is -1 for no abort."""
    if settings.iter_limit < 1:
        raise ValueError("a commit refuses a min-sum iteration limit of 0")
    layers = _layer_index(matrix)
    rows = matrix.rows
    batch = llr.shape[0]
    bits = matrix.cols * LIFT
    offset = np.int16(settings.offset)
    cap = np.int16(magnitude_max)

    # load; the batch is the last axis so that a gather moves whole rows
    post = np.clip(llr.reshape(batch, bits), -CHANNEL_MAX, CHANNEL_MAX).astype(np.int16).T.copy()
    messages = [np.zeros(index.shape + (batch,), dtype=np.int16) for index in layers]
    final_post = np.zeros((bits, batch), dtype=np.int16)
    converged = np.zeros(batch, dtype=bool)
    aborted = np.zeros(batch, dtype=bool)
    iterations = np.zeros(batch, dtype=np.int64)
    live = np.arange(batch)

    def retire(done):
        nonlocal post, messages, live
        final_post[:, live[done]] = post[:, done]
        keep = ~done
        post = post[:, keep]
        messages = [item[..., keep] for item in messages]
        live = live[keep]

    for iteration in range(1, settings.iter_limit + 1):
        clean = np.ones(len(live), dtype=bool)
        for r, index in enumerate(layers):
            stop = abort_at[live] == (iteration - 1) * rows + r
            if stop.any():
                aborted[live[stop]] = True
                clean = clean[~stop]
                retire(stop)
            if not len(live):
                break
            if not index.shape[0]:
                continue

            old_post = np.take(post, index, axis=0)
            q = np.clip(old_post - messages[r], -POST_MAX, POST_MAX)
            magnitude = np.minimum(np.abs(q), cap)
            negative = q < 0

            # a repeated min1 is also min2, and a lone circulant sees min2 = 7
            min1 = magnitude.min(axis=0)
            at_min1 = magnitude == min1
            min2 = np.where(at_min1, cap, magnitude).min(axis=0)
            min2 = np.where(at_min1.sum(axis=0) > 1, min1, min2)
            parity = np.bitwise_xor.reduce(negative, axis=0)

            k = np.where(at_min1, min2, min1)
            new_magnitude = np.maximum(k - offset, 0)
            new = np.where(parity ^ negative, -new_magnitude, new_magnitude)
            new_post = np.clip(q + new, -POST_MAX, POST_MAX)
            messages[r] = new
            post[index] = new_post

            # clean iteration bookkeeping
            decision = new_post < 0
            changed = (decision != (old_post < 0)).any(axis=(0, 1))
            unsatisfied = np.bitwise_xor.reduce(decision, axis=0).any(axis=0)
            clean &= ~changed & ~unsatisfied
        if not len(live):
            break

        if settings.fixed and iteration < settings.iter_limit:
            continue
        done = clean | (iteration == settings.iter_limit)
        converged[live[clean]] = True
        iterations[live[done]] = iteration
        retire(done)
        if not len(live):
            break

    final_post = final_post.T.reshape(batch, matrix.cols, LIFT)
    words = (final_post < 0).astype(np.uint8)
    corrected = (words != hard).sum(axis=(1, 2))
    results = []
    for b in range(batch):
        results.append(MsResult(
            converged=bool(converged[b] and not aborted[b]),
            iterations=0 if aborted[b] else int(iterations[b]),
            corrected_bits=0 if aborted[b] else int(corrected[b]),
            aborted=bool(aborted[b]),
            word=words[b],
            posterior=final_post[b].copy()))
    return results


def decode(matrix, llr, settings, hard, abort_before_layer=None, magnitude_max=MAG_MAX):
    """Min-sum decode of one codeword from its 5-bit channel LLRs llr[C, Z].

    abort_before_layer is the number of layers run (iteration x R + row) before which the
    abort bit is seen, None for no abort. magnitude_max is for analysis only (WIDE_MAG_MAX).
    """
    llr, hard = _check_inputs(matrix, llr, hard, ())
    abort_at = np.array([-1 if abort_before_layer is None else abort_before_layer])
    return _run(matrix, llr[None], settings, hard[None], abort_at, magnitude_max)[0]


def decode_batch(matrix, llr, settings, hard, abort_before_layer=None, magnitude_max=MAG_MAX):
    """decode of every codeword of llr[N, C, Z], each on its own."""
    llr = np.asarray(llr)
    llr, hard = _check_inputs(matrix, llr, hard, llr.shape[:1])
    if abort_before_layer is None:
        abort_at = np.full(len(llr), -1)
    else:
        abort_at = np.array([-1 if item is None else item for item in abort_before_layer])
    return _run(matrix, llr, settings, hard, abort_at, magnitude_max)
