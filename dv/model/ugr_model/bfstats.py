import argparse
import sys

import numpy as np

from .bf import BfSettings, decode
from .case import DEFAULT_CODE, load_matrix

BATCH = 250


def measure(matrix, settings, ber, count, seed=7):
    """Failures, miscorrections and iteration statistics at one raw bit error rate."""
    failures = miscorrections = 0
    iterations = []
    for batch in range(-(-count // BATCH)):
        size = min(BATCH, count - batch * BATCH)
        rng = np.random.default_rng([seed, round(ber * 1e6), batch])

        # the decoder is symmetric, so the all-zero codeword stands for any
        hard = (rng.random((size, matrix.cols, matrix.bits // matrix.cols)) < ber).astype(np.uint8)
        result = decode(matrix, hard, settings)
        correct = result.converged & ~result.word.any(axis=(1, 2))
        failures += int((~result.converged).sum())
        miscorrections += int((result.converged & ~correct).sum())
        iterations += result.iterations[correct].tolist()
    return failures, miscorrections, float(np.mean(iterations)), int(np.max(iterations))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the bit-flipping decoder at raw error rates.")
    parser.add_argument("ber", type=float, nargs="+")
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--code", default=DEFAULT_CODE)
    args = parser.parse_args(argv)
    matrix = load_matrix(args.code)
    for ber in args.ber:
        failures, miscorrections, mean, most = measure(matrix, BfSettings(), ber, args.count)
        print(f"{ber:.4f} failures {failures}/{args.count} miscorrections {miscorrections} "
              f"iterations mean {mean:.2f} max {most}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
