import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import cal, cells, encoder, ms, spa, stripe, voltage
from .case import DEFAULT_CODE, load_matrix
from .cells import GRAY, NUM_STATES
from .code import LIFT
from .llr import map_regions, quantize

PTYPE = 2
OFFSETS = (0, 0, 0, 0)
PAIRS = 3
STEP = 8
COUNT = 2000
CHUNK = 125
TARGET = 0.01
POOL = 256
POOL_CHUNKS_MAX = 16
ASSIST_FAILED = (1, 2)
CAL_BUCKET = 4
CAL_SAMPLES = 256
CAL_TABLES = ("fresh", "own", "fitted")
CAL_RATIO = 0.95
CAL_LOW = 8.0
CAL_HIGH = 14.0

_matrix = None


def cell_model(sigma, bucket=0):
    """Equal spread for every state, with the retention shifts of the default model past bucket 0."""
    retention = voltage.CellModel().retention if bucket else (0,) * 8
    return voltage.CellModel(sigma=sigma, sigma_erased=sigma, retention=retention, disturb=0.0)


def channel(sigma):
    likelihood = spa.region_likelihoods(cell_model(sigma), PTYPE, OFFSETS, PAIRS, STEP)
    return spa.channel_llrs(likelihood), spa.hard_error_rate(likelihood)


def fixed_table(sigma, scale, top=None):
    llrs, _ = channel(sigma)
    if top is not None:
        scale = top / np.abs(llrs).max()
    return quantize(llrs, scale)


def late_channel(sigma, bucket):
    """Region likelihoods of a page of the given retention bucket, read at zero offsets."""
    likelihood = spa.region_likelihoods(cell_model(sigma, bucket), PTYPE, OFFSETS, PAIRS, STEP,
                                        bucket)
    return spa.channel_llrs(likelihood), spa.hard_error_rate(likelihood)


def soft_pages(matrix, sigma, rng, count, bucket=0):
    """Random codewords written to the cells of one page type, read at zero offsets with strobes."""
    words = np.stack([encoder.encode(matrix, encoder.random_info(rng)) for _ in range(count)])

    # each bit goes to a random state that holds it on the page type
    by_bit = [np.array([s for s in range(NUM_STATES) if (GRAY[s] >> PTYPE) & 1 == bit])
              for bit in (0, 1)]
    pick = rng.integers(0, NUM_STATES // 2, words.shape)
    states = np.where(words == 1, by_bit[1][pick], by_bit[0][pick])
    volts = voltage.program(states, cell_model(sigma, bucket), bucket, rng)

    hard = cells.sense(volts, PTYPE, OFFSETS)
    strobes = cells.sense_read(volts, PTYPE, OFFSETS, 2 * PAIRS, STEP)
    return words, hard, cells.soft_region(hard, strobes)


def _start_worker(code):
    global _matrix
    _matrix = load_matrix(code)


def member_chunk(task):
    """Error patterns of the final decisions of the member pages that fail, packed."""
    sigma, chunk, table, settings, magnitude_max = task
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk, 1])
    words, hard, regions = soft_pages(_matrix, sigma, rng, CHUNK)
    results = ms.decode_batch(_matrix, map_regions(regions, table), settings, hard,
                              magnitude_max=magnitude_max)
    return [np.packbits(item.word ^ words[b]) for b, item in enumerate(results)
            if not item.converged]


def accumulator_errors(pool, failed, rng, count):
    """XOR of failed distinct patterns of the pool, each turned by a random lane shift.

    Turning every column by one shift maps a codeword of the quasi-cyclic code to a codeword,
    and the layered decoder treats every lane alike, so a turned pattern is as likely as the
    pattern itself.
    """
    shape = (_matrix.cols, LIFT)
    errors = np.zeros((count,) + shape, dtype=np.uint8)
    for b in range(count):
        for index in rng.choice(len(pool), size=failed, replace=False):
            pattern = np.unpackbits(pool[index])[:shape[0] * shape[1]].reshape(shape)
            errors[b] ^= np.roll(pattern, int(rng.integers(shape[1])), axis=1)
    return errors


def sample_chunk(task):
    """Counts of the sampled codewords that decode to the written codeword with the given table."""
    sigma, chunk, table, settings, magnitude_max, bucket, count = task
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk, 3])
    words, hard, regions = soft_pages(_matrix, sigma, rng, count, bucket)
    results = ms.decode_batch(_matrix, map_regions(regions, table), settings, hard,
                              magnitude_max=magnitude_max)
    return [cal.sample_counts(regions[b], item.word, _matrix.cols) for b, item in enumerate(results)
            if item.converged and (item.word == words[b]).all()]


def run_chunk(task):
    kind, sigma, chunk, table, settings, magnitude_max = task[:6]
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk])
    bucket = task[6] if kind == "late" else 0
    words, hard, regions = soft_pages(_matrix, sigma, rng, CHUNK, bucket)
    if kind == "assist":
        pool, failed, magnitude = task[6:]
        picker = np.random.default_rng([int(round(sigma * 1000)), chunk, 2, failed])
        accumulator = words ^ accumulator_errors(pool, failed, picker, CHUNK)
        llrs = stripe.assisted_llrs(map_regions(regions, table), accumulator, magnitude)
        results = ms.decode_batch(_matrix, llrs, settings, hard, magnitude_max=magnitude_max)
        failed = np.array([not item.converged or (item.word != words[b]).any()
                           for b, item in enumerate(results)])
    elif kind == "spa":
        llrs, _ = channel(sigma)
        result = spa.decode_batch(_matrix, llrs[regions], settings.iter_limit)
        failed = ~result.converged | (result.word != words).any(axis=(1, 2))
    else:
        results = ms.decode_batch(_matrix, map_regions(regions, table), settings, hard,
                                  magnitude_max=magnitude_max)
        failed = np.array([not item.converged or (item.word != words[b]).any()
                           for b, item in enumerate(results)])
    return int(failed.sum()), int((hard != words).sum())


def prior_magnitude(error_rate, scale):
    """A from the error rate of the accumulator, round(scale x LLR) clamped to 0 to 15."""
    error_rate = min(max(error_rate, 1e-6), 0.5)
    return int(np.clip(np.rint(scale * np.log((1 - error_rate) / error_rate)), 0,
                       stripe.PRIOR_MAX))


class MemberPool:
    """Decision errors of failed member pages at each sigma, shared by the assisted sweeps."""

    def __init__(self, pool, processes, settings, magnitude_max, scale, top, log):
        self.pool = pool
        self.processes = processes
        self.settings = settings
        self.magnitude_max = magnitude_max
        self.scale = scale
        self.top = top
        self.log = log
        self.patterns = {}

    def at(self, sigma):
        if sigma not in self.patterns:
            table = fixed_table(sigma, self.scale, self.top)
            patterns = []
            decoded = 0
            batch = self.processes
            while len(patterns) < POOL and decoded < POOL_CHUNKS_MAX * CHUNK:
                first = decoded // CHUNK
                tasks = [(sigma, chunk, table, self.settings, self.magnitude_max)
                         for chunk in range(first, first + batch)]
                for found in self.pool.map(member_chunk, tasks):
                    patterns += found
                decoded += batch * CHUNK
            if not patterns:
                raise RuntimeError(f"no member page failed in {decoded} at sigma {sigma}")
            patterns = patterns[:POOL]
            ones = sum(int(np.unpackbits(item).sum()) for item in patterns)
            rate = ones / (len(patterns) * _matrix.bits)
            self.patterns[sigma] = (patterns, rate)
            self.log(f"members sigma {sigma:7.3f} failed {len(patterns)} of the first {decoded}, "
                     f"decision error rate {rate:.5f}")
        return self.patterns[sigma]


class Sweep:
    def __init__(self, pool, kind, settings, magnitude_max, scale, top, log, members=None,
                 failed=0, prior=None, count=COUNT):
        self.pool = pool
        self.count = count
        self.kind = kind
        self.settings = settings
        self.magnitude_max = magnitude_max
        self.scale = scale
        self.top = top
        self.log = log
        self.members = members
        self.failed = failed
        self.prior = prior
        self.points = {}
        self.magnitudes = {}

    def failure_rate(self, sigma):
        sigma = round(sigma, 3)
        if sigma not in self.points:
            table = fixed_table(sigma, self.scale, self.top) if self.kind != "spa" else None
            extra = ()
            label = self.kind
            if self.kind == "assist":
                patterns, rate = self.members.at(sigma)
                # every failed member adds its own errors to the accumulator
                accumulator_rate = (1 - (1 - 2 * rate) ** self.failed) / 2
                magnitude = (self.prior[self.failed - 1] if self.prior is not None
                             else prior_magnitude(accumulator_rate, self.scale))
                self.magnitudes[sigma] = magnitude
                extra = (patterns, self.failed, magnitude)
                label = f"assist m={self.failed} A={magnitude}"
            tasks = [(self.kind, sigma, chunk, table, self.settings, self.magnitude_max) + extra
                     for chunk in range(self.count // CHUNK)]
            outcome = self.pool.map(run_chunk, tasks)
            failures = sum(item[0] for item in outcome)
            raw = sum(item[1] for item in outcome) / (self.count * _matrix.bits)
            self.points[sigma] = failures / self.count
            self.log(f"{label} sigma {sigma:7.3f} raw {raw:.5f} "
                     f"failures {failures}/{self.count}" + (f" table {table}" if table else ""))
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


class CalSweep(Sweep):
    """Pages of a late bucket decoded with one of three tables.

    fresh is the table of a bucket-0 page at the same sigma, own the table from the generator's
    distributions of the bucket, and fitted the row that the model of ugr_cal fits from the counts
    of the sampled codewords that the fresh table decodes.
    """

    def __init__(self, pool, table_kind, bucket, samples, cal_scale, cal_min, *args, **kwargs):
        super().__init__(pool, "late", *args, **kwargs)
        self.table_kind = table_kind
        self.bucket = bucket
        self.samples = samples
        self.cal_scale = cal_scale
        self.cal_min = cal_min
        self.tables = {}

    def fitted_table(self, sigma):
        fresh = fixed_table(sigma, self.scale, self.top)
        chunk_size = 64
        tasks = [(sigma, chunk, fresh, self.settings, self.magnitude_max, self.bucket,
                  min(chunk_size, self.samples - chunk * chunk_size))
                 for chunk in range(-(-self.samples // chunk_size))]
        histogram = cal.Histogram()
        for found in self.pool.map(sample_chunk, tasks):
            for counts in found:
                histogram.add_sample(PTYPE, self.bucket, counts, True, PAIRS, STEP)
        shadow = [(PAIRS, STEP)] * cells.NUM_PTYPES
        result = cal.fit(histogram, [PTYPE], shadow, self.cal_scale, self.cal_min)
        row = result.rows.get((PTYPE, self.bucket))
        self.log(f"fit sigma {sigma:7.3f} added {histogram.added} of {self.samples}, bins "
                 f"{' '.join(str(v) for v in histogram.row(PTYPE, self.bucket))}, "
                 + (f"row {row}" if row is not None else "row skipped, fresh table kept"))
        return row if row is not None else fresh

    def table_of(self, sigma):
        if sigma not in self.tables:
            if self.table_kind == "fresh":
                table = fixed_table(sigma, self.scale, self.top)
            elif self.table_kind == "own":
                table = quantize(late_channel(sigma, self.bucket)[0], self.scale)
            else:
                table = self.fitted_table(sigma)
            self.tables[sigma] = tuple(int(v) for v in table)
        return self.tables[sigma]

    def failure_rate(self, sigma):
        sigma = round(sigma, 3)
        if sigma not in self.points:
            table = self.table_of(sigma)
            tasks = [("late", sigma, chunk, table, self.settings, self.magnitude_max, self.bucket)
                     for chunk in range(self.count // CHUNK)]
            outcome = self.pool.map(run_chunk, tasks)
            failures = sum(item[0] for item in outcome)
            raw = sum(item[1] for item in outcome) / (self.count * _matrix.bits)
            self.points[sigma] = failures / self.count
            self.log(f"{self.table_kind} bucket {self.bucket} sigma {sigma:7.3f} raw {raw:.5f} "
                     f"failures {failures}/{self.count} table {table}")
        return self.points[sigma]


def calibration(args, log):
    """Limits on pages of a late bucket with the fresh, the generator's and the fitted tables."""
    settings = ms.MsSettings(offset=args.offset)
    log(f"calibration: bucket {args.cal_bucket}, {args.cal_samples} sampled codewords per fit, "
        f"CAL_SCALE {args.cal_scale}, CAL_MIN {args.cal_min}")
    limits = {}
    failures = []
    with multiprocessing.Pool(args.jobs, initializer=_start_worker, initargs=(args.code,)) as pool:
        for kind in CAL_TABLES:
            sweep = CalSweep(pool, kind, args.cal_bucket, args.cal_samples, args.cal_scale,
                             args.cal_min, settings, args.magnitude_max, args.scale, args.top,
                             log, count=args.count)
            try:
                sigma = sweep.limit(args.cal_low, args.cal_high, args.width)
            except RuntimeError as error:
                print(f"{kind}: {error}")
                failures.append(kind)
                continue
            limits[kind] = (sigma, late_channel(sigma, args.cal_bucket)[1])
            log(f"{kind} limit sigma {sigma:.3f} raw bit error rate {limits[kind][1]:.5f}")

    print()
    print(f"bucket {args.cal_bucket}, offset {settings.offset}, iteration limit "
          f"{settings.iter_limit}, scale {args.scale} per nat, CAL_SCALE {args.cal_scale}")
    for kind, (sigma, ber) in limits.items():
        print(f"{kind:7s} limit: sigma {sigma:.3f}, raw bit error rate {ber:.5f}")
    missed = bool(failures)
    if "fitted" in limits and "own" in limits:
        ratio = limits["fitted"][1] / limits["own"][1]
        print(f"fitted over own-table limit {ratio:.3f} (target at least {CAL_RATIO}): "
              f"{'met' if ratio >= CAL_RATIO else 'missed'}")
        missed |= ratio < CAL_RATIO
    if "fitted" in limits and "fresh" in limits:
        gain = limits["fitted"][1] / limits["fresh"][1]
        print(f"fitted over fresh-table limit {gain:.3f} (target above 1): "
              f"{'met' if gain > 1 else 'missed'}")
        missed |= gain <= 1
    return missed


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
    parser.add_argument("--only", choices=("ms", "spa", "assist"),
                        help="one sweep; assist runs the min-sum sweep as well")
    parser.add_argument("--assist-low", type=float, default=18.0)
    parser.add_argument("--assist-high", type=float, default=32.0)
    parser.add_argument("--prior", type=int, nargs=2, metavar=("A1", "A2"),
                        help="fixed priors instead of those from the accumulator error rate")
    parser.add_argument("--count", type=int, default=COUNT,
                        help=f"codewords per point, a multiple of {CHUNK}")
    parser.add_argument("--calibration", action="store_true",
                        help="limits on pages of a late bucket with a fresh, the generator's and "
                             "a fitted table, instead of the other sweeps")
    parser.add_argument("--cal-bucket", type=int, default=CAL_BUCKET)
    parser.add_argument("--cal-samples", type=int, default=CAL_SAMPLES,
                        help="sampled codewords decoded for each fit")
    parser.add_argument("--cal-scale", type=int, default=cal.SCALE_DEFAULT,
                        help="CAL_SCALE, table steps per unit of log2 with six fraction bits")
    parser.add_argument("--cal-min", type=int, default=1)
    parser.add_argument("--cal-low", type=float, default=CAL_LOW)
    parser.add_argument("--cal-high", type=float, default=CAL_HIGH)
    args = parser.parse_args(argv)
    if args.count % CHUNK:
        parser.error(f"--count is a multiple of {CHUNK}")
    count = args.count

    started = time.time()
    _start_worker(args.code)

    def log(text):
        print(f"{time.time() - started:7.1f} s  {text}", flush=True)

    log(f"code {args.code}, page type {PTYPE}, valley offsets {OFFSETS}, P = {PAIRS}, "
        f"step {STEP}, {count} codewords per point, {args.jobs} processes")
    if args.calibration:
        missed = calibration(args, log)
        print(f"run time {time.time() - started:.0f} s")
        return 1 if missed else 0
    ms_settings = ms.MsSettings(offset=args.offset)
    limits = {}
    kinds = {None: ("ms", "assist", "spa"), "assist": ("ms", "assist")}.get(args.only,
                                                                           (args.only,))
    magnitudes = {}
    failures = []
    with multiprocessing.Pool(args.jobs, initializer=_start_worker, initargs=(args.code,)) as pool:
        members = MemberPool(pool, args.jobs, ms_settings, args.magnitude_max, args.scale,
                             args.top, log)
        for kind in kinds:
            for failed in ASSIST_FAILED if kind == "assist" else (0,):
                name = f"assist{failed}" if failed else kind
                sweep = Sweep(pool, kind, ms_settings, args.magnitude_max, args.scale, args.top,
                              log, members, failed, args.prior, count)
                low, high = args.low, args.high
                if failed:
                    # members seldom fail below sigma 18, where the plain decoder fails 86 %
                    low, high = args.assist_low, args.assist_high
                try:
                    sigma = sweep.limit(low, high, args.width)
                except RuntimeError as error:
                    print(f"{name}: {error}")
                    failures.append(name)
                    continue
                limits[name] = (sigma, channel(sigma)[1])
                if failed:
                    magnitudes[name] = sorted(set(sweep.magnitudes.values()))
                log(f"{name} limit sigma {sigma:.3f} raw bit error rate {limits[name][1]:.5f}")

    print()
    scaling = f"largest LLR to {args.top}" if args.top is not None else f"{args.scale} per nat"
    print(f"offset {ms_settings.offset}, iteration limit {ms_settings.iter_limit}, scale {scaling}, "
          f"magnitude cap {args.magnitude_max}")
    for kind, (sigma, ber) in limits.items():
        print(f"{kind:7s} limit: sigma {sigma:.3f}, raw bit error rate {ber:.5f}"
              + (f", A {magnitudes[kind]}" if kind in magnitudes else ""))
    if "ms" in limits:
        llrs, _ = channel(limits["ms"][0])
        print(f"channel LLRs at the ms limit: {' '.join(f'{v:.2f}' for v in llrs)}")
        print(f"LLR table at the ms limit: {fixed_table(limits['ms'][0], args.scale, args.top)}")
    missed = bool(failures)
    if "ms" in limits and "spa" in limits:
        ratio = limits["ms"][1] / limits["spa"][1]
        print(f"ratio {ratio:.3f} (target at least 0.90): {'met' if ratio >= 0.9 else 'missed'}")
        missed |= ratio < 0.9
    for failed in ASSIST_FAILED:
        name = f"assist{failed}"
        if name in limits and "ms" in limits:
            gain = limits[name][1] / limits["ms"][1]
            print(f"assisted limit with {failed} failed member(s) over the plain limit: "
                  f"{gain:.3f} (target above 1): {'met' if gain > 1 else 'missed'}")
            missed |= gain <= 1
        elif name in failures:
            print(f"assisted limit with {failed} failed member(s): not found, missed")
    print(f"run time {time.time() - started:.0f} s")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
