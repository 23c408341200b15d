#!/usr/bin/env python3
"""Stimulus and expected files of the ugr_ms unit test, from the reference model.

usage: gen_ms.py OUT_DIR [--seed N]
"""

import argparse
import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from ugr_model import code, codegen, encoder, floor, ms  # noqa: E402
from ugr_model.pkg import const  # noqa: E402

LIFT = const("LIFT")
COLS_MAX = const("COLS_MAX")
INFO_COLS = const("INFO_COLS")
TAGS = const("NUM_TAGS")
SOFT_SLOTS = const("SOFT_SLOTS")
NO_ABORT = 0xFFFF

# phases of the bench, in order
PHASE_DIRECTED, PHASE_RANDOM, PHASE_ROWS, PHASE_HAZARD, PHASE_RATE, PHASE_RESET, PHASE_LIMIT = range(7)
RATE_JOBS = 8
LIMITS = (1, 62, 63)


def load_code(rows, rng):
    """Committed codes for 16 and 20 rows, otherwise the generator's row pattern with random shifts."""
    path = codegen.matrix_path(rows)
    if path.exists():
        return code.BaseMatrix.from_text(path.read_text())
    pattern = codegen._pattern(rows, rng)
    return code.BaseMatrix(np.where(pattern, rng.integers(0, LIFT, size=pattern.shape), code.EMPTY))


def chain_code(rng):
    """Short layers that share columns with their neighbours, so reads land inside the pipeline."""
    rows = 16
    cols = rows + INFO_COLS
    shifts = np.full((rows, cols), code.EMPTY)
    weight = np.zeros(cols, dtype=int)
    for r in range(rows):
        members = {2 * r, 2 * r + 1, 2 * ((r + 1) % rows), 2 * ((r + 1) % rows) + 1, 40 + r}
        for c in members:
            shifts[r, c] = int(rng.integers(0, LIFT))
            weight[c] += 1
    assert weight.max() <= 5
    return code.BaseMatrix(shifts)


def uneven_code(rng):
    """A long layer before two layers of one or two circulants, so phase 1 runs far ahead of phase 2."""
    rows = 16
    cols = rows + INFO_COLS
    shifts = np.full((rows, cols), code.EMPTY)
    for r in range(rows):
        if r % 3 == 0:
            members = rng.choice(cols, size=40, replace=False)
        else:
            members = rng.choice(cols, size=1 + r % 4 // 2, replace=False)
        for c in members:
            if (shifts[:, c] != code.EMPTY).sum() < 5:
                shifts[r, c] = int(rng.integers(0, LIFT))
    return code.BaseMatrix(shifts)


def layer_list(matrix, order="compile"):
    """Layer list entries as (circ0, circ1, layer, first, last), circ = (valid, col, shift).

    The compile order places the columns shared with the next layer first and those shared only
    with the previous layer last. The reverse order does the opposite, so reads wait for writes.
    """
    rows = matrix.rows
    members = [list(np.flatnonzero(matrix.shifts[r] != code.EMPTY)) for r in range(rows)]
    entries = []
    for r in range(rows):
        following = set(members[(r + 1) % rows])
        preceding = set(members[(r - 1) % rows])
        first = [c for c in members[r] if c in following]
        middle = [c for c in members[r] if c not in following and c not in preceding]
        last = [c for c in members[r] if c in preceding and c not in following]
        if order == "reverse":
            first, last = last, first
        groups = (first, middle, last)
        even = [[c for c in g if c % 2 == 0] for g in groups]
        odd = [[c for c in g if c % 2 == 1] for g in groups]
        slots = max(sum(map(len, even)), sum(map(len, odd)))

        def place(parts):
            spots = [None] * slots
            k = 0
            for c in parts[0] + parts[1]:
                spots[k] = c
                k += 1
            k = slots - len(parts[2])
            for c in parts[2]:
                spots[k] = c
                k += 1
            return spots

        evens, odds = place(even), place(odd)
        for k in range(slots):
            circ = []
            for c in (evens[k], odds[k]):
                circ.append((0, 0, 0) if c is None else (1, int(c), int(matrix.shifts[r, c])))
            entries.append((circ[0], circ[1], r, int(k == 0), int(k == slots - 1)))
    return entries


def entry_word(entry):
    circ0, circ1, layer, first, last = entry
    word = 0
    for valid, col, shift in (circ1, circ0):
        word = (word << 17) | (valid << 16) | (col << 8) | shift
    return (((word << 5) | layer) << 2) | (first << 1) | last


def hex_lanes(values, width):
    value = 0
    for lane in range(LIFT - 1, -1, -1):
        value = (value << width) | (int(values[lane]) & ((1 << width) - 1))
    return f"{value:0{LIFT * width // 4}x}"


class Channel:
    """Soft pages of a codeword: hard bit h, region {h, d} and its LLR, or a quantized LLR."""

    ROWS = ((12, 6, 3, 1, -12, -6, -3, -1), (15, 9, 4, 0, -16, -9, -4, -1))

    def __init__(self, rng):
        self.rng = rng

    def page(self, word, sigma, kind):
        y = (1.0 - 2.0 * word) + sigma * self.rng.standard_normal(word.shape)
        hard = (y < 0).astype(np.uint8)
        if kind == "quantized":
            llr = np.clip(np.round(y * 8), -16, 15).astype(np.int64)
        else:
            magnitude = np.abs(y)
            d = np.select([magnitude < 0.15, magnitude < 0.35, magnitude < 0.6], [3, 2, 1], 0)
            row = np.array(self.ROWS[kind == "strong"])
            llr = row[hard * 4 + d]
        return llr, hard


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=0x3511)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    channel = Channel(rng)

    matrices = {rows: load_code(rows, rng) for rows in range(16, 21)}
    matrices["chain"] = chain_code(rng)
    matrices["uneven"] = uneven_code(rng)

    # configs: code, list order and decoder settings, each with its own list
    configs = []

    def config(name, key, order, offset, limit, fixed):
        configs.append(dict(name=name, key=key, order=order,
                            settings=ms.MsSettings(offset=offset, iter_limit=limit, fixed=fixed)))
        return len(configs) - 1

    early = config("default early stop", 16, "compile", 1, 10, False)
    fixed = config("default fixed", 16, "compile", 1, 10, True)
    wide = config("default offset 2", 16, "compile", 2, 15, False)
    rows_cfg = {rows: config(f"{rows} rows", rows, "compile", offset, 10, rows % 2 == 0)
                for rows, offset in ((17, 0), (18, 1), (19, 3), (20, 7))}
    chain = config("chained layers", "chain", "compile", 1, 6, True)
    reverse = config("reverse order", 16, "reverse", 1, 10, False)
    uneven = config("uneven layers", "uneven", "compile", 1, 8, False)
    limit_cfgs = [config(f"limit {limit}{' fixed' if fixed else ''}", 16, "compile", 1, limit, fixed)
                  for limit in LIMITS for fixed in (False, True)]
    for item in configs:
        assert not item["settings"].errors()

    # configs of one code and order share a list
    lists = []
    placed = {}
    with open(out / "configs.txt", "w") as table:
        table.write(f"{len(configs):x}\n")
        for index, item in enumerate(configs):
            matrix = matrices[item["key"]]
            entries = layer_list(matrix, item["order"])
            place = (item["key"], item["order"])
            if place not in placed:
                placed[place] = len(lists)
                lists.extend(entries)
            item["base"] = placed[place]
            settings = item["settings"]
            table.write(" ".join(f"{v:x}" for v in (
                index, matrix.rows, matrix.cols, len(entries), item["base"], settings.offset,
                settings.iter_limit, int(settings.fixed))) + "\n")
    with open(out / "lists.hex", "w") as handle:
        for entry in lists:
            handle.write(f"{entry_word(entry):011x}\n")

    # jobs; slots name the code slot of each phase's configs
    jobs = []

    def add(phase, cfg, sigma, kind="regions", abort=None, gap=0, word=True):
        matrix = matrices[configs[cfg]["key"]]
        if word and configs[cfg]["key"] in range(16, 21):
            codeword = encoder.encode(matrix, encoder.random_info(rng))
        else:
            codeword = np.zeros((matrix.cols, LIFT), dtype=np.uint8)
        llr, hard = channel.page(codeword, sigma, kind)
        jobs.append(dict(phase=phase, cfg=cfg, llr=llr, hard=hard, abort=abort, gap=gap))
        return len(jobs) - 1

    # directed: clean, aborts before, inside and at the end of a clean iteration
    add(PHASE_DIRECTED, early, 0.35)
    add(PHASE_DIRECTED, early, 0.35, kind="strong")
    add(PHASE_DIRECTED, early, 0.42, abort=0)
    add(PHASE_DIRECTED, early, 0.55, abort=5)
    add(PHASE_DIRECTED, fixed, 0.55, abort=16 * 3 + 7)
    converging = add(PHASE_DIRECTED, early, 0.40)
    fixed_converging = add(PHASE_DIRECTED, fixed, 0.40)
    add(PHASE_DIRECTED, early, 0.55)

    # a codeword that a magnitude cap of 15 lost to posterior saturation
    _, floor_hard, floor_llr = floor.regression_codeword(matrices[16])
    jobs.append(dict(phase=PHASE_DIRECTED, cfg=early, llr=floor_llr, hard=floor_hard, abort=None,
                     gap=0))
    saturating = len(jobs) - 1

    # random rates and modes, back to back with random gaps
    for _ in range(24):
        cfg = int(rng.choice([early, early, fixed, wide]))
        add(PHASE_RANDOM, cfg, float(rng.choice([0.3, 0.38, 0.42, 0.45, 0.5])),
            kind=str(rng.choice(["regions", "strong", "quantized"])), gap=int(rng.integers(0, 400)))

    # every other row count
    for rows in (17, 18, 19, 20):
        for sigma in (0.36, 0.42, 0.48):
            add(PHASE_ROWS, rows_cfg[rows], sigma, kind="quantized", gap=int(rng.integers(0, 50)))

    # hazards: short shared layers and the reverse order
    for sigma in (0.4, 0.6, 0.9):
        add(PHASE_HAZARD, chain, sigma, kind="quantized")
    for sigma in (0.38, 0.45):
        add(PHASE_HAZARD, reverse, sigma)
    for sigma in (0.3, 0.5, 0.8):
        add(PHASE_HAZARD, uneven, sigma, kind="quantized")

    # throughput at a fixed 10 iterations, back to back
    for _ in range(RATE_JOBS):
        add(PHASE_RATE, fixed, 0.42)

    # jobs across a reset in mid-traffic, then run again
    for _ in range(3):
        add(PHASE_RESET, early, 0.45)

    # every limit in both modes, on a codeword that converges and on one that cannot
    for cfg in limit_cfgs:
        add(PHASE_LIMIT, cfg, 0.40)
        add(PHASE_LIMIT, cfg, 1.2)

    # expected results, one model call per config
    results = [None] * len(jobs)
    for cfg, item in enumerate(configs):
        picked = [j for j, job in enumerate(jobs) if job["cfg"] == cfg]
        if not picked:
            continue
        matrix = matrices[item["key"]]
        batch = ms.decode_batch(matrix, np.array([jobs[j]["llr"] for j in picked]), item["settings"],
                                np.array([jobs[j]["hard"] for j in picked]),
                                abort_before_layer=[jobs[j]["abort"] for j in picked])
        for j, result in zip(picked, batch):
            results[j] = result

    # an abort seen where the clean iteration ends loses to convergence, in both modes
    rows16 = matrices[16].rows
    for j, cfg in ((converging, early), (fixed_converging, fixed)):
        jobs[j]["abort"] = results[j].iterations * rows16 if cfg == early else 2 * rows16
        results[j] = ms.decode(matrices[16], jobs[j]["llr"], configs[cfg]["settings"],
                               jobs[j]["hard"], abort_before_layer=jobs[j]["abort"])
    assert results[converging].converged and not results[converging].aborted
    assert results[fixed_converging].aborted
    assert results[saturating].converged

    # the bench must see decodes that run the whole limit in both modes
    for cfg in limit_cfgs:
        limit = configs[cfg]["settings"].iter_limit
        picked = [results[j] for j, job in enumerate(jobs) if job["cfg"] == cfg]
        if not any(r.iterations == limit and not r.converged for r in picked):
            sys.exit(f"gen_ms: no unconverged decode at limit {limit} in config {cfg}")

    # drain-always decodes with stripe flags and an assist, chosen by index to leave the draws
    # above unchanged
    for j, job in enumerate(jobs):
        job["drain_always"] = int(j % 3 != 2)
        job["stripe"] = j % 4
        job["assist"] = (1 << 4) | ((j >> 1) % 4 << 2) | (j >> 3) % 4 if j % 5 else 0
    unconverged_drains = [j for j, (job, result) in enumerate(zip(jobs, results))
                          if job["drain_always"] and not result.converged and not result.aborted]
    aborted_always = [j for j, (job, result) in enumerate(zip(jobs, results))
                      if job["drain_always"] and result.aborted]
    if len(unconverged_drains) < 2 or not aborted_always:
        sys.exit(f"gen_ms: {len(unconverged_drains)} unconverged drains and "
                 f"{len(aborted_always)} aborted drain-always jobs")

    with open(out / "jobs.txt", "w") as table, open(out / "llr.hex", "w") as llr_file, \
            open(out / "hard.hex", "w") as hard_file, open(out / "words.hex", "w") as words_file:
        table.write(f"{len(jobs):x}\n")
        for j, (job, result) in enumerate(zip(jobs, results)):
            drains = int((result.converged or job["drain_always"]) and not result.aborted)
            abort = NO_ABORT if job["abort"] is None else job["abort"]
            table.write(" ".join(f"{v:x}" for v in (
                j, job["phase"], job["cfg"], j % TAGS, j % SOFT_SLOTS, job["gap"], abort,
                int(result.converged), int(result.aborted), result.iterations,
                result.corrected_bits, drains, job["drain_always"], job["stripe"],
                job["assist"])) + "\n")
            cols = job["llr"].shape[0]
            for c in range(COLS_MAX):
                inside = c < cols
                llr_file.write(hex_lanes(job["llr"][c] if inside else np.zeros(LIFT), 5) + "\n")
                hard_file.write(hex_lanes(job["hard"][c] if inside else np.zeros(LIFT), 1) + "\n")
                words_file.write(hex_lanes(result.word[c] if inside else np.zeros(LIFT), 1) + "\n")

    converged = sum(r.converged for r in results)
    print(f"gen_ms: {len(jobs)} jobs ({converged} converge, {len(unconverged_drains)} unconverged "
          f"drains), {len(configs)} configs in {out}")


if __name__ == "__main__":
    main()
