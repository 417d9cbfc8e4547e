# =============================================================================
# axi.py : AXI4 memory, AXI4-Lite master and AXI4-Stream source
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge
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

from alm_model.recovery import response_error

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


def long_pauses(run, stall, salt):
    """Runs of up to run open cycles between stalls of stall / 2 to stall cycles."""
    draw = rng(salt)
    while True:
        for _ in range(draw.randint(1, run)):
            yield False
        for _ in range(draw.randint(stall // 2, stall)):
            yield True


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
    """Address ranges [start, end) that answer a given response, mostly SLVERR or DECERR.

    A range given a count answers that many bursts and then goes quiet, so a
    refetch after RESUME can succeed without the test racing to clear it.
    Every burst that a range answers is logged in hits. A range that answers
    OKAY or EXOKAY still carries the data, as an error range does not.
    """

    def __init__(self):
        self.read = []
        self.write = []
        self.hits = []

    def hit(self, ranges, start, length):
        return self._match(ranges, start, length) is not None

    def _match(self, ranges, start, length):
        for entry in ranges:
            begin, end, _, left = entry
            if start < end and begin < start + length and left != 0:
                return entry
        return None

    def take(self, ranges, kind, start, length, cycle):
        """(begin, end, response) of the range that one burst touches, or None.

        The range's count drops by one for the burst.
        """
        entry = self._match(ranges, start, length)
        if entry is None:
            return None
        if entry[3] is not None:
            entry[3] -= 1
        self.hits.append((kind, start, length, cycle, entry[2]))
        return tuple(entry[:3])

    def take_every(self, ranges, kind, start, length, cycle):
        """(begin, end, response) of every range that one read burst touches.

        Each beat then takes the response of the first of them that holds it,
        so one burst can mix responses. Every range's count drops by one.
        """
        taken = []
        for entry in ranges:
            if self._match([entry], start, length) is None:
                continue
            if entry[3] is not None:
                entry[3] -= 1
            self.hits.append((kind, start, length, cycle, entry[2]))
            taken.append(tuple(entry[:3]))
        return taken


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
        errors = self.owner.errors
        answers = errors.take_every(errors.read, "read", address, size * length, self.owner.cycle)
        for beat in range(length):
            word_address = ((address + beat * size) // self.byte_lanes) * self.byte_lanes
            r = self.r_channel._transaction_obj()
            r.rid = arid ^ self.owner.id_flip
            r.rlast = beat == length - 1
            resp = next((answer[2] for answer in answers if answer[0] < word_address + self.byte_lanes
                         and word_address < answer[1]), AxiResp.OKAY)
            r.rresp = resp
            if response_error(resp):
                r.rdata = 0
            else:
                r.rdata = int.from_bytes(self.read(word_address % self.size, self.byte_lanes), "little")
            await self.r_channel.send(r)


class _LatencyWrite(AxiRamWrite):
    """Write side: data lands as W beats arrive, B follows latency cycles after WLAST.

    A burst that touches an error range writes nothing and answers the
    range's error. A burst that touches an OKAY or EXOKAY range writes its
    data and answers that response.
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
            due = self.owner.cycle + self.owner.write_latency
            delay = self.owner.write_delay
            if delay is not None:
                awid = int(getattr(aw, "awid", 0))
                due = max(due + delay(awid), self.owner.last_due.get(awid, 0))
                self.owner.last_due[awid] = due
            pending.append((due, b))
            arrived.set()

    async def _take_burst(self, aw):
        awid = int(getattr(aw, "awid", 0))
        address = int(aw.awaddr)
        length = int(getattr(aw, "awlen", 0)) + 1
        size = 2 ** int(getattr(aw, "awsize", self.max_burst_size))
        burst = AxiBurstType(int(getattr(aw, "awburst", AxiBurstType.INCR)))
        assert burst == AxiBurstType.INCR, "only INCR bursts are modeled"
        assert 0x1000 - (address & 0xFFF) >= size * length, "burst crosses 4 KiB"
        errors = self.owner.errors
        answer = errors.take(errors.write, "write", address, size * length, self.owner.cycle)
        failed = answer if answer is not None and response_error(answer[2]) else None
        beats = []
        for beat in range(length):
            w = await self.w_channel.recv()
            assert int(w.wlast) == (beat == length - 1), f"WLAST wrong on beat {beat} of {length}"
            strobe = int(getattr(w, "wstrb", self.strb_mask)) if self.wstrb_present else self.strb_mask
            beats.append((int(w.wdata), strobe))
        if failed is None:
            for beat, (data, strobe) in enumerate(beats):
                word_address = ((address + beat * size) // self.byte_lanes) * self.byte_lanes
                raw = data.to_bytes(self.byte_lanes, "little")
                for lane in range(self.byte_lanes):
                    if strobe >> lane & 1:
                        self.write((word_address + lane) % self.size, raw[lane:lane + 1])
        self.owner.writes.append((address, length, failed is not None))
        if self.owner.watch and self.owner.errors.hit([[*self.owner.watch, None, None]],
                                                      address, size * length):
            data = b"".join(value.to_bytes(self.byte_lanes, "little") for value, _ in beats)
            self.owner.watched.append((address, data, failed is not None))
        b = self.b_channel._transaction_obj()
        b.bid = awid ^ self.owner.id_flip
        b.bresp = AxiResp.OKAY if answer is None else answer[2]
        return b

    async def _respond(self, pending, arrived):
        while True:
            while not pending:
                arrived.clear()
                await arrived.wait()
            # a delay set after the memory was built takes effect from here
            if self.owner.write_delay is not None:
                await self._respond_by_due(pending)
                return
            due, b = pending.popleft()
            while self.owner.cycle < due:
                await RisingEdge(self.clock)
            await self.b_channel.send(b)

    async def _respond_by_due(self, pending):
        """Send each response once due, earliest first, whatever the order of their AWs.

        Dues never fall within one ID, so each ID keeps its AW order as AXI4
        requires, while IDs overtake one another.
        """
        while True:
            await RisingEdge(self.clock)
            ready = sorted((entry for entry in enumerate(pending) if entry[1][0] <= self.owner.cycle),
                           key=lambda entry: (entry[1][0], entry[0]))
            for position in sorted((entry[0] for entry in ready), reverse=True):
                del pending[position]
            for _, (_, b) in ready:
                await self.b_channel.send(b)


class AxiMemory:
    """AXI4 slave memory for the block's master port.

    Reads and writes answer after a fixed latency in cycles, every channel can
    be given random backpressure, and address ranges can answer any response. The
    model watches the block's reset and drops everything in flight when it is
    asserted, because a response left over from before a reset would be taken
    as new.

    With write_delay, a function of AWID giving extra cycles per burst, write
    responses leave in order of their due cycle, so responses of different
    IDs overtake one another and those of one ID stay in order.
    """

    def __init__(self, dut, prefix="m_axi", clock=None, reset=None, read_latency=MEMORY_LATENCY,
                 write_latency=MEMORY_LATENCY, outstanding=OUTSTANDING, size=2**40,
                 write_delay=None):
        clock = clock if clock is not None else dut.clk
        reset = reset if reset is not None else dut.rst_n
        self.clock = clock
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.outstanding = outstanding
        self.errors = ErrorRanges()
        self.reads = []
        self.writes = []
        self.watch = None
        self.watched = []
        self.id_flip = 0
        self.cycle = 0
        self.write_delay = write_delay
        self.last_due = {}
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
                # clearing the generator keeps its last value, which may be a pause
                channel.clear_pause_generator()
                channel.pause = False

    # Error injection
    def fail_reads(self, start, end, resp=AxiResp.SLVERR, count=None):
        """Read beats in [start, end) answer resp, for count bursts or until cleared."""
        self.errors.read.append([start, end, AxiResp(resp), count])

    def fail_writes(self, start, end, resp=AxiResp.SLVERR, count=None):
        """Write bursts touching [start, end) write nothing and answer resp."""
        self.errors.write.append([start, end, AxiResp(resp), count])

    def watch_writes(self, start, end):
        """Keep the data of every write burst into [start, end), failed or not, in watched."""
        self.watch = (start, end)
        self.watched = []

    def clear_errors(self):
        self.errors.read.clear()
        self.errors.write.clear()

    def answer_wrong_ids(self, flip=1):
        """Invert these bits of every R and B ID, for tests of the ID checks."""
        self.id_flip = flip

    # Contents
    def read(self, address, length):
        return bytes(self.mem[address:address + length])

    def write(self, address, data):
        self.mem[address:address + len(data)] = bytes(data)


# =============================================================================
# Response IDs
# =============================================================================


class ResponseIds:
    """Fails the running test on an R or B beat whose ID is not its request's.

    The memory answers reads in AR order and writes in AW order, so every beat
    belongs to the oldest burst still open on its side. A reset drops the
    bursts in flight, as it does in the memory. A port with one side only is
    checked with read or write set to False.
    """

    def __init__(self, dut, prefix="m_axi", clock=None, reset=None, read=True, write=True):
        self.clock = clock if clock is not None else dut.clk
        self.reset = reset if reset is not None else dut.rst_n
        names = []
        if read:
            names += ["arvalid", "arready", "arid", "rvalid", "rready", "rid", "rlast"]
        if write:
            names += ["awvalid", "awready", "awid", "bvalid", "bready", "bid"]
        self.read, self.write = read, write
        self.signal = {name: getattr(dut, f"{prefix}_{name}") for name in names}
        self.reads = deque()
        self.writes = deque()
        self.beats = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _high(self, *names):
        return all(int(self.signal[name].value) for name in names)

    def _value(self, name):
        return int(self.signal[name].value)

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            await ReadOnly()
            if not int(self.reset.value):
                self.reads.clear()
                self.writes.clear()
                continue
            if self.read:
                self._check_read()
            if self.write:
                self._check_write()

    def _check_read(self):
        if self._high("arvalid", "arready"):
            self.reads.append(self._value("arid"))
        if self._high("rvalid", "rready"):
            rid = self._value("rid")
            assert self.reads, f"R beat with ID {rid} and no read burst open"
            assert rid == self.reads[0], f"R beat with ID {rid} answers a read burst with ID {self.reads[0]}"
            self.beats += 1
            if self._value("rlast"):
                self.reads.popleft()

    def _check_write(self):
        if self._high("awvalid", "awready"):
            self.writes.append(self._value("awid"))
        if self._high("bvalid", "bready"):
            bid = self._value("bid")
            assert self.writes, f"B with ID {bid} and no write burst open"
            assert bid == self.writes[0], f"B with ID {bid} answers a write burst with ID {self.writes[0]}"
            self.beats += 1
            self.writes.popleft()


# =============================================================================
# Port log
# =============================================================================


class PortLog:
    """Cycle-stamped handshakes on the block's master, stream and register ports.

    Entries are (cycle, id, address, beats) for AR and AW, (cycle, id, resp)
    for the last R beat and for B, and (cycle, address) for register writes at
    their write response. Packet n of the stream starts at starts[n] and ends
    at tlast[n]. Cycles count rising edges from start().
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.ar, self.r_last, self.aw, self.b = [], [], [], []
        self.register_writes = []
        self.beats = 0
        self.starts, self.tlast = [], []
        self.task = None
        self._lite_aw = deque()

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        settled = ReadOnly()
        rst_n = dut.rst_n
        ar = (dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_arid, dut.m_axi_araddr,
              dut.m_axi_arlen)
        r = dut.m_axi_rvalid, dut.m_axi_rready, dut.m_axi_rlast, dut.m_axi_rid, dut.m_axi_rresp
        aw = (dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awid, dut.m_axi_awaddr,
              dut.m_axi_awlen)
        b = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid, dut.m_axi_bresp
        stream = dut.s_axis_tvalid, dut.s_axis_tready, dut.s_axis_tlast
        lite_aw = dut.s_axil_awvalid, dut.s_axil_awready, dut.s_axil_awaddr
        lite_b = dut.s_axil_bvalid, dut.s_axil_bready
        while True:
            await edge
            self.cycle += 1
            await settled
            if not int(rst_n.value):
                self._lite_aw.clear()
                continue
            cycle = self.cycle
            if int(ar[0].value) and int(ar[1].value):
                self.ar.append((cycle, int(ar[2].value), int(ar[3].value), int(ar[4].value) + 1))
            if int(r[0].value) and int(r[1].value) and int(r[2].value):
                self.r_last.append((cycle, int(r[3].value), int(r[4].value)))
            if int(aw[0].value) and int(aw[1].value):
                self.aw.append((cycle, int(aw[2].value), int(aw[3].value), int(aw[4].value) + 1))
            if int(b[0].value) and int(b[1].value):
                self.b.append((cycle, int(b[2].value), int(b[3].value)))
            if int(stream[0].value) and int(stream[1].value):
                if len(self.starts) == len(self.tlast):
                    self.starts.append(cycle)
                self.beats += 1
                if int(stream[2].value):
                    self.tlast.append(cycle)
            if int(lite_aw[0].value) and int(lite_aw[1].value):
                self._lite_aw.append(int(lite_aw[2].value))
            if int(lite_b[0].value) and int(lite_b[1].value) and self._lite_aw:
                self.register_writes.append((cycle, self._lite_aw.popleft()))

    # Queries
    def writes_to(self, start, end, ident=None):
        """AW entries whose burst starts in [start, end)."""
        return [entry for entry in self.aw
                if start <= entry[2] < end and (ident is None or entry[1] == ident)]

    def reads_of(self, start, end, ident=None):
        return [entry for entry in self.ar
                if start <= entry[2] < end and (ident is None or entry[1] == ident)]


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
            self.source.pause = False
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


class DelayedResponses:
    """Stands in for the B channel source: every response leaves after a fixed delay."""

    def __init__(self, channel, bench, latency):
        self.channel = channel
        self.bench = bench
        self.latency = latency
        self.queue = deque()
        self._transaction_obj = channel._transaction_obj
        cocotb.start_soon(self._drain())

    async def send(self, response):
        self.queue.append((self.bench.cycle + self.latency, response))

    def clear(self):
        self.queue.clear()
        self.channel.clear()

    async def _drain(self):
        while True:
            await RisingEdge(self.bench.dut.clk)
            while self.queue and self.queue[0][0] <= self.bench.cycle:
                await self.channel.send(self.queue.popleft()[1])
