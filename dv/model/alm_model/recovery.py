# =============================================================================
# recovery.py : legal outcomes of aborted and failed jobs
# =============================================================================

import numpy as np

from . import deseg, record
from .top import SparseMemory

LINE = 32

# =============================================================================
# AXI responses
# =============================================================================

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
RESPONSES = (OKAY, EXOKAY, SLVERR, DECERR)


def response_error(resp):
    """A read or write response is an error when its bit 1 is set (SLVERR, DECERR)."""
    return bool(resp & 2)


def burst_error(responses):
    """A read burst is an error when any of its beats is."""
    return any(response_error(resp) for resp in responses)

# =============================================================================
# Soft-buffer reference
# =============================================================================


class TrackedMemory(SparseMemory):
    """Model memory whose 32-byte lines may each hold one alternative value.

    A line that an aborted or failed write-back may or may not have reached
    keeps the model's value and records the other in alternatives. A later
    model write of the line settles it.
    """

    def __init__(self):
        super().__init__()
        self.alternatives = {}

    def write(self, address, data):
        data = bytes(data)
        super().write(address, data)
        end = address + len(data)
        first = address - address % LINE
        for line in range(first, end, LINE):
            other = self.alternatives.pop(line, None)
            if other is None or (address <= line and line + LINE <= end):
                continue
            # a line written in part keeps its alternative for the other bytes
            low, high = max(address, line) - line, min(end, line + LINE) - line
            other = other[:low] + data[line + low - address:line + high - address] + other[high:]
            if other != self.read(line, LINE):
                self.alternatives[line] = other

    def allow(self, address, data):
        """Let every line of [address, address + len(data)) also hold data.

        A range that ends inside a line leaves the rest of that line as it is,
        as a partial last beat does. Address is line aligned.
        """
        data = bytes(data)
        for offset in range(0, len(data), LINE):
            line = address + offset
            current = self.read(line, LINE)
            other = data[offset:offset + LINE]
            other += current[len(other):]
            if current != other:
                self.alternatives[line] = other

    def differences(self, other_pages, start, end, limit=4):
        """Lines in [start, end) where another page store differs from this one.

        other_pages maps 4 KB-aligned addresses to pages, as the AXI memory
        model keeps them. Pages absent from both stores are zero in both.
        """
        pages = {page * self.PAGE for page in self.pages} | set(other_pages)
        found = []
        for base in sorted(p for p in pages if start <= p < end):
            seen = bytes(other_pages.get(base, bytes(self.PAGE)))
            want = self.read(base, self.PAGE)
            if seen == want:
                continue
            for offset in range(0, self.PAGE, LINE):
                got = seen[offset:offset + LINE]
                if got == want[offset:offset + LINE]:
                    continue
                if self.alternatives.get(base + offset) == got:
                    continue
                found.append(base + offset)
                if len(found) >= limit:
                    return found
        return found


# =============================================================================
# Aborted jobs
# =============================================================================


def aborted_payload(full, decoded):
    """Payload of a job whose CBs from decoded on were skipped."""
    params = full.params
    hard = [cb.decode.hard if cb.decode else np.zeros(params.k_prime, np.uint8)
            for cb in full.cbs]
    skipped = [r >= decoded for r in range(len(hard))]
    return deseg.desegment(hard, params.desc.tbs, params.k_prime, skipped).payload


def check_aborted_record(full, seen):
    """Errors of a seen record against the rules for an aborted job.

    full is the model's result of the job run to the end. The block decides
    how many CBs were decoded before the mark took effect, so the decoded CBs
    must form a prefix and each must carry the model's status. Returns
    (errors, decoded).
    """
    seen = bytes(seen)
    want = full.record
    errors = []
    got = record.parse(seen)
    c = want.c
    if got.c != c:
        return [f"C {got.c}, expected {c}"], 0
    decoded = next((r for r, cb in enumerate(got.cbs) if cb.skipped), c)
    for r in range(decoded, c):
        cb = got.cbs[r]
        if not cb.skipped:
            errors.append(f"CB {r} decoded after skipped CB {decoded}")
        elif cb.crc_ok:
            errors.append(f"skipped CB {r} has CRC pass")
    for r in range(decoded):
        if got.cbs[r] != want.cbs[r]:
            errors.append(f"CB {r} {got.cbs[r]}, model {want.cbs[r]}")

    flags = want.status & ~record.TB_CRC_OK | record.ABORTED
    if decoded == c and full.tb_crc_ok:
        flags |= record.TB_CRC_OK
    mask = 0xFFFF
    if decoded == 0 and c:
        # a job that never filled a CB has no final HARQ class
        mask &= ~(record.NEW_DATA | record.HARQ_LOST)
    if (got.status ^ flags) & mask:
        errors.append(f"status {record.flag_names(got.status)}, "
                      f"expected {record.flag_names(flags)}")
    for name in ("desc_index", "tbs", "user_tag"):
        if getattr(got, name) != getattr(want, name):
            errors.append(f"{name} {getattr(got, name):#x}, expected {getattr(want, name):#x}")
    if seen[5] != sum(cb.crc_ok for cb in got.cbs):
        errors.append(f"CRC pass count {seen[5]} against {sum(cb.crc_ok for cb in got.cbs)} CB bits")
    if seen[6] != c - decoded:
        errors.append(f"skipped count {seen[6]}, {c - decoded} CBs skipped")
    length = want.beats() * record.BEAT_BYTES
    reserved = seen[7:8] + seen[16:32] + seen[32 + c:length]
    if any(reserved):
        errors.append("reserved record bytes are not zero")
    return errors, decoded


def prefix_payload_errors(seen, expected, guard):
    """A payload that stops: bytes [0, w) as expected and guard from w on, for some w."""
    seen = bytes(seen)
    match = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b), len(seen))
    rest = next((i for i in range(len(seen), 0, -1) if seen[i - 1] != guard), 0)
    if rest > match:
        return [f"payload byte {match} is {seen[match]:#04x}, neither the model's "
                f"{expected[match]:#04x} nor unwritten"]
    return []


def cut_payload_errors(seen, expected, guard, error_offset):
    """A payload whose burst at error_offset failed.

    Bytes before the failed burst are as expected; every 32-byte line from it
    on is either as expected or unwritten, because bursts issued before the
    error response complete and later ones are not issued.
    """
    seen = bytes(seen)
    if seen[:error_offset] != expected[:error_offset]:
        first = next(i for i, (a, b) in enumerate(zip(seen, expected)) if a != b)
        return [f"payload byte {first} before the failed burst differs from the model"]
    for offset in range(error_offset - error_offset % LINE, len(seen), LINE):
        got = seen[offset:offset + LINE]
        if got != expected[offset:offset + LINE] and got != bytes([guard]) * len(got):
            return [f"payload line at byte {offset} after the failed burst is neither the "
                    f"model's nor unwritten"]
    return []
