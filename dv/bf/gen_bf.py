#!/usr/bin/env python3
"""Expected files of the ugr_bf unit test, from the reference model.

usage: gen_bf.py OUT_DIR [--seed N] [--jobs N]
"""

import argparse
import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from ugr_model import bf, code, encoder  # noqa: E402
from ugr_model.pkg import const  # noqa: E402

LIFT = const("LIFT")
COLS_MAX = const("COLS_MAX")
COL_WEIGHT_MAX = const("COL_WEIGHT_MAX")
NUM_SLOTS = const("NUM_SLOTS")
TAGS = const("NUM_TAGS")
PAIRS_MAX = const("PAIRS_MAX")
ERASED_THRESHOLD = 64

# slot settings: code rows, thresholds T[0..7], weight, iteration limit
SLOTS = [
    (16, (4, 4, 4, 3, 3, 3, 3, 3), 1, 10),
    (20, (4, 4, 4, 3, 3, 3, 3, 3), 1, 10),
    (16, (2, 2, 3, 3, 4, 4, 3, 3), 1, 6),
]

# abort modes: 1 set before the request, 2 set once the decode is under way
ABORT_NONE, ABORT_EARLY, ABORT_LATE = 0, 1, 2
RATES = (0.0005, 0.001, 0.002, 0.003, 0.005)


def stop_slot(matrix, y, settings, lookback=3):
    """Slot before which the decode stops, by a separate walk of the slot rule.

    lookback is the number of earlier slots whose flips hold off the stop (3 by the rule).
    """
    cols = matrix.cols
    pairs = (cols + 1) // 2
    x = y.copy()
    syn = matrix.syndrome(y)
    if not syn.any():
        return 0
    pending = []
    t = 0
    while t < settings.iter_limit * pairs:
        recent = pending[len(pending) - lookback:] if lookback else []
        if not syn.any() and not any(f.any() for _, flips in recent for _, f in flips):
            return t
        thresh = settings.thresholds[min(t // pairs, 7)]
        flips = []
        for c in (2 * (t % pairs), 2 * (t % pairs) + 1):
            if c < cols:
                energy = matrix.unsatisfied(syn, c) + settings.weight * (x[c] != y[c])
                flip = (energy >= thresh).astype(np.uint8)
                x[c] ^= flip
                flips.append((c, flip))
        pending.append((t, flips))
        if len(pending) == 4:
            for c, flip in pending.pop(0)[1]:
                for r, s in matrix.columns[c]:
                    syn[r] ^= flip[(np.arange(LIFT) + s) % LIFT]
        t += 1
    return t


def stale_flip_page(matrix, word, settings, rng):
    """Two errors and a bit that flips on the stale syndrome one slot after the second error.

    The syndrome is zero while that flip is still three slots from reaching it, so a stop rule
    that looked back fewer than three slots would stop on a wrong word.
    """
    for _ in range(10000):
        j = int(rng.integers(2, (matrix.cols + 1) // 2 - 2))
        col_b = 2 * (j + 1) + int(rng.integers(0, 2))
        col_2 = 2 * j + int(rng.integers(0, 2))
        col_1 = 2 * (j - 1) + int(rng.integers(0, 2))
        rows_b, rows_1, rows_2 = (dict(matrix.columns[c]) for c in (col_b, col_1, col_2))
        shared_1 = [r for r in rows_b if r in rows_1]
        shared_2 = [r for r in rows_b if r in rows_2 and r not in shared_1[:1]]
        if not shared_1 or not shared_2:
            continue
        lane_b = int(rng.integers(0, LIFT))
        y = word.copy()
        for col, rows, row in ((col_1, rows_1, shared_1[0]), (col_2, rows_2, shared_2[0])):
            y[col, (lane_b - rows_b[row] + rows[row]) % LIFT] ^= 1
        if stop_slot(matrix, y, settings) != stop_slot(matrix, y, settings, lookback=2):
            return y
    raise RuntimeError("no stale-flip page found")


def hex_line(bits):
    value = 0
    for lane in range(LIFT - 1, -1, -1):
        value = (value << 1) | int(bits[lane])
    return f"{value:064x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=0x0B17)
    parser.add_argument("--jobs", type=int, default=40)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    cases = REPO / "dv" / "tests" / "cases"
    matrices = {rows: code.BaseMatrix.from_text((cases / f"code_r{rows}.txt").read_text())
                for rows in (16, 20)}
    settings = [bf.BfSettings(thresholds=t, weight=w, iter_limit=limit)
                for _, t, w, limit in SLOTS]
    for item in settings:
        assert not item.errors(), item.errors()

    # column lists of every slot as col_circ_t words {valid, row, shift}
    with open(out / "lists.hex", "w") as lists:
        for slot in range(NUM_SLOTS):
            matrix = matrices[SLOTS[slot][0]]
            for c in range(COLS_MAX):
                entries = matrix.columns[c] if c < matrix.cols else []
                for e in range(COL_WEIGHT_MAX):
                    if e < len(entries):
                        r, s = entries[e]
                        word = (1 << 13) | (r << 8) | s
                    else:
                        word = 0
                    lists.write(f"{word:04x}\n")

    with open(out / "slots.txt", "w") as slots:
        for rows, thresholds, weight, limit in SLOTS:
            packed = sum(t << (3 * k) for k, t in enumerate(thresholds))
            slots.write(f"{rows + 129:x} {packed:06x} {weight:x} {limit:x}\n")

    # jobs: directed ones first, then random rates, slots and options
    jobs = []

    def add(slot, y, erase_check=0, abort=ABORT_NONE, gap=0, phase=0, member=0,
            crc_zero_page=0):
        jobs.append(dict(slot=slot, y=y, erase_check=erase_check, abort=abort, gap=gap,
                         phase=phase, member=member, crc_zero_page=crc_zero_page))

    def noisy(slot, rate):
        matrix = matrices[SLOTS[slot][0]]
        word = encoder.encode(matrix, encoder.random_info(rng))
        flips = (rng.random((matrix.cols, LIFT)) < rate).astype(np.uint8)
        return word ^ flips

    m16 = matrices[16]
    add(0, encoder.encode(m16, encoder.random_info(rng)))
    add(0, np.ones((m16.cols, LIFT), dtype=np.uint8), erase_check=1)
    add(0, noisy(0, 0.02))
    add(0, noisy(0, 0.02), abort=ABORT_EARLY)
    add(0, noisy(0, 0.02), abort=ABORT_LATE)
    add(0, noisy(0, 0.02), erase_check=1)
    add(2, noisy(2, 0.01))
    add(2, stale_flip_page(m16, encoder.encode(m16, encoder.random_info(rng)), settings[2], rng))

    # mid-pass stops far from the end of their pass
    midpass = 0
    while midpass < 2:
        y = noisy(0, 0.001)
        t = stop_slot(m16, y, settings[0])
        pairs = (m16.cols + 1) // 2
        if t and t % pairs and pairs - t % pairs >= 30:
            add(0, y)
            midpass += 1
    add(1, noisy(1, 0.001))

    for _ in range(args.jobs):
        slot = int(rng.choice([0, 0, 1, 2]))
        add(slot, noisy(slot, float(rng.choice(RATES))), erase_check=int(rng.random() < 0.3),
            gap=int(rng.integers(0, 160)), phase=1)

    # jobs in flight across a reset, then run again
    for _ in range(6):
        add(0, noisy(0, 0.002), phase=2)

    # Stripe members take their own generator, so the jobs above keep the pages of earlier runs.
    stripe_rng = np.random.default_rng(args.seed + 1)

    def stripe_noisy(slot, rate):
        matrix = matrices[SLOTS[slot][0]]
        word = encoder.encode(matrix, encoder.random_info(stripe_rng))
        return word ^ (stripe_rng.random((matrix.cols, LIFT)) < rate).astype(np.uint8)

    # member decodes: at the limit, converged, clean, erased and aborted
    add(0, stripe_noisy(0, 0.02), member=1)
    add(2, stripe_noisy(2, 0.02), member=1, crc_zero_page=1)
    add(0, stripe_noisy(0, 0.001), member=1)
    add(0, encoder.encode(m16, encoder.random_info(stripe_rng)), crc_zero_page=1)
    add(0, np.ones((m16.cols, LIFT), dtype=np.uint8), erase_check=1, member=1)
    add(0, stripe_noisy(0, 0.02), abort=ABORT_LATE, member=1)
    for job in jobs:
        if job["phase"] == 1 and stripe_rng.random() < 0.4:
            job["member"] = int(stripe_rng.integers(0, 2))
            job["crc_zero_page"] = int(stripe_rng.integers(0, 2))

    assert len(jobs) <= TAGS
    member_limits = 0

    with open(out / "jobs.txt", "w") as table, open(out / "planes.hex", "w") as planes, \
            open(out / "words.hex", "w") as words:
        table.write(f"{len(jobs):x} {ERASED_THRESHOLD:x}\n")
        for tag, job in enumerate(jobs):
            slot = job["slot"]
            matrix = matrices[SLOTS[slot][0]]
            abort_pass = [2 if job["abort"] == ABORT_LATE else 1] if job["abort"] else None
            result = bf.decode(matrix, job["y"], settings[slot], erase_check=job["erase_check"],
                               erased_threshold=ERASED_THRESHOLD, abort_pass=abort_pass).item()
            if job["abort"] == ABORT_LATE:
                plain = bf.decode(matrix, job["y"], settings[slot]).item()
                assert not plain.converged, "late abort needs a decode at the iteration limit"
            t = stop_slot(matrix, job["y"], settings[slot])
            if not (result.clean or result.erased or result.aborted):
                expected_iterations = -(-t // ((matrix.cols + 1) // 2))
                assert result.iterations == expected_iterations, (tag, t, result.iterations)
            drains = int(result.converged and not result.erased and not result.aborted)
            table.write(" ".join(f"{v:x}" for v in (
                tag, slot, job["erase_check"], job["abort"], job["gap"], job["phase"],
                result.converged, result.clean, result.erased, result.aborted, result.iterations,
                result.corrected_bits, result.syndrome_weight, result.ones, t, drains,
                job["member"], job["crc_zero_page"])) + "\n")
            member_limits += job["member"] and not (result.converged or result.erased or
                                                    result.aborted)
            for c in range(COLS_MAX):
                planes.write(hex_line(job["y"][c]) + "\n" if c < matrix.cols else "0" * 64 + "\n")
                words.write(hex_line(result.word[c]) + "\n" if c < matrix.cols else "0" * 64 + "\n")

    if member_limits < 2:
        sys.exit(f"gen_bf: {member_limits} members at the iteration limit, at least 2 needed")
    print(f"gen_bf: {len(jobs)} jobs, {member_limits} members at the iteration limit, in {out}")


if __name__ == "__main__":
    main()
