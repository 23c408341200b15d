import dataclasses
import math

import numpy as np

from . import cells
from .cells import GRAY, NUM_STATES, state_mean
from .code import LIFT
from .llr import NUM_REGIONS

LLR_LIMIT = 50.0
GRID_SIGMAS = 12
_erfc = np.vectorize(math.erfc, otypes=[float])


@dataclasses.dataclass
class SpaResult:
    converged: np.ndarray
    iterations: np.ndarray
    word: np.ndarray


def _normal_tail(x):
    return 0.5 * _erfc(x / math.sqrt(2.0))


def voltage_pmf(model, bucket=0):
    """Probability of every integer voltage for each state, as the generator draws and rounds it.

    Returns the voltage grid and pmf[state, voltage].
    """
    if model.disturb:
        raise ValueError("the region likelihoods have no read-disturb term")
    means = np.array([state_mean(s) - (model.retention[bucket] * s / (NUM_STATES - 1) if s else 0)
                      for s in range(NUM_STATES)], dtype=float)
    sigmas = np.array([model.sigma_erased] + [model.sigma] * (NUM_STATES - 1), dtype=float)
    low = int(math.floor((means - GRID_SIGMAS * sigmas).min()))
    high = int(math.ceil((means + GRID_SIGMAS * sigmas).max()))
    grid = np.arange(low, high + 1)
    upper = _normal_tail((grid[None, :] - 0.5 - means[:, None]) / sigmas[:, None])
    lower = _normal_tail((grid[None, :] + 0.5 - means[:, None]) / sigmas[:, None])
    return grid, upper - lower


def region_likelihoods(model, ptype, offsets, pairs, step, bucket=0):
    """P(region | bit) as likelihood[bit, region] for a stage-T read and its 2P strobes.

    Every state is equally likely, and the cell voltage is the rounded Gaussian of the
    generator.
    """
    grid, pmf = voltage_pmf(model, bucket)
    hard = cells.sense(grid, ptype, offsets)
    strobes = cells.sense_read(grid, ptype, offsets, 2 * pairs, step)
    regions = cells.soft_region(hard, strobes)
    likelihood = np.zeros((2, NUM_REGIONS))
    for state in range(NUM_STATES):
        bit = (GRAY[state] >> ptype) & 1
        likelihood[bit] += np.bincount(regions, weights=pmf[state], minlength=NUM_REGIONS)
    return likelihood / likelihood.sum(axis=1, keepdims=True)


def channel_llrs(likelihood):
    """log(P(region | 0) / P(region | 1)) per region, 0 for a region neither bit reaches."""
    with np.errstate(divide="ignore", invalid="ignore"):
        llr = np.log(likelihood[0]) - np.log(likelihood[1])
    llr = np.where(np.isnan(llr), 0.0, llr)
    return np.clip(llr, -LLR_LIMIT, LLR_LIMIT)


def hard_error_rate(likelihood):
    """Raw bit error rate of the stage-T page (region bit 2 is h) with equally likely bits."""
    h_one = np.arange(NUM_REGIONS) >= NUM_REGIONS // 2
    return 0.5 * (likelihood[0][h_one].sum() + likelihood[1][~h_one].sum())


def mutual_information(likelihood):
    """I(bit; region) in bits for equally likely bits."""
    total = likelihood.mean(axis=0)
    with np.errstate(divide="ignore", invalid="ignore"):
        terms = likelihood * np.log2(likelihood / total)
    return 0.5 * np.nansum(terms)


def _phi(x):
    # phi(x) = -log(tanh(x / 2)); it is its own inverse
    return np.log1p(2.0 / np.expm1(x))


def check_messages(q):
    """Sum-product messages of one layer: q[..., circulants, lanes] to the new messages."""
    magnitude = np.clip(np.abs(q), 1e-30, 60.0)
    terms = _phi(magnitude)
    extrinsic = np.maximum(terms.sum(axis=-2, keepdims=True) - terms, 1e-30)
    negative = q < 0
    parity = np.bitwise_xor.reduce(negative, axis=-2, keepdims=True)
    return np.where(parity ^ negative, -1.0, 1.0) * _phi(extrinsic)


def decode_batch(matrix, llr, iter_limit=10):
    """Layered floating-point sum-product of llr[N, C, Z]; stops on a zero syndrome."""
    llr = np.asarray(llr, dtype=float)
    batch = llr.shape[0]
    bits = matrix.cols * LIFT
    lanes = np.arange(LIFT)
    layers = []
    for r in range(matrix.rows):
        cols = np.flatnonzero(matrix.shifts[r] >= 0)
        shifts = matrix.shifts[r, cols][:, None]
        layers.append(cols[:, None] * LIFT + (lanes[None, :] + shifts) % LIFT)

    post = llr.reshape(batch, bits).copy()
    messages = [np.zeros((batch,) + index.shape) for index in layers]
    final = np.zeros((batch, bits))
    converged = np.zeros(batch, dtype=bool)
    iterations = np.full(batch, iter_limit)
    live = np.arange(batch)
    for iteration in range(1, iter_limit + 1):
        for r, index in enumerate(layers):
            q = post[:, index] - messages[r]
            messages[r] = check_messages(q)
            post[:, index] = q + messages[r]

        # syndrome of the decisions after the whole iteration
        word = (post < 0).astype(np.uint8).reshape(len(live), matrix.cols, LIFT)
        done = ~matrix.syndrome(word).any(axis=(1, 2))
        if iteration == iter_limit:
            done = np.ones(len(live), dtype=bool)
        else:
            converged[live[done]] = True
            iterations[live[done]] = iteration
        final[live[done]] = post[done]
        keep = ~done
        post = post[keep]
        messages = [item[keep] for item in messages]
        live = live[keep]
        if not len(live):
            break

    word = (final < 0).astype(np.uint8).reshape(batch, matrix.cols, LIFT)
    converged |= (iterations == iter_limit) & ~matrix.syndrome(word).any(axis=(1, 2))
    return SpaResult(converged=converged, iterations=iterations, word=word)
