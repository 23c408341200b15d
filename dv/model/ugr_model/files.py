import numpy as np

from .cells import WL_CELLS
from .pkg import const

NUM_CHANS = const("NUM_CHANS")
AXI_BYTES = const("AXI_DATA_W") // 8
IMAGE_WORDS = const("INFO_COLS") * const("LIFT") // 8 // AXI_BYTES
NO_IMAGE = 0xFFFFFFFF
REQ_AFTER_PREVIOUS = 0x02
CARE_ALL = 0xFF
CARE_STATUS = 0x01
CARE_CORRECTED = 0x02
CARE_ITERATIONS = 0x04
CARE_EPOCH = 0x20
CARE_FLAGS = 0x40
CARE_DATA = 0x80
# steps, offsets and flags of an aborted job depend on when the abort came
CARE_ABORTED = CARE_STATUS | CARE_CORRECTED | CARE_ITERATIONS | CARE_EPOCH | CARE_DATA

_HEX16_LINES = np.frombuffer("".join(f"{value:04x}\n" for value in range(1 << 16)).encode(),
                             dtype=np.uint8).reshape(-1, 5)


def write_array(path_idx, path_hex, wordlines):
    """wordlines: list of ((die, plane, block, wl), voltages[WL_CELLS])."""
    with open(path_idx, "w") as index:
        index.write(f"{len(wordlines):x}\n")
        for (die, plane, block, wl), _ in wordlines:
            index.write(f"{die:x} {plane:x} {block:03x} {wl:03x}\n")
    with open(path_hex, "wb") as data:
        for _, voltages in wordlines:
            assert len(voltages) == WL_CELLS
            words = np.asarray(voltages, dtype=np.int16).view(np.uint16)
            data.write(_HEX16_LINES[words].tobytes())


def read_array(path_idx, path_hex):
    with open(path_idx) as index:
        count = int(index.readline(), 16)
        keys = [tuple(int(item, 16) for item in index.readline().split()) for _ in range(count)]
    words = np.loadtxt(path_hex, dtype=str, ndmin=1) if count else np.array([], dtype=str)
    values = np.array([int(word, 16) for word in words], dtype=np.uint16).view(np.int16)
    return {key: values[i * WL_CELLS:(i + 1) * WL_CELLS] for i, key in enumerate(keys)}


def request_line(gap, request, flags=0):
    return (f"{gap:x} {request.tag:02x} {request.die:x} {request.plane:x} {request.block:03x} "
            f"{request.page:03x} {request.ptype:x} {request.bucket:x} {flags:02x} "
            f"{request.stripe.value():02x}")


def script_line(op):
    code, a, b, c = op
    return f"{code} {a:x} {b:x} {c:x}"


def completion_line(chan, index, completion, image, care=CARE_ALL):
    offsets = " ".join(f"{offset & 0xFF:02x}" for offset in completion.final_offsets)
    return (f"{chan:x} {index:x} {completion.tag:02x} {int(completion.status):x} "
            f"{completion.corrected_bits:04x} {completion.iterations:02x} {completion.steps:02x} "
            f"{offsets} {completion.epoch:04x} {completion.flags:x} {image:08x} {care:02x}")


def read_lines(chan, index, epoch, stages):
    """Offsets of every read of a job, stage H first, failed reads included."""
    lines = []
    for number, (_, offsets, _) in enumerate(stages):
        text = " ".join(f"{offset & 0xFF:02x}" for offset in offsets)
        lines.append(f"{chan:x} {index:x} {epoch:04x} {number:02x} {text}")
    return lines


def image_lines(info):
    """129 words of 256 bits, byte lane b of word w is information byte 32w + b."""
    assert len(info) == IMAGE_WORDS * AXI_BYTES
    return [bytes(reversed(info[w * AXI_BYTES:(w + 1) * AXI_BYTES])).hex()
            for w in range(IMAGE_WORDS)]


def write_lines(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line + "\n")


def stats_lines(stats):
    """One line per die: the die and its counters."""
    return [" ".join([f"{die:x}"] + [f"{value:x}" for value in stats.counters(die)])
            for die in range(len(stats.values))]
