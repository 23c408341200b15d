import argparse
import pathlib
import sys

import numpy as np

from .code import EMPTY, INFO_COLS, LIFT, BaseMatrix, gf2_rank
from .pkg import const

REPO = pathlib.Path(__file__).resolve().parents[3]
ROM_PATH = REPO / "rtl" / "ugr_code_rom.sv"
CASES = REPO / "dv" / "tests" / "cases"

INFO_WEIGHT = 5
PARITY_WEIGHT = 5
CANDIDATES = 4096
SWEEPS = 24
FOUR_CYCLE_COST = 1 << 40
SEEDS = {16: 0x5547_5216, 20: 0x5547_5220}


def matrix_path(rows):
    return CASES / f"code_r{rows}.txt"


def _pattern(rows, rng):
    cols = rows + INFO_COLS
    pattern = np.zeros((rows, cols), dtype=bool)

    # parity part, a circulant pattern of odd weight that is invertible
    while True:
        steps = np.concatenate(([0], rng.choice(np.arange(1, rows), PARITY_WEIGHT - 1,
                                                replace=False)))
        parity = np.zeros((rows, rows), dtype=bool)
        for j in range(rows):
            parity[(j + steps) % rows, j] = True
        if gf2_rank(parity) == rows:
            break
    pattern[:, INFO_COLS:] = parity

    # information columns, balancing row weights and row-pair overlaps
    pairs = parity.astype(np.int64) @ parity.T.astype(np.int64)
    for c in range(INFO_COLS):
        chosen = []
        for _ in range(INFO_WEIGHT):
            weight = pattern.sum(axis=1)
            cost = weight * 1000 + pairs[:, chosen].sum(axis=1) * 10 + rng.random(rows)
            cost[chosen] = np.inf
            chosen.append(int(np.argmin(cost)))
        pattern[chosen, c] = True
        for a in chosen:
            for b in chosen:
                if a != b:
                    pairs[a, b] += 1
    return pattern


def _pair_differences(shifts, diff, c, sign):
    members = np.flatnonzero(shifts[:, c] != EMPTY)
    for a in members:
        for b in members:
            if a != b:
                diff[a, b, (shifts[a, c] - shifts[b, c]) % LIFT] += sign


def _paths(diff):
    # paths b -> e -> a through two columns, counted by their summed shift difference
    spectrum = np.fft.fft(diff, axis=2)
    return np.rint(np.fft.ifft(np.einsum("bek,eak->bak", spectrum, spectrum),
                               axis=2).real).astype(np.int64)


def _cycle_cost(diff, paths, members, candidates):
    """6-cycles that each candidate shift set closes, or a huge cost for a 4-cycle."""
    fours = np.zeros(len(candidates), dtype=np.int64)
    sixes = np.zeros(len(candidates), dtype=np.int64)
    for i, a in enumerate(members):
        for j, b in enumerate(members):
            if a == b:
                continue
            value = (candidates[:, i] - candidates[:, j]) % LIFT
            fours += diff[a, b, value]
            sixes += paths[b, a, (-value) % LIFT]
    return np.where(fours > 0, FOUR_CYCLE_COST, sixes)


def _shifts(pattern, rng):
    rows, cols = pattern.shape
    shifts = np.full((rows, cols), EMPTY, dtype=np.int64)

    # diff[a, b, v] counts placed columns holding rows a and b with s(a) - s(b) = v
    diff = np.zeros((rows, rows, LIFT), dtype=np.int64)

    # greedy placement from random candidates
    for c in list(range(INFO_COLS, cols)) + list(range(INFO_COLS)):
        members = np.flatnonzero(pattern[:, c])
        candidates = rng.integers(0, LIFT, size=(CANDIDATES, len(members)))
        cost = _cycle_cost(diff, _paths(diff), members, candidates)
        shifts[members, c] = candidates[int(np.argmin(cost))]
        _pair_differences(shifts, diff, c, 1)

    # coordinate descent, one shift of one column at a time over all values
    best = None
    for _ in range(SWEEPS):
        for c in rng.permutation(cols):
            _pair_differences(shifts, diff, c, -1)
            members = np.flatnonzero(pattern[:, c])
            paths = _paths(diff)
            current = shifts[members, c].copy()
            for i in range(1, len(members)):
                candidates = np.tile(current, (LIFT, 1))
                candidates[:, i] = np.arange(LIFT)
                cost = _cycle_cost(diff, paths, members, candidates)
                current[i] = rng.choice(np.flatnonzero(cost == cost.min()))
            shifts[members, c] = current
            _pair_differences(shifts, diff, c, 1)
        count = six_cycles(BaseMatrix(shifts))
        if count == 0 or count == best:
            break
        best = count

    matrix = BaseMatrix(shifts)
    if matrix.four_cycles():
        raise ValueError("no shift set without 4-cycles")
    return shifts


def generate(rows):
    rng = np.random.default_rng(SEEDS[rows])
    pattern = _pattern(rows, rng)
    return BaseMatrix(_shifts(pattern, rng))


def six_cycles(matrix):
    """Number of 6-cycles of the lifted graph, divided by Z."""
    diff = np.zeros((matrix.rows, matrix.rows, LIFT), dtype=np.int64)
    for c in range(matrix.cols):
        _pair_differences(matrix.shifts, diff, c, 1)
    paths = _paths(diff)
    total = 0
    for column in matrix.columns:
        # a path that returns through the column itself always closes, so it is not a cycle
        total -= len(column) * (len(column) - 1) * (len(column) - 2)
        for a, sa in column:
            for b, sb in column:
                if a != b:
                    total += paths[b, a, (sb - sa) % LIFT]
    return int(total) // 6


def rom_text(matrix):
    row_w = const("ROW_W")
    col_w = const("COL_W")
    shift_w = const("SHIFT_W")
    lines = [
        "// generated by ugr_model.codegen from the default base matrix, do not edit",
        "module ugr_code_rom (",
        "    input  logic                 [ugr_pkg::ROW_W-1:0] rom_row,",
        "    input  logic                 [ugr_pkg::COL_W-1:0] rom_col,",
        "    output ugr_pkg::circ_entry_t                      rom_entry",
        ");",
        "",
        "  logic [ugr_pkg::ROW_W+ugr_pkg::COL_W-1:0] rom_index;",
        "",
        "  assign rom_index = {rom_row, rom_col};",
        "",
        "  always_comb begin",
        "    case (rom_index)",
    ]
    for r in range(matrix.rows):
        for c in range(matrix.cols):
            shift = int(matrix.shifts[r, c])
            if shift != EMPTY:
                index = (r << col_w) | c
                lines.append(f"      {row_w + col_w}'h{index:04x}: "
                             f"rom_entry = '{{valid: 1'b1, shift: {shift_w}'d{shift}}};")
    lines += [
        "      default:  rom_entry = '0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def outputs():
    matrices = {rows: generate(rows) for rows in SEEDS}
    files = {matrix_path(rows): matrix.to_text() for rows, matrix in matrices.items()}
    files[ROM_PATH] = rom_text(matrices[const("ROWS_DEFAULT")])
    return files


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Write the base matrices and the constant table of the default code.")
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args(argv)
    stale = []
    for path, text in outputs().items():
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(path.name)
        else:
            path.write_text(text)
    if stale:
        print("stale: " + " ".join(stale), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
