# =============================================================================
# driver.py : software driver and scoreboard for the top level
# =============================================================================

import logging
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import numpy as np

from alm_model import record, uci
from alm_model.params import DESC_BYTES, Descriptor
from alm_model.ratematch import cb_address
from alm_model.scenario import Layout, predict
from alm_model.top import DecoderModel
from alm_model.vectors import check_uci_llrs

from .axi import AxiMemory, RegisterMaster, StreamSource
from .clock_reset import start_clock
from .cores import check_config_cores
from .seeds import rng
from .watchdog import Watchdog

# =============================================================================
# Register map
# =============================================================================

ID              = 0x000
CTRL            = 0x004
STATUS          = 0x008
IRQ_STATUS      = 0x00C
IRQ_ENABLE      = 0x010
RING_BASE_LO    = 0x014
RING_BASE_HI    = 0x018
RING_SIZE       = 0x01C
RING_TAIL       = 0x020
RING_HEAD       = 0x024
COMPLETED_COUNT = 0x028
ABORT           = 0x02C
LLR_CLIP        = 0x030
MS_OFFSET       = 0x034
CONFIG          = 0x038

ENABLE = 1
IRQ_DONE, IRQ_DESC_ERR, IRQ_RECORD_ERR = 1, 2, 4
ID_VALUE = 0x414C4D02
RING_ALIGN_MASK = 0xFFFF_FF80

RECORD_GUARD = 0xEE
PAYLOAD_GUARD = 0xC5
SOFTBUF_STALE = 0x5A
UCI_GUARD = 0x3C
IGNORED_SALT = 0x1F11

# guard bytes around a job's UCI regions, and a cap for an invalid UCI
# section, whose counts may be far out of range
UCI_MARGIN = 64
UCI_GUARD_LIMIT = 1 << 16


def ring_address(layout, index):
    return layout.ring_base + DESC_BYTES * index


def uci_span(desc):
    """[start, end) of a UCI job's regions with guard bytes on both sides."""
    section = uci.derive(desc)
    regions = section.regions()
    end = max((address + length for _, address, length in regions), default=desc.uci_addr)
    start = desc.uci_addr - UCI_MARGIN
    end += UCI_MARGIN
    return start, end if section.valid else min(end, start + UCI_GUARD_LIMIT)


def idle_inputs(dut):
    for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                 "araddr", "arprot", "arvalid", "rready"):
        getattr(dut, f"s_axil_{name}").value = 0
    for name in ("tvalid", "tdata", "tuser", "tlast"):
        getattr(dut, f"s_axis_{name}").value = 0
    for name in ("awready", "wready", "bvalid", "arready", "rvalid", "rlast", "rdata", "rresp",
                 "rid", "bid", "bresp"):
        getattr(dut, f"m_axi_{name}").value = 0


# =============================================================================
# Stream beats
# =============================================================================


def bus_beats(beats, layers, draw=None, m_sc=0):
    """TDATA and TUSER of one packet, with the fields the block ignores drawn from draw.

    Bits 63:32 and TUSER 15:8 are ignored on every beat with one layer and on
    the second beat of every RE with three. The model reads only the other
    fields, so its result holds for any value here. Without draw they keep the
    beats' own values. A transform-precoded job (M_sc REs a symbol) keeps
    TUSER 15:8 of each symbol's last RE, which carries the symbol's gain.
    """
    tdata = [beat.tdata() for beat in beats]
    tuser = [beat.tuser() for beat in beats]
    if draw is None or layers not in (1, 3):
        return tdata, tuser
    for position in range(len(beats)):
        if layers == 1 or position % 2 == 1:
            tdata[position] = tdata[position] & 0xFFFF_FFFF | draw.getrandbits(32) << 32
            if not (m_sc and position % m_sc == m_sc - 1):
                tuser[position] = tuser[position] & 0xFF | draw.getrandbits(8) << 8
    return tdata, tuser


# =============================================================================
# Port monitor
# =============================================================================


class PortMonitor:
    """Cycle of the first input beat and of every record's write response.

    Write responses of ID 3 return in AW order, so each B of that ID is matched
    to the oldest AW of the same ID still waiting.
    """

    OUTPUT_ID = 3

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.first_beat = None
        self.beats = 0
        self.aw_pending = deque()
        self.responses = {}
        self.task = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        settled = ReadOnly()
        rst_n = dut.rst_n
        tvalid, tready = dut.s_axis_tvalid, dut.s_axis_tready
        awvalid, awready, awid, awaddr = (dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awid,
                                          dut.m_axi_awaddr)
        bvalid, bready, bid = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid
        while True:
            await edge
            self.cycle += 1
            await settled
            if not int(rst_n.value):
                self.aw_pending.clear()
                continue
            if int(tvalid.value) and int(tready.value):
                if self.first_beat is None:
                    self.first_beat = self.cycle
                self.beats += 1
            if int(awvalid.value) and int(awready.value) and int(awid.value) == self.OUTPUT_ID:
                self.aw_pending.append(int(awaddr.value))
            if int(bvalid.value) and int(bready.value) and int(bid.value) == self.OUTPUT_ID \
                    and self.aw_pending:
                self.responses[self.aw_pending.popleft()] = self.cycle

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def restart(self):
        self.first_beat = None
        self.beats = 0
        self.responses.clear()


# =============================================================================
# Reset release with a read in its first cycle
# =============================================================================


async def release(block, first_read):
    """Raise rst_n after a falling edge with a read offered in the same cycle.

    The read must be refused before the first edge with rst_n high and taken
    at the second. The register master's read channel is cleared afterwards,
    because it would take this response as its own. Returns the data read.
    """
    dut = block.dut
    dut.s_axil_araddr.value = first_read
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.rst_n.value = 1
    await ReadOnly()
    early = int(dut.s_axil_arready.value)
    await FallingEdge(dut.clk)
    await ReadOnly()
    taken = int(dut.s_axil_arready.value)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    assert not early, "read address taken in the first cycle after reset"
    assert taken, "read address offered as reset ends not taken at the second edge"

    # handshakes are judged on the values held before each rising edge
    for _ in range(20):
        await ReadOnly()
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            data = int(dut.s_axil_rdata.value)
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError("no read data within 20 cycles of the first access after reset")
    await FallingEdge(dut.clk)
    block.regs.master.read_if.r_channel.clear()
    return data


# =============================================================================
# Driver
# =============================================================================


class Block:
    """Register set-up, descriptor ring, input stream and result checks.

    Every job submitted is also run through the model in job order, with the
    LLR_CLIP and MS_OFFSET values the block holds when the job is posted.
    With fill_ignored set, the stream fields that the job's layer count leaves
    unused carry seeded random data instead of the model's zeros. write_delay
    goes to the memory (AxiMemory).
    """

    def __init__(self, dut, p, layout=None, ring_size=16, read_latency=40, write_latency=40,
                 fill_ignored=True, write_delay=None):
        self.dut = dut
        self.p = p
        self.layout = layout or Layout()
        self.ring_size = ring_size
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.write_delay = write_delay
        self.model = DecoderModel(p=p)
        self.jobs = []
        self.tail = 0
        self.number = 0
        self.retired = 0
        self.llr_clip = 127
        self.ms_offset = 1
        self.ignored_draw = rng(IGNORED_SALT) if fill_ignored else None
        self.stale = True
        self.placed_hooks = []

    def build_models(self):
        """Memory, register, stream and port models, with their idle data lines driven low."""
        dut = self.dut
        self.memory = AxiMemory(dut, read_latency=self.read_latency,
                                write_latency=self.write_latency, write_delay=self.write_delay)
        self.regs = RegisterMaster(dut)
        self.stream = StreamSource(dut)
        self.monitor = PortMonitor(dut).start()
        for model in (self.memory.read_if, self.memory.write_if, self.regs.master.read_if,
                      self.regs.master.write_if, self.stream.source):
            model.log.setLevel(logging.WARNING)

        # the models leave their idle data lines at X
        for name in ("m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp",
                     "m_axi_rlast", "s_axis_tdata", "s_axis_tuser", "s_axis_tlast"):
            getattr(dut, name).value = 0

    async def start(self, watchdog_cycles):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, watchdog_cycles).start()
        idle_inputs(dut)
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.build_models()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def reset(self, cycles=4, first_read=ID):
        """Reset the block with the memory and stream models, at a falling edge.

        The memory and register models watch rst_n and drop what they hold.
        The stream source keeps its queue through a reset, so it is cleared
        here. A register read is offered on the raw port in the cycle rst_n
        rises. The port's ready outputs are registers, so the read must be
        refused in that cycle and taken at the next edge. Returns the data
        read.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.stream.source.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.stream.source.clear()
        self.model.reset()
        self.tail = 0
        self.retired = 0
        self.jobs = [job for job in self.jobs if job.extra.get("retired")]
        self.llr_clip, self.ms_offset = 127, 1

        return await release(self, first_read)

    # Set-up
    async def configure(self, llr_clip=127, ms_offset=1, irq_enable=IRQ_DONE):
        regs = self.regs
        assert await regs.read_ok(ID) == ID_VALUE
        config = await regs.read_ok(CONFIG)
        assert config & 0x3FF == self.p, f"CONFIG.P {config & 0x3FF}, build expects {self.p}"
        check_config_cores(config)
        await regs.write_ok(RING_BASE_LO, self.layout.ring_base & RING_ALIGN_MASK)
        await regs.write_ok(RING_BASE_HI, self.layout.ring_base >> 32)
        await regs.write_ok(RING_SIZE, self.ring_size)
        await regs.write_ok(RING_HEAD, 0)
        await regs.write_ok(RING_TAIL, 0)
        await self.set_llr(llr_clip, ms_offset)
        await regs.write_ok(IRQ_ENABLE, irq_enable)
        await regs.write_ok(CTRL, ENABLE)

    async def set_llr(self, llr_clip, ms_offset):
        await self.regs.write_ok(LLR_CLIP, llr_clip)
        await self.regs.write_ok(MS_OFFSET, ms_offset)
        self.llr_clip, self.ms_offset = llr_clip, ms_offset

    # Submission
    def place(self, job, stale=None):
        """Fill in the job's addresses, write its descriptor and predict it.

        With stale set, a new-data job's soft buffers are first filled with a
        pattern that the block must neither read nor leave above hw_new. A UCI
        job's regions and the bytes around and between them are filled with a
        guard pattern. Without stale, the Block's own stale setting holds. Each
        of placed_hooks is called with the job once it has been predicted.
        """
        if stale is None:
            stale = self.stale
        layout = self.layout
        number = self.number
        self.number += 1
        desc = job.desc
        desc.record_addr = job.extra.get("record_addr", layout.record(number))
        desc.out_addr = job.extra.get("out_addr", layout.payload(number))
        desc.softbuf_addr = job.extra.get("softbuf_addr", layout.softbuf(desc.ctx))
        desc.user_tag = 0xA1C0_0000 | number
        if desc.uci_en:
            desc.uci_addr = job.extra.get("uci_addr", layout.uci(number))
        job.number = number
        job.index = self.tail
        self.memory.write(ring_address(layout, self.tail), desc.pack())

        # guards around the outputs, stale data in the soft buffers
        self.memory.write(desc.record_addr & ~0xFF, bytes([RECORD_GUARD]) * 256)
        self.memory.write(desc.out_addr, bytes([PAYLOAD_GUARD]) * (desc.tbs // 8 + 64))
        if desc.uci_en:
            start, end = uci_span(desc)
            self.memory.write(start, bytes([UCI_GUARD]) * (end - start))

        self.model.llr_clip, self.model.ms_offset = self.llr_clip, self.ms_offset
        job.result = predict(self.model, desc, job.beats, job.index, **job.extra.get("faults", {}))
        params = job.result.params
        busy = any(other.desc.ctx == desc.ctx and not other.extra.get("retired")
                   for other in self.jobs)
        if stale and job.result.as_new and not params.param_err and not busy:
            for cb in range(params.c):
                self.memory.write(cb_address(params, cb), bytes([SOFTBUF_STALE]) * params.cb_stride)
            job.extra["stale"] = True
        self.tail = (self.tail + 1) % self.ring_size
        self.jobs.append(job)
        for hook in self.placed_hooks:
            hook(job)
        return job

    async def post(self):
        await self.regs.write_ok(RING_TAIL, self.tail)

    async def send(self, job):
        tdata, tuser = bus_beats(job.beats, job.desc.layers, self.ignored_draw,
                                 getattr(job.desc, "m_sc", 0))
        await self.stream.send(tdata, tuser)

    async def submit(self, jobs, send=True):
        """Place jobs, advance the tail once and queue their packets in order."""
        for job in jobs:
            self.place(job)
        await self.post()
        if send:
            for job in jobs:
                await self.send(job)

    # Completion
    async def completions(self):
        """Clear DONE, read COMPLETED_COUNT, and wait on the interrupt if nothing is new."""
        regs = self.regs
        await regs.write_ok(IRQ_STATUS, IRQ_DONE)
        done = await regs.read_ok(COMPLETED_COUNT)
        if done == self.retired:
            if not int(self.dut.irq.value):
                await RisingEdge(self.dut.irq)
            await regs.write_ok(IRQ_STATUS, IRQ_DONE)
            done = await regs.read_ok(COMPLETED_COUNT)
        assert done >= self.retired, f"COMPLETED_COUNT went back from {self.retired} to {done}"
        self.retired = done
        return done

    async def wait_completed(self, count):
        while self.retired < count:
            await self.completions()
        assert self.retired == count, f"COMPLETED_COUNT {self.retired}, expected {count}"

    async def wait_fetched(self, limit=2000):
        """Poll RING_HEAD until every posted descriptor has been fetched."""
        for _ in range(limit):
            if await self.regs.read_ok(RING_HEAD) == self.tail:
                return
            for _ in range(10):
                await RisingEdge(self.dut.clk)
        raise AssertionError(f"RING_HEAD never reached {self.tail}")

    async def check_idle(self):
        status = await self.regs.read_ok(STATUS)
        assert status & 0xF03 == 0, f"STATUS {status:#x} after the last job retired"

    # Checks
    def check(self, job, softbuf=True):
        """Record, payload and soft buffers of one retired job against the model."""
        errors = []
        expected = job.result
        desc = job.desc
        record_addr = desc.record_addr & ~0xFF
        want = expected.record_bytes
        seen = self.memory.read(record_addr, len(want))
        if seen != want:
            errors.append(f"record: {record.describe_difference(want, seen)} "
                          f"(expected {want[:40].hex()}, seen {seen[:40].hex()})")
        tail = self.memory.read(record_addr + len(want), 256 - len(want))
        if tail != bytes([RECORD_GUARD]) * len(tail):
            errors.append("bytes past the record were written")

        length = desc.tbs // 8
        if expected.status & record.PARAM_ERR:
            if self.memory.read(desc.out_addr, 64) != bytes([PAYLOAD_GUARD]) * 64:
                errors.append("a rejected job wrote payload")
        else:
            seen = self.memory.read(desc.out_addr, length)
            if seen != expected.payload:
                first = next(i for i, (a, b) in enumerate(zip(seen, expected.payload)) if a != b)
                errors.append(f"payload differs from byte {first} of {length}: "
                              f"expected {expected.payload[first:first + 8].hex()}, "
                              f"seen {seen[first:first + 8].hex()}")
            after = self.memory.read(desc.out_addr + length, 64)
            if after != bytes([PAYLOAD_GUARD]) * 64:
                errors.append("bytes past the payload were written")
        if softbuf:
            for address, image in expected.softbuf_writes:
                seen = self.memory.read(address, len(image))
                if seen != image:
                    first = next(i for i, (a, b) in enumerate(zip(seen, image)) if a != b)
                    errors.append(f"soft buffer at {address:#x} differs from byte {first} "
                                  f"of {len(image)} (line {first // 32})")
                    break
                if job.extra.get("stale"):
                    rest = self.memory.read(address + len(image), expected.params.cb_stride - len(image))
                    if rest != bytes([SOFTBUF_STALE]) * len(rest):
                        errors.append(f"soft buffer at {address:#x} written above hw_new")
                        break
        if desc.uci_en:
            errors.extend(self.check_uci(job))
        if job.noiseless and not expected.status & record.PARAM_ERR and not expected.tb_crc_ok:
            errors.append("model: a noiseless TB failed its TB CRC")
        return errors

    def check_uci(self, job):
        """UCI regions byte for byte, and the guard bytes around and between them.

        A region that a UCI write error or an abort may have cut short is
        checked beat by beat, each beat either written right or untouched. For
        a noiseless job the model's own LLRs are also checked against the coded
        bits that were sent.
        """
        errors = []
        expected = job.result
        start, end = uci_span(job.desc)
        seen = self.memory.read(start, end - start)
        covered = bytearray(end - start)
        rejected = expected.status & record.PARAM_ERR
        for region in [] if rejected else expected.uci_regions:
            offset = region.address - start
            length = len(region.data)
            part = seen[offset:offset + length]
            problem = region.check(part, bytes([UCI_GUARD]) * length)
            if problem:
                errors.append(f"UCI buffer: {problem}")
            covered[offset:offset + length] = b"\x01" * length
            tx = job.extra.get("tx")
            if job.noiseless and tx is not None and expected.params.llr_clip:
                llrs = np.frombuffer(region.data, dtype=np.int8)
                problems = check_uci_llrs(tx.uci_coded[region.cls], llrs,
                                          tx.uci_punctured.get(region.cls))
                if problems:
                    errors.append(f"model: noiseless {uci.CLASS_NAMES[region.cls]} LLRs differ "
                                  f"from the coded bits: {problems[:2]}")
        stray = [n for n in range(end - start) if not covered[n] and seen[n] != UCI_GUARD]
        if stray:
            errors.append(f"UCI buffer: {len(stray)} bytes outside the regions written, the first "
                          f"at {start + stray[0]:#x}")
        return errors

    def check_all(self, jobs=None):
        """Check jobs; a soft buffer is checked only for the last job on its context."""
        jobs = self.jobs if jobs is None else jobs
        failures = []
        last = {}
        for job in self.jobs:
            if not job.result.params.param_err:
                last[job.desc.ctx] = job
        for job in jobs:
            for error in self.check(job, softbuf=last.get(job.desc.ctx) is job):
                failures.append(f"job {job.number} ({job.name}): {error}")
        assert not failures, "\n".join(failures)

    async def run(self, jobs, ahead=None, check=True):
        """Post jobs at most ahead in front of the last retired one, wait, check.

        The ring holds one entry less than its size, because a full ring
        would read as empty.
        """
        ahead = min(ahead or len(jobs), self.ring_size - 1)
        base = self.retired
        posted = 0
        while self.retired < base + len(jobs):
            waiting = posted - (self.retired - base)
            if posted < len(jobs) and waiting < ahead:
                count = min(len(jobs) - posted, ahead - waiting)
                await self.submit(jobs[posted:posted + count])
                posted += count
            else:
                await self.completions()
        assert self.retired == base + len(jobs), \
            f"COMPLETED_COUNT {self.retired}, expected {base + len(jobs)}"
        for job in jobs:
            job.extra["retired"] = True
        if check:
            self.check_all(jobs)


__all__ = ["Block", "Descriptor", "PortMonitor", "bus_beats"]
