# =============================================================================
# crc.py : NR CRC polynomials, CB and TB checks
# =============================================================================

import numpy as np

# =============================================================================
# Polynomials (TS 38.212 section 5.1), without the leading term
# =============================================================================

POLYNOMIALS = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16":  (16, 0x1021),
}


def _byte_table(width, poly):
    table = np.zeros(256, dtype=np.int64)
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    for byte in range(256):
        state = byte << (width - 8)
        for _ in range(8):
            state = ((state << 1) ^ poly) if state & top else (state << 1)
            state &= mask
        table[byte] = state
    return table


_TABLES = {name: _byte_table(*spec) for name, spec in POLYNOMIALS.items()}


# =============================================================================
# Remainder and attach
# =============================================================================


def remainder(bits, kind):
    """Register state after a bit sequence: zero initial state, no inversion.

    This is the remainder of the sequence times x^L, so it is the parity of a
    message and zero for a message followed by its parity.
    """
    width, _ = POLYNOMIALS[kind]
    table = _TABLES[kind]
    bits = np.asarray(bits, dtype=np.uint8).ravel() & 1

    # Leading zeros leave a zero-state CRC unchanged, so pad in front to bytes.
    pad = (-len(bits)) % 8
    if pad:
        bits = np.concatenate([np.zeros(pad, dtype=np.uint8), bits])
    data = np.packbits(bits)
    mask = (1 << width) - 1
    state = 0
    shift = width - 8
    for byte in data.tolist():
        state = ((state << 8) & mask) ^ int(table[((state >> shift) ^ byte) & 0xFF])
    return state


def crc_bits(bits, kind):
    """Parity bits p0 .. p(L-1) of a sequence, first bit the MSB of the remainder."""
    width, _ = POLYNOMIALS[kind]
    value = remainder(bits, kind)
    return np.array([(value >> (width - 1 - i)) & 1 for i in range(width)], dtype=np.uint8)


def attach(bits, kind):
    bits = np.asarray(bits, dtype=np.uint8).ravel()
    return np.concatenate([bits, crc_bits(bits, kind)])


def check(bits, kind):
    """True when a sequence with its parity bits leaves a zero remainder."""
    return remainder(bits, kind) == 0


# =============================================================================
# TB and CB checks
# =============================================================================


def tb_crc_kind(tbs):
    return "24A" if tbs > 3824 else "16"


def tb_crc_length(tbs):
    return 24 if tbs > 3824 else 16


def cb_check(cb_bits, k_prime, c, tbs):
    """CB check over bits 0 .. K'-1: CRC24B, or the TB CRC when C = 1."""
    kind = "24B" if c > 1 else tb_crc_kind(tbs)
    return check(np.asarray(cb_bits).ravel()[:k_prime], kind)
