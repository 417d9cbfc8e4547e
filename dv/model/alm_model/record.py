# =============================================================================
# record.py : completion record bytes and status flags
# =============================================================================

from dataclasses import dataclass, field

# =============================================================================
# Status flags
# =============================================================================

TB_CRC_OK   = 1 << 0
PARAM_ERR   = 1 << 1
INPUT_SHORT = 1 << 2
INPUT_LONG  = 1 << 3
HARQ_RD_ERR = 1 << 4
HARQ_WR_ERR = 1 << 5
HARQ_LOST   = 1 << 6
OUT_WR_ERR  = 1 << 7
ABORTED     = 1 << 8
NEW_DATA    = 1 << 9
UCI_WR_ERR  = 1 << 10
TP_SAT      = 1 << 11

FLAG_NAMES = {
    TB_CRC_OK: "TB_CRC_OK", PARAM_ERR: "PARAM_ERR", INPUT_SHORT: "INPUT_SHORT",
    INPUT_LONG: "INPUT_LONG", HARQ_RD_ERR: "HARQ_RD_ERR", HARQ_WR_ERR: "HARQ_WR_ERR",
    HARQ_LOST: "HARQ_LOST", OUT_WR_ERR: "OUT_WR_ERR", ABORTED: "ABORTED",
    NEW_DATA: "NEW_DATA", UCI_WR_ERR: "UCI_WR_ERR", TP_SAT: "TP_SAT",
}

BEAT_BYTES = 32
CB_BASE    = 32
CB_ITERATIONS = 0x1F
CB_SKIPPED    = 0x40
CB_CRC_PASS   = 0x80


def flag_names(status):
    return [name for bit, name in FLAG_NAMES.items() if status & bit]


# =============================================================================
# Record
# =============================================================================


@dataclass
class CbStatus:
    iterations: int = 0
    skipped: bool = False
    crc_ok: bool = False

    def byte(self):
        return ((self.iterations & CB_ITERATIONS)
                | (CB_SKIPPED if self.skipped else 0)
                | (CB_CRC_PASS if self.crc_ok else 0))


@dataclass
class Record:
    status: int
    desc_index: int
    tbs: int
    user_tag: int
    cbs: list = field(default_factory=list)

    @property
    def c(self):
        return len(self.cbs)

    def beats(self):
        return -(-(CB_BASE + self.c) // BEAT_BYTES)

    def to_bytes(self):
        data = bytearray(self.beats() * BEAT_BYTES)
        data[0:2] = (self.status & 0xFFFF).to_bytes(2, "little")
        data[2:4] = (self.desc_index & 0xFFFF).to_bytes(2, "little")
        data[4] = self.c & 0xFF
        data[5] = sum(1 for cb in self.cbs if cb.crc_ok) & 0xFF
        data[6] = sum(1 for cb in self.cbs if cb.skipped) & 0xFF
        data[8:12] = (self.user_tag & 0xFFFFFFFF).to_bytes(4, "little")
        data[12:16] = (self.tbs & 0xFFFFFF).to_bytes(4, "little")
        for r, cb in enumerate(self.cbs):
            data[CB_BASE + r] = cb.byte()
        return bytes(data)


def parse(data):
    """Record fields from bytes, for messages and debug."""
    data = bytes(data)
    c = data[4]
    cbs = [CbStatus(b & CB_ITERATIONS, bool(b & CB_SKIPPED), bool(b & CB_CRC_PASS))
           for b in data[CB_BASE:CB_BASE + c]]
    return Record(status=int.from_bytes(data[0:2], "little"),
                  desc_index=int.from_bytes(data[2:4], "little"),
                  tbs=int.from_bytes(data[12:16], "little") & 0xFFFFFF,
                  user_tag=int.from_bytes(data[8:12], "little"), cbs=cbs)


def describe_difference(expected, seen):
    """Short text naming the first fields that differ between two records."""
    a, b = parse(expected), parse(seen)
    notes = []
    if a.status != b.status:
        notes.append(f"status {flag_names(a.status)} != {flag_names(b.status)}")
    for name in ("desc_index", "tbs", "user_tag", "c"):
        if getattr(a, name) != getattr(b, name):
            notes.append(f"{name} {getattr(a, name)} != {getattr(b, name)}")
    for r, (x, y) in enumerate(zip(a.cbs, b.cbs)):
        if x != y:
            notes.append(f"CB {r} {x} != {y}")
            break
    if not notes and bytes(expected) != bytes(seen):
        notes.append("padding or reserved bytes differ")
    return "; ".join(notes)
