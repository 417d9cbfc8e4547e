# =============================================================================
# sb_reference.py : soft-buffer codes and line packing, from the specification
# =============================================================================

LANES = 32
BEAT_BYTES = 32
LLR_LIMIT = 127

# SB_FMT to stored bits per LLR
FORMAT_BITS = {0: 8, 1: 6, 2: 4}


def code(value, bits, shift):
    """Stored code of a saturated value in [-127, 127]."""
    if bits == 8:
        return value
    half = (1 << (shift - 1)) if shift else 0
    magnitude = min((abs(value) + half) >> shift, (1 << (bits - 1)) - 1)
    return -magnitude if value < 0 else magnitude


def read_back(stored, bits, shift):
    """Value of a stored code as FILL sees it."""
    if bits == 8:
        return stored
    magnitude = min(abs(stored) << shift, LLR_LIMIT)
    return -magnitude if stored < 0 else magnitude


def to_signed(field, bits):
    return field - (1 << bits) if field >> (bits - 1) else field


def line_bytes(values, bits, shift):
    """One line as stored: lane j in bits b*j .. b*j + b - 1, little-endian."""
    word = 0
    for lane, value in enumerate(values):
        word |= (code(value, bits, shift) & ((1 << bits) - 1)) << (bits * lane)
    return word.to_bytes(4 * bits, "little")


def beat_count(lines, bits):
    """Beats of a CB: ceil(4b * K / 32)."""
    return (4 * bits * lines + BEAT_BYTES - 1) // BEAT_BYTES


def pack(lines, bits, shift, pad=None):
    """Beats of a CB as integers. Bytes past the last line are zero, or taken
    from pad (a random.Random) to stand for whatever memory holds there."""
    data = b"".join(line_bytes(values, bits, shift) for values in lines)
    tail = -len(data) % BEAT_BYTES
    data += bytes(pad.getrandbits(8) for _ in range(tail)) if pad else bytes(tail)
    return [int.from_bytes(data[i:i + BEAT_BYTES], "little")
            for i in range(0, len(data), BEAT_BYTES)]


def unpack(beats, count, bits, shift):
    """Read-back lines of a CB from its beats."""
    data = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)
    size = 4 * bits
    lines = []
    for index in range(count):
        word = int.from_bytes(data[index * size:(index + 1) * size], "little")
        fields = [(word >> (bits * lane)) & ((1 << bits) - 1) for lane in range(LANES)]
        lines.append([read_back(to_signed(field, bits), bits, shift) for field in fields])
    return lines


def round_trip(values, bits, shift):
    return [read_back(code(value, bits, shift), bits, shift) for value in values]


def line_word(values):
    """32 signed 8-bit values as the 256-bit line vector, lane j in bits 8j+7:8j."""
    word = 0
    for lane, value in enumerate(values):
        word |= (value & 0xFF) << (8 * lane)
    return word


def line_values(word):
    return [to_signed((word >> (8 * lane)) & 0xFF, 8) for lane in range(LANES)]


def completing_line(beat, lines, bits):
    """Index of the line whose arrival completes a beat of the CB."""
    end = BEAT_BYTES * (beat + 1)
    return min(lines - 1, (end + 4 * bits - 1) // (4 * bits) - 1)
