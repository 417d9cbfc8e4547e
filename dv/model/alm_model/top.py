# =============================================================================
# top.py : job-level model from descriptor to record
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import deseg, ldpc, record, uci
from .frontend import front_end
from .harq import HarqTable
from .params import derive
from .ratematch import cb_address, combine, prefetch_length, softbuf_image, softbuf_parse


# =============================================================================
# Memory
# =============================================================================


class SparseMemory:
    """Byte memory in 4 KB pages, zero where never written."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page, inside = divmod(address + offset, self.PAGE)
            count = min(self.PAGE - inside, len(data) - offset)
            block = self.pages.setdefault(page, bytearray(self.PAGE))
            block[inside:inside + count] = data[offset:offset + count]
            offset += count

    def read(self, address, length):
        out = bytearray()
        while len(out) < length:
            page, inside = divmod(address + len(out), self.PAGE)
            count = min(self.PAGE - inside, length - len(out))
            block = self.pages.get(page)
            out += block[inside:inside + count] if block else bytes(count)
        return bytes(out)


# =============================================================================
# Job result
# =============================================================================


@dataclass
class CbResult:
    cb: int
    skipped: bool = False
    read_error: bool = False
    buffer: np.ndarray = None       # saturated combined buffer [column - 2][lane]
    decode: object = None           # ldpc.DecodeResult

    @property
    def iterations(self):
        return self.decode.iterations if self.decode else 0

    @property
    def crc_ok(self):
        return bool(self.decode and self.decode.crc_ok)


@dataclass
class UciRegion:
    """One class's LLR bytes in the UCI buffer.

    exact is cleared when a UCI write error or an abort may leave bursts of
    the job unwritten. Every burst starts on a 32-byte beat, so each beat of
    such a region holds either the model's bytes or what was there before.
    """
    cls: int
    address: int
    data: bytes
    exact: bool = True

    def check(self, seen, before):
        """Text naming the first beat of seen that this region does not allow."""
        seen, before = bytes(seen), bytes(before)
        if self.exact and seen == self.data:
            return ""
        for start in range(0, len(self.data), record.BEAT_BYTES):
            part = slice(start, start + record.BEAT_BYTES)
            if seen[part] == self.data[part]:
                continue
            if not self.exact and seen[part] == before[part]:
                continue
            first = start + next(i for i, (a, b) in enumerate(zip(seen[part], self.data[part]))
                                 if a != b)
            return (f"{uci.CLASS_NAMES[self.cls]} byte {first} of {len(self.data)} at "
                    f"{self.address + first:#x}: expected {self.data[first:first + 8].hex()}, "
                    f"seen {seen[first:first + 8].hex()}")
        return ""


@dataclass
class JobResult:
    params: object
    status: int = 0
    as_new: bool = True
    lost: bool = False
    cbs: list = field(default_factory=list)
    softbuf_writes: list = field(default_factory=list)    # (address, bytes)
    softbuf_cut: list = field(default_factory=list)       # (address, bytes) partly written
    payload: bytes = b""
    tb_crc_ok: bool = False
    record: object = None
    uci_regions: list = field(default_factory=list)       # UciRegion per class present

    @property
    def record_bytes(self):
        return self.record.to_bytes()

    @property
    def iterations(self):
        return [cb.iterations for cb in self.cbs]


# =============================================================================
# Decoder model
# =============================================================================


class DecoderModel:
    """Jobs in order, each run to completion before the next.

    The soft-buffer memory and the HARQ table persist across jobs. Register
    values are those sampled when the job's descriptor was read.
    """

    def __init__(self, p=384, memory=None):
        self.p = p
        self.memory = SparseMemory() if memory is None else memory
        self.harq = HarqTable()
        self.llr_clip = 127
        self.ms_offset = 1

    def reset(self):
        self.harq.reset()

    def run_job(self, desc, beats, desc_index=0, read_errors=(), abort_from_cb=None,
                write_errors=(), out_error=False, uci_error=()):
        """One job: read_errors names CBs whose prefetch fails; abort_from_cb
        is the first CB treated as skipped.

        write_errors names CBs whose write-back gets an error response. Such a
        CB is written in part, so its image goes to softbuf_cut and the model's
        memory keeps the old bytes. Each beat of the CB then holds either (a
        6-bit line can straddle two bursts and be left half written). out_error
        is a payload write error.
        uci_error names the UCI classes (uci.ACK, CSI1, CSI2) whose region holds
        a burst that gets an error response; True stands for all three.
        """
        params = derive(desc, desc_index, self.llr_clip, self.ms_offset, self.p)
        result = JobResult(params)
        if params.param_err:
            result.status = record.PARAM_ERR
            result.record = record.Record(result.status, desc_index, desc.tbs, desc.user_tag, [])
            return result

        self.harq.setup(params, desc_index)
        as_new, lost = self.harq.fill(params, desc_index)
        result.as_new, result.lost = as_new, lost
        front = front_end(beats, params)

        aborted = abort_from_cb is not None
        for block in front.blocks:
            cb = CbResult(block.cb)
            result.cbs.append(cb)
            if aborted and block.cb >= abort_from_cb:
                cb.skipped = True
                continue
            address = cb_address(params, block.cb)
            stored = hw_old = None
            if not as_new and block.cb not in read_errors:
                hw_old = params.hw_old
                data = self.memory.read(address, prefetch_length(params, hw_old))
                stored = softbuf_parse(data, params, hw_old)
            cb.read_error = (not as_new) and block.cb in read_errors
            cb.buffer = combine(block.llr, params, block.cb, stored, hw_old)
            image = softbuf_image(cb.buffer, params, params.hw_new)
            if block.cb in write_errors:
                result.softbuf_cut.append((address, image))
            else:
                result.softbuf_writes.append((address, image))
                self.memory.write(address, image)
            cb.decode = ldpc.decode_buffer(cb.buffer, params)

        # UCI buffer
        failing = set(uci.UCI_CLASSES) if uci_error is True else set(uci_error or ())
        uci_failed = False
        for cls, address, length in params.uci.regions():
            data = (np.asarray(front.uci[cls], dtype=np.int64) & 0xFF).astype(np.uint8).tobytes()
            assert len(data) == length
            result.uci_regions.append(UciRegion(cls, address, data))
            uci_failed |= cls in failing
        for region in result.uci_regions:
            region.exact = not (aborted or uci_failed)

        complete = not aborted and not result.softbuf_cut
        self.harq.writeback_done(params, desc_index, complete=complete)

        skipped = [cb.skipped for cb in result.cbs]
        hard = [cb.decode.hard if cb.decode else np.zeros(params.k_prime, np.uint8)
                for cb in result.cbs]
        payload = deseg.desegment(hard, desc.tbs, params.k_prime, skipped)
        result.payload = payload.payload
        result.tb_crc_ok = payload.tb_crc_ok

        status = record.TB_CRC_OK if payload.tb_crc_ok else 0
        status |= record.INPUT_SHORT if front.input_short else 0
        status |= record.INPUT_LONG if front.input_long else 0
        status |= record.HARQ_RD_ERR if any(cb.read_error for cb in result.cbs) else 0
        status |= record.HARQ_WR_ERR if result.softbuf_cut else 0
        status |= record.OUT_WR_ERR if out_error else 0
        status |= record.HARQ_LOST if lost else 0
        status |= record.ABORTED if aborted else 0
        status |= record.NEW_DATA if as_new else 0
        status |= record.UCI_WR_ERR if uci_failed else 0
        status |= record.TP_SAT if front.tp_sat else 0
        result.status = status
        result.record = record.Record(
            status, desc_index, desc.tbs, desc.user_tag,
            [record.CbStatus(cb.iterations, cb.skipped, cb.crc_ok) for cb in result.cbs])
        return result
