import numpy as np
import pytest

from ugr_model import encoder
from ugr_model.case import load_matrix
from ugr_model.crc import crc32c


def test_crc_check_value():
    assert crc32c(b"123456789") == 0xE3069283


def test_crc_stored_little_endian():
    info = encoder.with_crc(bytes(range(256)) * 16 + bytes(28))
    assert len(info) == 4128
    assert int.from_bytes(info[4124:], "little") == crc32c(info[:4124])
    assert encoder.crc_ok(info)
    assert not encoder.crc_ok(info[:100] + bytes([info[100] ^ 1]) + info[101:])


@pytest.mark.parametrize("rows", [16, 20])
def test_encoder_zero_syndrome(rows):
    matrix = load_matrix(f"code_r{rows}.txt")
    rng = np.random.default_rng(rows)
    for _ in range(3):
        info = encoder.random_info(rng)
        word = encoder.encode(matrix, info)
        assert word.shape == (matrix.cols, 256)
        assert not matrix.syndrome(word).any()
        assert encoder.columns_to_bytes(word[:129]) == info


def test_bit_order():
    info = bytearray(4128)
    info[33] = 0b0000_0100
    columns = encoder.bytes_to_columns(bytes(info), 129)

    # byte 33 bit 2 is codeword bit 266, lane 10 of column 1
    assert np.argwhere(columns).tolist() == [[1, 10]]
