import dataclasses

from .code import INFO_COLS
from .encoder import columns_to_bytes
from .stripe import crc_field_ok


@dataclasses.dataclass
class Verdict:
    syndrome_ok: bool
    crc_ok: bool
    info: bytes

    @property
    def ok(self):
        return self.syndrome_ok and self.crc_ok


def verify(matrix, word, crc_correction=0):
    """Syndrome recheck and CRC-32C of a decoded codeword [C, Z].

    crc_correction is XORed onto the computed CRC, K for a bound parity page with an even N.
    """
    syndrome_ok = not matrix.syndrome(word).any()
    info = columns_to_bytes(word[:INFO_COLS])
    return Verdict(syndrome_ok=syndrome_ok, crc_ok=crc_field_ok(info, crc_correction), info=info)
