import argparse
import multiprocessing
import sys
import time

import numpy as np

from . import accuracy, ms
from .llr import map_regions

FRACTIONS = (0.7, 0.8, 0.9)
COUNT = 10000
LIMIT = 0.01685

# codeword 87 of chunk 1 of the make accuracy point at sigma 15, lost by the cap of 15
REGRESSION = (15.0, 1, 87)


def sigma_at(raw):
    """Sigma, to 0.001, at which the hard page of the accuracy channel has raw bit error rate raw."""
    low, high = 1.0, 40.0
    while high - low > 0.0002:
        middle = (low + high) / 2
        if accuracy.channel(middle)[1] < raw:
            low = middle
        else:
            high = middle
    return round((low + high) / 2, 3)


def regression_codeword(matrix):
    """Written word, hard page and channel LLRs [C, Z] of the REGRESSION codeword at scale 1.25."""
    sigma, chunk, index = REGRESSION
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk])
    words, hard, regions = accuracy.soft_pages(matrix, sigma, rng, accuracy.CHUNK)
    llr = map_regions(regions[index], accuracy.fixed_table(sigma, 1.25))
    return words[index], hard[index], llr


def run_chunk(task):
    sigma, chunk, table, settings, magnitude_max = task
    matrix = accuracy._matrix
    rng = np.random.default_rng([int(round(sigma * 1000)), chunk])
    words, hard, regions = accuracy.soft_pages(matrix, sigma, rng, accuracy.CHUNK)
    results = ms.decode_batch(matrix, map_regions(regions, table), settings, hard,
                              magnitude_max=magnitude_max)
    failed = [(chunk, b, int((item.word != words[b]).sum())) for b, item in enumerate(results)
              if not item.converged or (item.word != words[b]).any()]
    return len(results), failed, int((hard != words).sum())


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Min-sum failures at fractions of the correction limit's raw bit error rate.")
    parser.add_argument("--code", default=accuracy.DEFAULT_CODE)
    parser.add_argument("--limit", type=float, default=LIMIT, help="raw bit error rate of the limit")
    parser.add_argument("--count", type=int, default=COUNT, help="codewords per point")
    parser.add_argument("--offset", type=int, default=ms.MsSettings().offset)
    parser.add_argument("--scale", type=float, default=1.25, help="LLR table steps per nat")
    parser.add_argument("--magnitude-max", type=int, default=ms.MAG_MAX,
                        help=f"cap of compared magnitudes, {ms.WIDE_MAG_MAX} for the earlier rule")
    parser.add_argument("--jobs", type=int, default=min(6, multiprocessing.cpu_count()))
    args = parser.parse_args(argv)
    if args.count % accuracy.CHUNK:
        parser.error(f"--count must be a multiple of {accuracy.CHUNK}")

    started = time.time()
    accuracy._start_worker(args.code)
    settings = ms.MsSettings(offset=args.offset)
    print(f"code {args.code}, offset {settings.offset}, iteration limit {settings.iter_limit}, "
          f"scale {args.scale}, magnitude cap {args.magnitude_max}, limit raw BER {args.limit}, "
          f"{args.count} codewords per point, {args.jobs} processes", flush=True)

    rows = []
    with multiprocessing.Pool(args.jobs, initializer=accuracy._start_worker,
                              initargs=(args.code,)) as pool:
        for fraction in FRACTIONS:
            sigma = sigma_at(fraction * args.limit)
            table = accuracy.fixed_table(sigma, args.scale)
            tasks = [(sigma, chunk, table, settings, args.magnitude_max)
                     for chunk in range(args.count // accuracy.CHUNK)]
            outcome = pool.map(run_chunk, tasks)
            decoded = sum(item[0] for item in outcome)
            failed = [entry for item in outcome for entry in item[1]]
            raw = sum(item[2] for item in outcome) / (decoded * accuracy._matrix.bits)
            if decoded != args.count:
                print(f"sigma {sigma:.3f}: {decoded} of {args.count} codewords decoded")
                return 1
            rows.append((fraction, sigma, accuracy.channel(sigma)[1], raw, len(failed)))
            print(f"{time.time() - started:7.1f} s  {fraction:.1f} x limit, sigma {sigma:.3f}, "
                  f"table {table}, failures {len(failed)}/{decoded}", flush=True)
            for chunk, index, wrong in failed:
                print(f"  failed: chunk {chunk}, codeword {index}, {wrong} wrong bits")

    print()
    print("Fraction  Sigma    Raw BER   Measured  Failures")
    for fraction, sigma, model_raw, raw, failures in rows:
        print(f"{fraction:<8.1f}  {sigma:<7.3f}  {model_raw:.5f}   {raw:.5f}   "
              f"{failures}/{args.count}")
    print(f"run time {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
