import dataclasses

from .code import INFO_COLS
from .encoder import columns_to_bytes, crc_ok


@dataclasses.dataclass
class Verdict:
    syndrome_ok: bool
    crc_ok: bool
    info: bytes

    @property
    def ok(self):
        return self.syndrome_ok and self.crc_ok


def verify(matrix, word):
    """Syndrome recheck and CRC-32C of a decoded codeword [C, Z]."""
    syndrome_ok = not matrix.syndrome(word).any()
    info = columns_to_bytes(word[:INFO_COLS])
    return Verdict(syndrome_ok=syndrome_ok, crc_ok=crc_ok(info), info=info)
