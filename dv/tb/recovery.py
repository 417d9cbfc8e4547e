# =============================================================================
# recovery.py : top-level harness for abort and AXI error tests
# =============================================================================

import copy

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model import record
from alm_model.ratematch import cb_address, writeback_beats
from alm_model.recovery import (TrackedMemory, aborted_payload, check_aborted_record,
                                prefix_payload_errors)
from alm_model.scenario import SOFTBUF_BASE, SOFTBUF_STRIDE, predict, tb_job

from .axi import PortLog
from .driver import (ABORT, CTRL, ENABLE, IRQ_DESC_ERR, IRQ_RECORD_ERR, IRQ_STATUS, PAYLOAD_GUARD,
                     RECORD_GUARD, STATUS, Block, ring_address)
from .seeds import rng

BUSY, HALTED, DESC_ERR, RECORD_ERR = 1, 2, 4, 8
RESUME, SKIP = 2, 4
ABORT_ALL = 1 << 31
DESC_ID, PREFETCH_ID, WRITEBACK_ID, OUTPUT_ID = 0, 1, 2, 3

# Seeded bytes at the start of every context's soft-buffer region
SEEDED_BYTES = 3 * 4608

# Cycles either side of the abort's write response in which a job's fetch or
# retirement may fall on either side of the mark
MARGIN = 4

# Cycles after an error write response at the port in which AWVALID of a later
# write-back burst of the same CB can still rise, when the response reaches the
# write-back at once and no other AW holds the address channel (Interface
# specification, section 6.5)
WRITEBACK_STOP_CYCLES = 2


def transmission(shape, ctx, seed, rnti_base, rv=0, new_ctx=1, n_re=None):
    """A job of shape (tbs, bg2, zc, mod, layers, rate) on a context, four iterations."""
    tbs, bg2, zc, mod, layers, rate = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=4, ctx=ctx,
                 seed=seed, rnti=rnti_base + ctx, rv=rv, new_ctx=new_ctx, ndi=1, n_re=n_re,
                 et_en=seed % 2)
    job.extra["shape"] = (shape, seed, rnti_base)
    return job


def again(job, rv):
    """A retransmission of job's TB on its context."""
    shape, seed, rnti_base = job.extra["shape"]
    return transmission(shape, job.desc.ctx, seed, rnti_base, rv=rv, new_ctx=0,
                        n_re=job.desc.n_re)


class AwRaised:
    """Port-log cycle at which AWVALID rose for each AW handshake, by (cycle, id, address).

    A burst counts as issued when AWVALID rises, because it cannot be taken
    back, so a handshake delayed by AWREADY may follow an error response.
    """

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.raised = {}
        self.pending = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value) or not int(dut.m_axi_awvalid.value):
                self.pending = None
                continue
            if self.pending is None:
                self.pending = self.log.cycle
            if int(dut.m_axi_awready.value):
                key = (self.log.cycle, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value))
                self.raised[key] = self.pending
                self.pending = None


def late_writebacks(harness, answered, low, bursts):
    """Write-back bursts of one CB raised past the stop bound after its error response.

    bursts holds (handshake cycle, offset) of the CB's bursts after the failed
    one, low is the CB's address and answered the port cycle of the error
    response. Returns (late, waited) as (AWVALID, handshake, offset). A burst
    whose AWVALID rose after an output AW was taken past the response may have
    waited for the shared address channel, so the port cannot judge it and it
    goes to waited. The write-back checker judges it at the unit's own ports.
    """
    raised = harness.aw_raised.raised
    outputs = [entry[0] for entry in harness.log.aw if entry[1] == OUTPUT_ID]
    late, waited = [], []
    for cycle, offset in bursts:
        rose = raised.get((cycle, WRITEBACK_ID, low + offset), cycle)
        if rose <= answered + WRITEBACK_STOP_CYCLES:
            continue
        if any(answered < taken < rose for taken in outputs):
            waited.append((rose, cycle, offset))
        else:
            late.append((rose, cycle, offset))
    return late, waited


class Harness:
    """A Block whose model memory is the reference for every soft buffer.

    Each context's region starts with random bytes in both the AXI memory and
    the model's memory, so a stray write or a stray zero shows up in the
    region compare. Jobs are placed without the stale pattern of Block.
    """

    def __init__(self, dut, p=64, seeded=SEEDED_BYTES, **options):
        self.dut = dut
        self.block = Block(dut, p, **options)
        self.seeded = seeded
        self.jobs = []
        self.packets = 0

    async def start(self, watchdog_cycles, irq_enable=1, contexts=range(64), salt=500):
        block = self.block
        await block.start(watchdog_cycles)
        block.model.memory = TrackedMemory()
        self.log = PortLog(self.dut).start()
        draw = rng(salt)
        for ctx in contexts:
            data = draw.randbytes(self.seeded)
            address = block.layout.softbuf(ctx)
            block.memory.write(address, data)
            block.model.memory.write(address, data)
        await block.configure(irq_enable=irq_enable)

    @property
    def regs(self):
        return self.block.regs

    @property
    def memory(self):
        return self.block.memory

    # Placement
    def place(self, job, faults=None):
        """Place a job with the faults the model must apply to it.

        The model memory of the job's soft buffers is kept from before the job,
        because an abort can leave any line at its old value.
        """
        block = self.block
        model = block.model
        if faults:
            job.extra["faults"] = dict(faults)
        start = job.extra.get("softbuf_addr", block.layout.softbuf(job.desc.ctx))
        old = model.memory.read(start, self.seeded)
        block.place(job, stale=False)
        job.extra["before"] = {
            address: old[address - start:address - start + len(image)]
            for address, image in job.result.softbuf_writes
            if start <= address and address + len(image) <= start + self.seeded}
        for address, image in job.result.softbuf_cut:
            model.memory.allow(address, image)
        job.extra["packet"] = self.packets
        self.packets += 1
        self.jobs.append(job)
        return job

    def place_written_off(self, job):
        """Write the descriptor of a job that SKIP will write off; the model never sees it."""
        block = self.block
        desc = job.desc
        number = block.number
        block.number += 1
        desc.record_addr = block.layout.record(number)
        desc.out_addr = block.layout.payload(number)
        desc.softbuf_addr = block.layout.softbuf(desc.ctx)
        desc.user_tag = 0xA1C0_0000 | number
        job.number = number
        job.index = block.tail
        if desc.uci_en:
            desc.uci_addr = block.layout.uci(number)
        block.memory.write(ring_address(block.layout, block.tail), desc.pack())
        block.memory.write(desc.record_addr, bytes([RECORD_GUARD]) * 256)
        block.memory.write(desc.out_addr, bytes([PAYLOAD_GUARD]) * (desc.tbs // 8 + 64))
        block.tail = (block.tail + 1) % block.ring_size
        job.extra["packet"] = self.packets
        self.packets += 1
        self.jobs.append(job)
        return job

    def place_followup(self, job, state):
        """Place a retransmission on a context whose last job was aborted.

        With state "lost" the context is unreadable and the job must become
        new data with HARQ_LOST. With "either" the specification allows both
        outcomes, so the opposite of the model's state is predicted as well
        and kept in extra["alternative"].
        """
        model = self.block.model
        ctx = job.desc.ctx
        if state == "lost":
            model.harq.entries[ctx].readable = False
            return self.place(job)
        other = copy.deepcopy(model)
        other.harq.entries[ctx].readable = not model.harq.entries[ctx].readable
        self.place(job)
        other.llr_clip, other.ms_offset = model.llr_clip, model.ms_offset
        job.extra["alternative"] = (other, predict(other, job.desc, job.beats, job.index))
        return job

    async def post(self):
        cycle = self.log.cycle
        for job in self.jobs:
            job.extra.setdefault("posted", cycle)
        await self.block.post()

    async def submit(self, jobs, faults=None, send=True):
        for job in jobs:
            self.place(job, (faults or {}).get(job.number))
        await self.post()
        if send:
            for job in jobs:
                await self.block.send(job)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Port events of one job
    def events(self, job):
        """Cycles of the job's fetch, packet, first write-back and payload bursts, and record."""
        log = self.log
        layout = self.block.layout
        desc = job.desc
        out = {}
        ring = ring_address(layout, job.index)
        reads = [entry for entry in log.ar if entry[1] == DESC_ID]
        done = [entry for entry in log.r_last if entry[1] == DESC_ID]
        for n, (cycle, _, address, _) in enumerate(reads):
            if address == ring and cycle >= job.extra["posted"] and "ar" not in out:
                out["ar"] = cycle
                out["r"] = done[n][0] if n < len(done) else None
        writes = [entry for entry in log.aw if entry[1] == OUTPUT_ID]
        answers = [entry for entry in log.b if entry[1] == OUTPUT_ID]
        base = desc.record_addr & ~0xFF
        for n, (cycle, _, address, _) in enumerate(writes):
            if base <= address < base + 256 and "record_aw" not in out:
                out["record_aw"] = cycle
                out["record_b"] = answers[n][0] if n < len(answers) else None
            if desc.out_addr <= address < desc.out_addr + desc.tbs // 8 and "payload_aw" not in out:
                out["payload_aw"] = cycle
        if not job.result.params.param_err:
            params = job.result.params
            low, high = cb_address(params, 0), cb_address(params, max(params.c, 1))
            issued = [entry[0] for entry in log.writes_to(low, high, WRITEBACK_ID)
                      if entry[0] >= job.extra["posted"]]
            if issued:
                out["writeback_aw"] = issued[0]
        packet = job.extra.get("packet")
        if packet is not None and packet < len(log.starts):
            out["start"] = log.starts[packet]
        if packet is not None and packet < len(log.tlast):
            out["tlast"] = log.tlast[packet]
        return out

    def writeback_beats(self, job):
        """Write-back beats issued for the job's CBs."""
        params = job.result.params
        low = cb_address(params, 0)
        high = cb_address(params, max(params.c, 1))
        return sum(beats for cycle, _, _, beats in self.log.writes_to(low, high, WRITEBACK_ID)
                   if cycle >= job.extra["posted"])

    def full_writeback_beats(self, job):
        params = job.result.params
        return params.c * writeback_beats(params, params.hw_new)

    # Checks
    def check_exact(self, job, result=None):
        """Record and payload against the model; soft buffers are left to check_softbufs."""
        if result is None:
            return self.block.check(job, softbuf=False)
        kept = job.result
        job.result = result
        try:
            return self.block.check(job, softbuf=False)
        finally:
            job.result = kept

    def check_aborted(self, job):
        """Record and payload of a job that was marked; returns (errors, decoded)."""
        memory = self.memory
        desc = job.desc
        result = job.result
        base = desc.record_addr & ~0xFF
        length = result.record.beats() * record.BEAT_BYTES
        errors, decoded = check_aborted_record(result, memory.read(base, length))
        if memory.read(base + length, 256 - length) != bytes([RECORD_GUARD]) * (256 - length):
            errors.append("bytes past the record were written")
        if not result.params.param_err:
            size = desc.tbs // 8
            expected = aborted_payload(result, decoded)
            errors += prefix_payload_errors(memory.read(desc.out_addr, size), expected,
                                            PAYLOAD_GUARD)
            if memory.read(desc.out_addr + size, 64) != bytes([PAYLOAD_GUARD]) * 64:
                errors.append("bytes past the payload were written")
        return errors, decoded

    def settle_followup(self, job):
        """Check a follow-up retransmission; adopt the alternative when it matched."""
        errors = self.check_exact(job)
        if not errors or "alternative" not in job.extra:
            return errors
        other, result = job.extra["alternative"]
        if self.check_exact(job, result):
            return errors
        model = self.block.model
        for address, image in result.softbuf_writes:
            model.memory.write(address, image)
        model.harq.entries[job.desc.ctx] = copy.deepcopy(other.harq.entries[job.desc.ctx])
        job.result = result
        return []

    def uncertain_softbufs(self, job):
        """Each line the job's write-back would write may also have kept its old value."""
        for address, old in job.extra.get("before", {}).items():
            if old is not None:
                self.block.model.memory.allow(address, old)

    def writeback_bursts(self, job):
        """Write-back bursts issued into each of the job's CBs, as {cb: [(cycle, offset, beats)]}."""
        params = job.result.params
        out = {}
        for cb in range(params.c):
            low = cb_address(params, cb)
            out[cb] = [(cycle, address - low, beats) for cycle, _, address, beats
                       in self.log.writes_to(low, low + params.cb_stride, WRITEBACK_ID)
                       if cycle >= job.extra["posted"]]
        return out

    def settle_writeback(self, job, written):
        """Give the model's memory the job's old bytes in every CB not in written.

        Only for a job alone on its context since it was placed, whose CBs
        were each written back in full or not at all.
        """
        params = job.result.params
        before = job.extra.get("before", {})
        for cb in range(params.c):
            address = cb_address(params, cb)
            if cb in written:
                continue
            assert address in before, f"CB {cb} of job {job.number} lies past the seeded bytes"
            self.block.model.memory.write(address, before[address])

    def check_softbufs(self):
        """Every context's whole region against the model's memory."""
        found = self.block.model.memory.differences(self.memory.mem.segs, SOFTBUF_BASE,
                                                    SOFTBUF_BASE + 64 * SOFTBUF_STRIDE)
        return [f"soft-buffer line {address:#x} (context {(address - SOFTBUF_BASE) // SOFTBUF_STRIDE})"
                f" differs from the model" for address in found]

    def check_bus_quiet(self):
        """Every read burst got its last beat and every write burst its response."""
        log = self.log
        errors = []
        if len(log.r_last) != len(log.ar):
            errors.append(f"{len(log.ar)} read bursts, {len(log.r_last)} last beats")
        if len(log.b) != len(log.aw):
            errors.append(f"{len(log.aw)} write bursts, {len(log.b)} responses")
        return errors

    async def check_idle(self, sent_beats=None):
        """Idle with no error flag pending, every packet taken, no burst left open."""
        status = await self.regs.read_ok(STATUS)
        pending = await self.regs.read_ok(IRQ_STATUS)
        errors = []
        if status & (BUSY | HALTED | DESC_ERR | RECORD_ERR) or status >> 8 & 0xF:
            errors.append(f"STATUS {status:#x} when every job has retired")
        if pending & (IRQ_DESC_ERR | IRQ_RECORD_ERR):
            errors.append(f"IRQ_STATUS {pending:#x} holds an error")
        if sent_beats is not None and self.log.beats != sent_beats:
            errors.append(f"{self.log.beats} stream beats taken of {sent_beats} sent")
        return errors + self.check_bus_quiet()

    async def check_jobs(self, jobs, exact=None):
        """Records, payloads, every soft buffer and the idle state after jobs retired.

        exact(job) may return a job's own list of errors, or None for the exact
        check against the model.
        """
        failures = []
        for job in jobs:
            job.extra["retired"] = True
            check = exact(job) if exact else None
            errors = self.check_exact(job) if check is None else check
            failures += [f"job {job.number} ({job.name}): {e}" for e in errors]
        failures += self.check_softbufs()
        failures += await self.check_idle(sent_beats=sum(len(j.beats) for j in self.jobs))
        assert not failures, "\n".join(failures)

    def error_hits(self, kind, start, end):
        """Injected error responses of one kind at addresses in [start, end)."""
        return [hit for hit in self.memory.errors.hits
                if hit[0] == kind and start <= hit[1] < end]

    async def abort(self, value):
        """Write ABORT; returns the cycle of its write response."""
        count = len(self.log.register_writes)
        await self.regs.write_ok(ABORT, value)
        await RisingEdge(self.dut.clk)
        written = [cycle for cycle, address in self.log.register_writes[count:] if address == ABORT]
        assert len(written) == 1, f"{len(written)} ABORT write responses logged for one write"
        return written[0]


__all__ = ["Harness", "ABORT_ALL", "BUSY", "HALTED", "DESC_ERR", "RECORD_ERR", "RESUME", "SKIP",
           "CTRL", "ENABLE", "STATUS", "MARGIN"]
