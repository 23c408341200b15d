"""Usage: selftest_case.py OUT_DIR [SEED]. Pages sensed by the reference model for tb_selftest."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from ugr_model import cells  # noqa: E402
from ugr_model.pkg import const  # noqa: E402

WORDLINES = ((0, 0, 5, 1), (3, 1, 4095, 1023), (7, 3, 100, 0))
READS = 24
COLS = const("ROWS_DEFAULT") + const("INFO_COLS")
LIFT = const("LIFT")
BEAT_BITS = const("SENSE_DATA_W")


def main():
    out = pathlib.Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    out.mkdir(parents=True, exist_ok=True)

    # voltages over every state, so that every level and offset matters
    voltages = rng.integers(-160, 1060, size=(len(WORDLINES), cells.WL_CELLS))
    with open(out / "array0.idx", "w") as index:
        index.write(f"{len(WORDLINES):x}\n")
        for die, plane, block, wordline in WORDLINES:
            index.write(f"{die:x} {plane:x} {block:x} {wordline:x}\n")
    with open(out / "array0.hex", "w") as array:
        for row in voltages:
            array.write("\n".join(f"{int(v) & 0xFFFF:04x}" for v in row) + "\n")

    with open(out / "sense.txt", "w") as sense:
        sense.write(f"{READS:x}\n")
        for _ in range(READS):
            line = int(rng.integers(len(WORDLINES)))
            die, plane, block, wordline = WORDLINES[line]
            ptype = int(rng.integers(4))
            page = wordline * 4 + ptype
            offsets = [int(v) for v in rng.integers(-128, 128, size=4)]
            strobes = int(rng.choice([1, 2, 4, 6]))
            step = int(rng.choice([0, 3, 40, 200])) if strobes > 1 else 0
            fields = [die, plane, block, page, ptype] + [v & 0xFF for v in offsets] + [strobes, step]
            sense.write(" ".join(f"{v:x}" for v in fields) + "\n")
            for bits in cells.sense_read(voltages[line, :COLS * LIFT], ptype, offsets, strobes, step):
                for beat in bits.reshape(-1, BEAT_BITS):
                    value = int(np.packbits(beat, bitorder="little")[::-1].tobytes().hex(), 16)
                    sense.write(f"{value:016x}\n")


if __name__ == "__main__":
    main()
