# =============================================================================
# sb_errors.py : compressed soft-buffer jobs under errors and abort
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model.params import Descriptor
from alm_model.ratematch import cb_address, writeback_length
from alm_model.recovery import response_error
from alm_model.scenario import tb_job

from .recovery import PREFETCH_ID, WRITEBACK_ID

SB_8, SB_6, SB_4 = 0, 1, 2
WIDTH = {SB_8: 8, SB_6: 6, SB_4: 4}
BEAT = 32
BURST_BEATS = 16
BURST_BYTES = BURST_BEATS * BEAT


# =============================================================================
# Jobs
# =============================================================================


def set_format(job, fmt, shift):
    """Give a job's descriptor SB_FMT and SB_SHIFT before it is placed."""
    if "sb_fmt" not in Descriptor.__dataclass_fields__:
        raise AssertionError("the model's descriptor has no SB_FMT field")
    job.desc.sb_fmt = fmt
    job.desc.sb_shift = shift
    job.name += f" SB{WIDTH[fmt]}s{shift}"
    return job


def transmission(shape, ctx, seed, sb, rnti, rv=0, new_ctx=1, n_re=None, iter_max=4):
    """A job of shape (tbs, bg2, zc, mod, layers, rate) in format sb = (SB_FMT, SB_SHIFT)."""
    tbs, bg2, zc, mod, layers, rate = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=iter_max,
                 ctx=ctx, seed=seed, rnti=rnti, rv=rv, new_ctx=new_ctx, ndi=1, n_re=n_re,
                 et_en=seed % 2)
    set_format(job, *sb)
    job.extra["sb_shape"] = (shape, seed, rnti, sb, iter_max)
    return job


def again(job, rv, sb=None):
    """Another transmission of job's TB on its context; RV alone need not decode."""
    shape, seed, rnti, own, iter_max = job.extra["sb_shape"]
    retx = transmission(shape, job.desc.ctx, seed, own if sb is None else sb, rnti, rv=rv,
                        new_ctx=0, n_re=job.desc.n_re, iter_max=iter_max)
    retx.noiseless = False
    return retx


# =============================================================================
# Soft-buffer layout, from the interface specification
# =============================================================================


def beats_of(length):
    return -(-length // BEAT)


def burst_plan(length):
    """(offset, beats) of the bursts that carry length bytes from a CB's base."""
    out = []
    beats = beats_of(length)
    offset = 0
    while beats:
        count = min(BURST_BEATS, beats)
        out.append((offset, count))
        offset += count * BEAT
        beats -= count
    return out


def line_bytes(fmt):
    return 4 * WIDTH[fmt]


def split_line(fmt, offset):
    """(start, end) of the line that a burst boundary at offset cuts, or None."""
    size = line_bytes(fmt)
    start = offset - offset % size
    return None if start == offset else (start, start + size)


def stopped_image(old, image, written):
    """A CB's bytes after a write-back of image in which only the bursts in written landed.

    written holds (offset, beats). The strobes of a partial last beat cover
    only the image, so bytes past it keep old.
    """
    out = bytearray(old)
    for offset, beats in written:
        end = min(offset + beats * BEAT, len(image))
        out[offset:end] = image[offset:end]
    return bytes(out)


# =============================================================================
# Port views
# =============================================================================


def writeback_responses(harness):
    """Write-back AWs as (cycle, address, beats, response cycle, resp); B follows AW order."""
    log = harness.log
    aws = [entry for entry in log.aw if entry[1] == WRITEBACK_ID]
    bs = [entry for entry in log.b if entry[1] == WRITEBACK_ID]
    out = []
    for n, (cycle, _, address, beats) in enumerate(aws):
        answer = bs[n] if n < len(bs) else (None, None, None)
        out.append((cycle, address, beats, answer[0], answer[2]))
    return out


def own_bursts(harness, job, cb, since=None):
    """The job's write-back bursts into CB cb as (cycle, offset, beats, answered, resp).

    A later job on the context writes the CB again from its base, so the
    job's own bursts are the leading run of rising offsets from since on,
    which defaults to the cycle the job was posted.
    """
    params = job.result.params
    low = cb_address(params, cb)
    since = job.extra["posted"] if since is None else since
    out = []
    for cycle, address, beats, answered, resp in writeback_responses(harness):
        if cycle < since or not low <= address < low + params.cb_stride:
            continue
        offset = address - low
        if out and offset <= out[-1][1]:
            break
        out.append((cycle, offset, beats, answered, resp))
    return out


def prefetch_bursts(harness, job, cb, since=None):
    """Prefetch bursts into CB cb as (cycle, offset, beats) from since on."""
    params = job.result.params
    low = cb_address(params, cb)
    since = job.extra["posted"] if since is None else since
    return [(cycle, address - low, beats)
            for cycle, _, address, beats in harness.log.reads_of(low, low + params.cb_stride,
                                                                 PREFETCH_ID)
            if cycle >= since]


def writeback_length_of(job):
    params = job.result.params
    return writeback_length(params, params.hw_new)


def prefetch_length_of(job):
    params = job.result.params
    return writeback_length(params, params.hw_old)


def check_image_length(job):
    """Errors when the model's packed CB image is not 4b bytes a line."""
    params = job.result.params
    fmt = job.desc.sb_fmt
    want = (params.hw_new - 1) * params.groups * line_bytes(fmt)
    errors = []
    if writeback_length_of(job) != want:
        errors.append(f"model write-back length {writeback_length_of(job)}, {want} bytes "
                      f"for {params.hw_new - 1} columns at {WIDTH[fmt]} bits")
    for address, image in job.result.softbuf_writes + job.result.softbuf_cut:
        if len(image) != want:
            errors.append(f"model image at {address:#x} is {len(image)} bytes, expected {want}")
    return errors


def check_own_writeback(harness, job, cb, since=None):
    """Errors when the job's bursts into CB cb are not the whole plan, in order."""
    plan = burst_plan(writeback_length_of(job))
    seen = [(offset, beats) for _, offset, beats, _, _ in own_bursts(harness, job, cb, since)]
    if seen != plan:
        return [f"CB {cb} write-back bursts {seen}, expected {plan}"]
    return []


# =============================================================================
# Snapshots
# =============================================================================


class SnapshotAtWriteback:
    """Copies a memory range when the count-th write-back AW at address is taken.

    cycle is the port-log cycle of that AW. The memory lands a burst's data
    only after its W beats, so the copy holds everything written before that
    burst and nothing of it.
    """

    def __init__(self, dut, log, memory, address, length, count):
        self.dut = dut
        self.log = log
        self.memory = memory
        self.address = address
        self.length = length
        self.count = count
        self.seen = 0
        self.cycle = None
        self.data = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while self.data is None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value) \
                    and int(dut.m_axi_awid.value) == WRITEBACK_ID \
                    and int(dut.m_axi_awaddr.value) == self.address:
                self.seen += 1
                if self.seen == self.count:
                    self.cycle = self.log.cycle
                    self.data = self.memory.read(self.address, self.length)


async def wait_for_writeback(harness, job, cb=0, offset=0, limit=400_000):
    """Cycle at which the job's write-back burst at offset of CB cb was taken."""
    params = job.result.params
    address = cb_address(params, cb) + offset
    checked = 0
    for _ in range(limit):
        entries = harness.log.aw
        for cycle, ident, start, _ in entries[checked:]:
            if ident == WRITEBACK_ID and start == address and cycle >= job.extra["posted"]:
                return cycle
        checked = len(entries)
        await RisingEdge(harness.dut.clk)
    raise AssertionError(f"job {job.number}: no write-back burst at {address:#x}")


def is_error(resp):
    return resp is not None and response_error(resp)


def read_error_hits(harness, address):
    """Injected read errors whose burst holds the beat at address."""
    return [hit for hit in harness.memory.errors.hits
            if hit[0] == "read" and hit[1] <= address < hit[1] + hit[2]]


def old_region(harness, job):
    """The model's bytes of the job's context region, read before the job is placed."""
    start = harness.block.layout.softbuf(job.desc.ctx)
    job.extra["old_region"] = (start, harness.block.model.memory.read(start, harness.seeded))


def old_bytes(job, cb):
    start, data = job.extra["old_region"]
    params = job.result.params
    offset = cb_address(params, cb) - start
    return data[offset:offset + params.cb_stride]


def aborted_writeback(harness, job, mark, skipped_from=None):
    """Write-back of a marked job against the abort; returns (errors, written, stopped).

    Each CB's bursts must be a leading run of its plan, and CBs from
    skipped_from on, whose write-back cannot have begun before the mark, must
    have none. The interface specification bounds no further the bursts of
    the CB in progress, so those are only logged. The model's memory takes the
    job's image for the bursts that landed and keeps the old bytes elsewhere.
    written maps each CB to its bursts as (offset, beats).
    """
    params = job.result.params
    plan = burst_plan(writeback_length_of(job))
    images = dict(job.result.softbuf_writes)
    errors, written = [], {}
    stopped = False
    for cb in range(params.c):
        bursts = own_bursts(harness, job, cb)
        seen = [(offset, beats) for _, offset, beats, _, _ in bursts]
        if seen != plan[:len(seen)]:
            errors.append(f"CB {cb} write-back bursts {seen}, not a leading run of {plan}")
        if seen and skipped_from is not None and cb >= skipped_from:
            errors.append(f"CB {cb} wrote back {len(seen)} bursts from cycle {bursts[0][0]}, "
                          f"after the abort at cycle {mark} marked the job")
        after = [(cycle - mark, offset) for cycle, offset, _, _, _ in bursts if cycle > mark]
        if after:
            cocotb.log.info("CB %d bursts taken after the abort (cycles after it, offset): %s",
                            cb, after)
        written[cb] = seen
        stopped |= len(seen) < len(plan)
        low = cb_address(params, cb)
        image = images.get(low)
        if image is None:
            errors.append(f"model has no image of CB {cb}")
            continue
        harness.block.model.memory.write(low, stopped_image(old_bytes(job, cb), image, seen))
    return errors, written, stopped


__all__ = ["SB_8", "SB_6", "SB_4", "WIDTH", "BEAT", "BURST_BYTES", "set_format", "transmission",
           "again", "burst_plan", "beats_of", "line_bytes", "split_line", "stopped_image",
           "own_bursts", "prefetch_bursts", "writeback_length_of", "prefetch_length_of",
           "check_image_length", "check_own_writeback", "SnapshotAtWriteback",
           "wait_for_writeback", "is_error", "writeback_responses"]
