import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import cells, encoder, ms, spa, voltage
from .case import DEFAULT_CODE, load_matrix
from .cells import GRAY, NUM_STATES
from .llr import map_regions, quantize

PTYPE = 2
OFFSETS = (0, 0, 0, 0)
PAIRS = 3
STEP = 8
COUNT = 2000
CHUNK = 125
TARGET = 0.01

_matrix = None


def cell_model(sigma):
    return voltage.CellModel(sigma=sigma, sigma_erased=sigma, retention=(0,) * 8, disturb=0.0)


def channel(sigma):
    likelihood = spa.region_likelihoods(cell_model(sigma), PTYPE, OFFSETS, PAIRS, STEP)
    return spa.channel_llrs(likelihood), spa.hard_error_rate(likelihood)


def fixed_table(sigma, scale, top=None):
    llrs, _ = channel(sigma)
    if top is not None:
        scale = top / np.abs(llrs).max()
    return quantize(llrs, scale)


def soft_pages(matrix, sigma, rng, count):
    """Random codewords written to the cells of one page type, read at the valley with strobes."""
    words = np.stack([encoder.encode(matrix, encoder.random_info(rng)) for _ in range(count)])

    # each bit goes to a random state that holds it on the page type
    by_bit = [np.array([s for s in range(NUM_STATES) if (GRAY[s] >> PTYPE) & 1 == bit])
              for bit in (0, 1)]
    pick = rng.integers(0, NUM_STATES // 2, words.shape)
    states = np.where(words == 1, by_bit[1][pick], by_bit[0][pick])
    volts = voltage.program(states, cell_model(sigma), 0, rng)

    hard = cells.sense(volts, PTYPE, OFFSETS)
    strobes = cells.sense_read(volts, PTYPE, OFFSETS, 2 * PAIRS, STEP)
    return words, hard, cells.soft_region(hard, strobes)


def _start_worker(code):
    global _matrix
    _matrix = load_matrix(code)


def run_chunk(task):
    kind, sigma, chunk, table, settings, magnitude_max = task
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk])
    words, hard, regions = soft_pages(_matrix, sigma, rng, CHUNK)
    if kind == "spa":
        llrs, _ = channel(sigma)
        result = spa.decode_batch(_matrix, llrs[regions], settings.iter_limit)
        failed = ~result.converged | (result.word != words).any(axis=(1, 2))
    else:
        results = ms.decode_batch(_matrix, map_regions(regions, table), settings, hard,
                                  magnitude_max=magnitude_max)
        failed = np.array([not item.converged or (item.word != words[b]).any()
                           for b, item in enumerate(results)])
    return int(failed.sum()), int((hard != words).sum())


class Sweep:
    def __init__(self, pool, kind, settings, magnitude_max, scale, top, log):
        self.pool = pool
        self.kind = kind
        self.settings = settings
        self.magnitude_max = magnitude_max
        self.scale = scale
        self.top = top
        self.log = log
        self.points = {}

    def failure_rate(self, sigma):
        sigma = round(sigma, 3)
        if sigma not in self.points:
            table = fixed_table(sigma, self.scale, self.top) if self.kind == "ms" else None
            tasks = [(self.kind, sigma, chunk, table, self.settings, self.magnitude_max)
                     for chunk in range(COUNT // CHUNK)]
            outcome = self.pool.map(run_chunk, tasks)
            failures = sum(item[0] for item in outcome)
            raw = sum(item[1] for item in outcome) / (COUNT * _matrix.bits)
            self.points[sigma] = failures / COUNT
            self.log(f"{self.kind:3s} sigma {sigma:7.3f} raw {raw:.5f} "
                     f"failures {failures}/{COUNT}" + (f" table {table}" if table else ""))
        return self.points[sigma]

    def limit(self, low, high, width):
        """Sigma of 1 % failures, by bisection and then linear between the last two points."""
        if self.failure_rate(low) > TARGET or self.failure_rate(high) <= TARGET:
            raise RuntimeError(f"{self.kind}: 1 % is not between sigma {low} and {high}")
        while high - low > width:
            middle = (low + high) / 2
            if self.failure_rate(middle) > TARGET:
                high = middle
            else:
                low = middle
        below, above = self.failure_rate(low), self.failure_rate(high)
        return low + (TARGET - below) / (above - below) * (high - low)


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Correction limits of the min-sum and sum-product decoders.")
    parser.add_argument("--code", default=DEFAULT_CODE)
    parser.add_argument("--offset", type=int, default=ms.MsSettings().offset)
    parser.add_argument("--scale", type=float, default=1.25, help="LLR table steps per nat")
    parser.add_argument("--top", type=int, help="scale the largest LLR to this table value instead")
    parser.add_argument("--magnitude-max", type=int, default=ms.MAG_MAX,
                        help=f"cap of compared magnitudes, {ms.WIDE_MAG_MAX} for the earlier rule")
    parser.add_argument("--low", type=float, default=15.0)
    parser.add_argument("--high", type=float, default=21.0)
    parser.add_argument("--width", type=float, default=0.1)
    parser.add_argument("--jobs", type=int, default=min(8, multiprocessing.cpu_count()))
    parser.add_argument("--only", choices=("ms", "spa"))
    args = parser.parse_args(argv)

    started = time.time()
    _start_worker(args.code)

    def log(text):
        print(f"{time.time() - started:7.1f} s  {text}", flush=True)

    log(f"code {args.code}, page type {PTYPE}, valley offsets {OFFSETS}, P = {PAIRS}, "
        f"step {STEP}, {COUNT} codewords per point, {args.jobs} processes")
    ms_settings = ms.MsSettings(offset=args.offset)
    limits = {}
    with multiprocessing.Pool(args.jobs, initializer=_start_worker, initargs=(args.code,)) as pool:
        for kind in ("spa", "ms") if args.only is None else (args.only,):
            sweep = Sweep(pool, kind, ms_settings, args.magnitude_max, args.scale, args.top, log)
            sigma = sweep.limit(args.low, args.high, args.width)
            limits[kind] = (sigma, channel(sigma)[1])
            log(f"{kind} limit sigma {sigma:.3f} raw bit error rate {limits[kind][1]:.5f}")

    print()
    scaling = f"largest LLR to {args.top}" if args.top is not None else f"{args.scale} per nat"
    print(f"offset {ms_settings.offset}, iteration limit {ms_settings.iter_limit}, scale {scaling}, "
          f"magnitude cap {args.magnitude_max}")
    for kind, (sigma, ber) in limits.items():
        print(f"{kind:3s} limit: sigma {sigma:.3f}, raw bit error rate {ber:.5f}")
    if "ms" in limits:
        llrs, _ = channel(limits["ms"][0])
        print(f"channel LLRs at the ms limit: {' '.join(f'{v:.2f}' for v in llrs)}")
        print(f"LLR table at the ms limit: {fixed_table(limits['ms'][0], args.scale, args.top)}")
    if len(limits) == 2:
        ratio = limits["ms"][1] / limits["spa"][1]
        print(f"ratio {ratio:.3f} (target at least 0.90): {'met' if ratio >= 0.9 else 'missed'}")
    print(f"run time {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
