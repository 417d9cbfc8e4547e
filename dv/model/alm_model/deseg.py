# =============================================================================
# deseg.py : CB desegmentation, TB CRC and payload bytes
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import crc


@dataclass
class Payload:
    data_bits: np.ndarray   # C * (K' - L) bits, TB CRC included
    tb_crc_ok: bool
    payload: bytes          # TBS / 8 bytes, first bit in the MSB


def cb_data_bits(hard, k_prime, c):
    """Data bits of one CB: bits 0 .. K'-L-1, dropping CB CRC and fillers."""
    length = k_prime - (24 if c > 1 else 0)
    return np.asarray(hard, dtype=np.uint8).ravel()[:length] & 1


def desegment(cb_hard, tbs, k_prime, skipped=None):
    """Join the CBs, check the TB CRC and pack the payload.

    cb_hard holds one hard-decision array per CB (at least K' bits each, in
    codeword order). A skipped CB contributes zero bits and fails the TB CRC.
    """
    c = len(cb_hard)
    skipped = [False] * c if skipped is None else list(skipped)
    parts = []
    for hard, skip in zip(cb_hard, skipped):
        bits = cb_data_bits(hard, k_prime, c)
        parts.append(np.zeros_like(bits) if skip else bits)
    data = np.concatenate(parts) if parts else np.zeros(0, dtype=np.uint8)
    tb_length = crc.tb_crc_length(tbs)
    if len(data) != tbs + tb_length:
        raise ValueError(f"{len(data)} data bits for TBS {tbs} with a {tb_length}-bit CRC")
    tb_ok = (not any(skipped)) and crc.check(data, crc.tb_crc_kind(tbs))
    return Payload(data, bool(tb_ok), pack_bytes(data[:tbs]))


def pack_bytes(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    if len(bits) % 8:
        raise ValueError("payload is not a whole number of bytes")
    return np.packbits(bits).tobytes()


def unpack_bytes(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))
