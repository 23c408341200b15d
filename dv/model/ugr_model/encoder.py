import numpy as np

from .code import INFO_COLS, LIFT, solve_parity
from .crc import crc32c
from .pkg import const

USER_BYTES = const("USER_COLS") * LIFT // 8
INFO_BYTES = INFO_COLS * LIFT // 8
CRC_BYTES = const("CRC_W") // 8
CRC_OFFSET = INFO_BYTES - CRC_BYTES


def with_crc(payload):
    """Information bytes from the first 4,124 bytes, CRC-32C appended little-endian."""
    payload = bytes(payload)
    assert len(payload) == CRC_OFFSET
    return payload + crc32c(payload).to_bytes(CRC_BYTES, "little")


def crc_ok(info):
    info = bytes(info)
    return crc32c(info[:CRC_OFFSET]) == int.from_bytes(info[CRC_OFFSET:], "little")


def bytes_to_columns(data, cols):
    """Bytes to columns of lanes, bit 8b + k is bit k of byte b."""
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    return bits.reshape(cols, LIFT)


def columns_to_bytes(columns):
    return np.packbits(np.asarray(columns, dtype=np.uint8).reshape(-1), bitorder="little").tobytes()


def encode(matrix, info):
    """Systematic codeword [C, Z] from 4,128 information bytes."""
    info_cols = bytes_to_columns(info, INFO_COLS)
    word = np.zeros((matrix.cols, LIFT), dtype=np.uint8)
    word[:INFO_COLS] = info_cols

    # parity = inverse(H_p) x syndrome of the information part
    word[INFO_COLS:] = solve_parity(matrix, matrix.syndrome(word))
    return word


def random_info(rng, good_crc=True):
    payload = rng.integers(0, 256, size=CRC_OFFSET, dtype=np.uint8).tobytes()
    info = with_crc(payload)
    if not good_crc:
        info = info[:CRC_OFFSET] + bytes(b ^ 0xFF for b in info[CRC_OFFSET:])
    return info
