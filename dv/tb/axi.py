# =============================================================================
# axi.py : AXI4 memory, AXI4-Lite master and AXI4-Stream source
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import (
    AxiBus,
    AxiLiteBus,
    AxiLiteMaster,
    AxiResp,
    AxiStreamBus,
    AxiStreamFrame,
    AxiStreamSource,
)
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiBurstType
from cocotbext.axi.sparse_memory import SparseMemory

from .seeds import rng

MEMORY_LATENCY = 200
OUTSTANDING = 32


# =============================================================================
# Pacing and backpressure generators
# =============================================================================


def random_pauses(probability, salt):
    """Pause in each cycle with the given probability, from a fixed seed."""
    draw = rng(salt)
    while True:
        yield draw.random() < probability


def paced(interval):
    """Allow one transfer every interval cycles on average (3.5 gives 2 in 7)."""
    credit = 1.0
    while True:
        if credit >= 1.0:
            credit -= 1.0
            yield False
        else:
            yield True
        credit += 1.0 / interval


# =============================================================================
# AXI4 memory with latency and error injection
# =============================================================================


class ErrorRanges:
    """Address ranges [start, end) that answer SLVERR."""

    def __init__(self):
        self.read = []
        self.write = []

    def hit(self, ranges, start, length):
        return any(start < end and begin < start + length for begin, end in ranges)


class _LatencyRead(AxiRamRead):
    """Read side: every burst's first beat is offered latency cycles after AR.

    Bursts are answered in order of their AR, and up to OUTSTANDING may wait.
    """

    def __init__(self, owner, bus, clock, reset, reset_active_level, mem):
        self.owner = owner
        self._responder = None
        super().__init__(bus, clock, reset, reset_active_level=reset_active_level, mem=mem)
        self.ar_channel.queue_occupancy_limit = owner.outstanding

    def _handle_reset(self, state):
        if state and self._responder is not None:
            self._responder.cancel()
            self._responder = None
        super()._handle_reset(state)

    async def _process_read(self):
        pending = deque()
        arrived = Event()
        self._responder = cocotb.start_soon(self._respond(pending, arrived))
        while True:
            ar = await self.ar_channel.recv()
            pending.append((self.owner.cycle + self.owner.read_latency, ar))
            arrived.set()

    async def _respond(self, pending, arrived):
        while True:
            while not pending:
                arrived.clear()
                await arrived.wait()
            due, ar = pending.popleft()
            while self.owner.cycle < due:
                await RisingEdge(self.clock)
            await self._send_burst(ar)

    async def _send_burst(self, ar):
        arid = int(getattr(ar, "arid", 0))
        address = int(ar.araddr)
        length = int(getattr(ar, "arlen", 0)) + 1
        size = 2 ** int(getattr(ar, "arsize", self.max_burst_size))
        burst = AxiBurstType(int(getattr(ar, "arburst", AxiBurstType.INCR)))
        assert burst == AxiBurstType.INCR, "only INCR bursts are modeled"
        assert 0x1000 - (address & 0xFFF) >= size * length, "burst crosses 4 KiB"
        self.owner.reads.append((address, length))
        for beat in range(length):
            word_address = ((address + beat * size) // self.byte_lanes) * self.byte_lanes
            r = self.r_channel._transaction_obj()
            r.rid = arid
            r.rlast = beat == length - 1
            if self.owner.errors.hit(self.owner.errors.read, word_address, self.byte_lanes):
                r.rresp = AxiResp.SLVERR
                r.rdata = 0
            else:
                r.rresp = AxiResp.OKAY
                r.rdata = int.from_bytes(self.read(word_address % self.size, self.byte_lanes), "little")
            await self.r_channel.send(r)


class _LatencyWrite(AxiRamWrite):
    """Write side: data lands as W beats arrive, B follows latency cycles after WLAST.

    A burst that touches an error range writes nothing and answers SLVERR.
    """

    def __init__(self, owner, bus, clock, reset, reset_active_level, mem):
        self.owner = owner
        self._responder = None
        super().__init__(bus, clock, reset, reset_active_level=reset_active_level, mem=mem)
        self.aw_channel.queue_occupancy_limit = owner.outstanding

    def _handle_reset(self, state):
        if state and self._responder is not None:
            self._responder.cancel()
            self._responder = None
        super()._handle_reset(state)

    async def _process_write(self):
        pending = deque()
        arrived = Event()
        self._responder = cocotb.start_soon(self._respond(pending, arrived))
        while True:
            aw = await self.aw_channel.recv()
            b = await self._take_burst(aw)
            pending.append((self.owner.cycle + self.owner.write_latency, b))
            arrived.set()

    async def _take_burst(self, aw):
        awid = int(getattr(aw, "awid", 0))
        address = int(aw.awaddr)
        length = int(getattr(aw, "awlen", 0)) + 1
        size = 2 ** int(getattr(aw, "awsize", self.max_burst_size))
        burst = AxiBurstType(int(getattr(aw, "awburst", AxiBurstType.INCR)))
        assert burst == AxiBurstType.INCR, "only INCR bursts are modeled"
        assert 0x1000 - (address & 0xFFF) >= size * length, "burst crosses 4 KiB"
        failed = self.owner.errors.hit(self.owner.errors.write, address, size * length)
        beats = []
        for beat in range(length):
            w = await self.w_channel.recv()
            assert int(w.wlast) == (beat == length - 1), f"WLAST wrong on beat {beat} of {length}"
            strobe = int(getattr(w, "wstrb", self.strb_mask)) if self.wstrb_present else self.strb_mask
            beats.append((int(w.wdata), strobe))
        if not failed:
            for beat, (data, strobe) in enumerate(beats):
                word_address = ((address + beat * size) // self.byte_lanes) * self.byte_lanes
                raw = data.to_bytes(self.byte_lanes, "little")
                for lane in range(self.byte_lanes):
                    if strobe >> lane & 1:
                        self.write((word_address + lane) % self.size, raw[lane:lane + 1])
        self.owner.writes.append((address, length, failed))
        b = self.b_channel._transaction_obj()
        b.bid = awid
        b.bresp = AxiResp.SLVERR if failed else AxiResp.OKAY
        return b

    async def _respond(self, pending, arrived):
        while True:
            while not pending:
                arrived.clear()
                await arrived.wait()
            due, b = pending.popleft()
            while self.owner.cycle < due:
                await RisingEdge(self.clock)
            await self.b_channel.send(b)


class AxiMemory:
    """AXI4 slave memory for the block's master port.

    Reads and writes answer after a fixed latency in cycles, every channel can
    be given random backpressure, and address ranges can answer SLVERR. The
    model watches the block's reset and drops everything in flight when it is
    asserted, because a response left over from before a reset would be taken
    as new.
    """

    def __init__(self, dut, prefix="m_axi", clock=None, reset=None, read_latency=MEMORY_LATENCY,
                 write_latency=MEMORY_LATENCY, outstanding=OUTSTANDING, size=2**40):
        clock = clock if clock is not None else dut.clk
        reset = reset if reset is not None else dut.rst_n
        self.clock = clock
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.outstanding = outstanding
        self.errors = ErrorRanges()
        self.reads = []
        self.writes = []
        self.cycle = 0
        self.mem = SparseMemory(size)
        bus = AxiBus.from_prefix(dut, prefix)
        self.write_if = _LatencyWrite(self, bus.write, clock, reset, False, self.mem)
        self.read_if = _LatencyRead(self, bus.read, clock, reset, False, self.mem)
        self._counter = cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1

    # Backpressure
    def backpressure(self, probability, salt=100):
        """Random stalls on AR, R, AW, W and B, each from its own seed."""
        channels = [self.read_if.ar_channel, self.read_if.r_channel, self.write_if.aw_channel,
                    self.write_if.w_channel, self.write_if.b_channel]
        for index, channel in enumerate(channels):
            if probability > 0:
                channel.set_pause_generator(random_pauses(probability, salt + index))
            else:
                channel.clear_pause_generator()

    # Error injection
    def fail_reads(self, start, end):
        self.errors.read.append((start, end))

    def fail_writes(self, start, end):
        self.errors.write.append((start, end))

    def clear_errors(self):
        self.errors.read.clear()
        self.errors.write.clear()

    # Contents
    def read(self, address, length):
        return bytes(self.mem[address:address + length])

    def write(self, address, data):
        self.mem[address:address + len(data)] = bytes(data)


# =============================================================================
# AXI4-Lite register master
# =============================================================================


class RegisterMaster:
    """32-bit register accesses through the AXI4-Lite slave port."""

    def __init__(self, dut, prefix="s_axil", clock=None, reset=None):
        clock = clock if clock is not None else dut.clk
        reset = reset if reset is not None else dut.rst_n
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, prefix), clock, reset,
                                    reset_active_level=False)

    async def write(self, address, value):
        """Write one word; returns the response code."""
        result = await self.master.write(address, int(value).to_bytes(4, "little"))
        return int(result.resp)

    async def read(self, address):
        """Read one word; returns (value, response code)."""
        result = await self.master.read(address, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == AxiResp.OKAY, f"write of 0x{address:x} answered {resp}"

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == AxiResp.OKAY, f"read of 0x{address:x} answered {resp}"
        return value


# =============================================================================
# AXI4-Stream source
# =============================================================================


class StreamSource:
    """Beats with a TUSER value each, at a chosen pace, on the stream input."""

    def __init__(self, dut, prefix="s_axis", clock=None, reset=None):
        clock = clock if clock is not None else dut.clk
        reset = reset if reset is not None else dut.rst_n
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, prefix), clock, reset,
                                      reset_active_level=False)
        self.byte_lanes = self.source.byte_lanes

    def pace(self, interval=1.0):
        """One beat every interval cycles on average; 1 means every cycle."""
        if interval <= 1.0:
            self.source.clear_pause_generator()
        else:
            self.source.set_pause_generator(paced(interval))

    def stall(self, probability, salt=200):
        """Random gaps in the stream instead of a fixed pace."""
        self.source.set_pause_generator(random_pauses(probability, salt))

    async def send(self, beats, users):
        """Queue one packet: beats are integers of the bus width, users one per beat.

        TLAST is set on the packet's last beat.
        """
        assert beats and len(beats) == len(users), "one TUSER value per beat"
        data = b"".join(int(b).to_bytes(self.byte_lanes, "little") for b in beats)
        tuser = [u for u in users for _ in range(self.byte_lanes)]
        await self.source.send(AxiStreamFrame(tdata=data, tuser=tuser))

    async def wait(self):
        await self.source.wait()

    def idle(self):
        return self.source.idle()
