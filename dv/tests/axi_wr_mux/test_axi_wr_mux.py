# =============================================================================
# test_axi_wr_mux.py : random bursts through the AXI write sharing
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000

BEAT           = 32
MAX_BEATS      = 16
PAGE           = 4096
OKAY           = 0
SLVERR         = 2
AW_FIELDS      = (5, 1, 0b0011, 0)      # awsize, awburst, awcache, awprot
ERROR_BIT      = 1 << 39
MEMORY_AW_SLOTS = 8
W_START_BOUND  = 4
GRANT_BOUND    = 2            # grants to others while one request waits
WATCHDOG       = 200_000

REQUESTERS = {
    "harq": dict(id=2, base=0x01_0000_0000),
    "out":  dict(id=3, base=0x02_0000_0000),
    "uci":  dict(id=4, base=0x03_0000_0000),
}


# =============================================================================
# Stimulus
# =============================================================================


@dataclass
class Burst:
    address: int
    data: list
    strobes: list
    error: bool
    gap: int
    beats_taken: int = 0

    @property
    def resp(self):
        return SLVERR if self.error else OKAY


def make_burst(draw, base, error_rate, gap_rate):
    beats = draw.randint(1, MAX_BEATS)
    page = draw.randrange(8)
    offset = draw.randrange(0, (PAGE - beats * BEAT) // BEAT + 1) * BEAT
    error = draw.random() < error_rate
    address = base + page * PAGE + offset + (ERROR_BIT if error else 0)
    data = [draw.getrandbits(8 * BEAT) for _ in range(beats)]
    if draw.random() < 0.5:
        strobes = [(1 << BEAT) - 1] * beats
    else:
        strobes = [draw.getrandbits(BEAT) for _ in range(beats)]
    gap = 0 if draw.random() >= gap_rate else draw.randint(1, 20)
    return Burst(address, data, strobes, error, gap)


# =============================================================================
# Requester model
# =============================================================================


class Requester:
    """Raises AW only for a buffered burst and offers its data from then on.

    A requester with a buffer of several bursts can have that many AWs raised
    ahead of the W data.
    """

    def __init__(self, name, dut, draw, b_busy, depth):
        self.name = name
        self.depth = depth
        self.id = REQUESTERS[name]["id"]
        self.dut = dut
        self.draw = draw
        self.b_busy = b_busy
        self.clear()

    def clear(self):
        self.pending = deque()
        self.issued = []            # every burst offered on AW, in order
        self.aw = None
        self.wait = 0
        self.w_queue = deque()
        self.b_queue = deque()
        self.responses = 0
        self.b_ready = 0
        self.grants = 0

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    def busy(self):
        return bool(self.pending or self.aw or self.w_queue or self.b_queue)

    def drive(self):
        if self.aw is None and self.pending and len(self.w_queue) < self.depth:
            if self.wait < self.pending[0].gap:
                self.wait += 1
            else:
                self.wait = 0
                self.aw = self.pending.popleft()
                self.issued.append(self.aw)
                self.w_queue.append(self.aw)
        self.port("aw_valid").value = int(self.aw is not None)
        if self.aw is not None:
            self.port("aw_addr").value = self.aw.address
            self.port("aw_len").value = len(self.aw.data) - 1

        if self.w_queue:
            burst = self.w_queue[0]
            beat = burst.beats_taken
            self.port("w_valid").value = 1
            self.port("w_data").value = burst.data[beat]
            self.port("w_strb").value = burst.strobes[beat]
            self.port("w_last").value = int(beat == len(burst.data) - 1)
        else:
            self.port("w_valid").value = 0
            self.port("w_last").value = 0

        self.b_ready = int(self.draw.random() >= self.b_busy)
        self.port("b_ready").value = self.b_ready

    def idle_outputs(self):
        for signal in ("aw_valid", "aw_addr", "aw_len", "w_valid", "w_data", "w_strb", "w_last",
                       "b_ready"):
            self.port(signal).value = 0


# =============================================================================
# Memory model on the master port
# =============================================================================


@dataclass
class Received:
    id: int
    address: int
    beats: int
    burst: object
    cycle: int
    data: list = field(default_factory=list)
    first_w: int = -1


class Memory:
    """AXI4 write slave with random ready, response latency and SLVERR by address.

    Responses of different IDs may leave in any order, those of one ID in
    order. Data is written at WLAST unless the burst answers SLVERR.
    """

    def __init__(self, dut, draw, aw_busy, w_busy, latency):
        self.dut = dut
        self.draw = draw
        self.aw_busy = aw_busy
        self.w_busy = w_busy
        self.latency = latency
        self.clear()

    def clear(self):
        self.bytes = {}
        self.bursts = deque()       # AW taken, data not complete
        self.responses = []         # [due, id, resp]
        self.b = None
        self.aw_ready = 0
        self.w_ready = 0

    def drive(self, cycle):
        dut = self.dut
        self.aw_ready = int(len(self.bursts) < MEMORY_AW_SLOTS and self.draw.random() >= self.aw_busy)
        self.w_ready = int(bool(self.bursts) and self.draw.random() >= self.w_busy)
        dut.m_axi_awready.value = self.aw_ready
        dut.m_axi_wready.value = self.w_ready

        if self.b is None:
            heads = {}
            for entry in self.responses:
                heads.setdefault(entry[1], entry)
            due = [entry for entry in heads.values() if entry[0] <= cycle]
            if due:
                self.b = self.draw.choice(due)
                self.responses.remove(self.b)
        dut.m_axi_bvalid.value = int(self.b is not None)
        if self.b is not None:
            dut.m_axi_bid.value = self.b[1]
            dut.m_axi_bresp.value = self.b[2]

    def land(self, received, cycle):
        resp = SLVERR if received.address & ERROR_BIT else OKAY
        if resp == OKAY:
            for beat, (data, strobe) in enumerate(received.data):
                address = received.address + beat * BEAT
                for lane in range(BEAT):
                    if strobe >> lane & 1:
                        self.bytes[address + lane] = (data >> (8 * lane)) & 0xFF
        self.responses.append([cycle + self.draw.randint(*self.latency), received.id, resp])

    def idle_outputs(self):
        for signal in ("awready", "wready", "bvalid", "bid", "bresp"):
            getattr(self.dut, f"m_axi_{signal}").value = 0


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, aw_busy=0.3, w_busy=0.3, b_busy=0.3, latency=(0, 40), depth=2):
        self.dut = dut
        self.draw = rng(salt)
        self.requesters = [Requester(name, dut, rng(salt + 1 + n), b_busy, depth)
                           for n, name in enumerate(REQUESTERS)]
        self.by_id = {r.id: r for r in self.requesters}
        self.memory = Memory(dut, rng(salt + 10), aw_busy, w_busy, latency)
        self.errors = []
        self.cycle = 0
        self.clear_counters()

    def clear_counters(self):
        self.accepted = {r.id: 0 for r in self.requesters}
        self.passed = {r.id: 0 for r in self.requesters}
        self.last_w_end = 0
        self.in_burst = False
        self.held = {}
        self.max_passed = 0
        self.max_w_start = 0

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def load(self, count, error_rate=0.1, gap_rate=0.5):
        for requester in self.requesters:
            base = REQUESTERS[requester.name]["base"]
            for _ in range(count):
                requester.pending.append(make_burst(self.draw, base, error_rate, gap_rate))

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        for requester in self.requesters:
            requester.idle_outputs()
        self.memory.idle_outputs()
        self.watchdog = Watchdog(dut.clk, WATCHDOG).start()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.reset(5)
        channels = handshakes(dut, "harq_aw_", "harq_w_", "harq_b_", "out_aw_", "out_w_", "out_b_",
                              "m_axi_aw", "m_axi_w", "m_axi_b")
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()

    async def reset(self, cycles):
        """Reset the block, the requesters and the memory together."""
        self.dut.rst_n.value = 0
        for requester in self.requesters:
            requester.clear()
            requester.idle_outputs()
        self.memory.clear()
        self.memory.idle_outputs()
        self.clear_counters()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.check_reset_outputs()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def check_reset_outputs(self):
        dut = self.dut
        names = ["m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"]
        for requester in self.requesters:
            names += [f"{requester.name}_{s}" for s in ("aw_ready", "w_ready", "b_valid")]
        for name in names:
            if str(getattr(dut, name).value) != "0":
                self.fail(f"{name} is {getattr(dut, name).value} in reset")

    async def run(self, cycles=None):
        """Run cycles, or until every requester is done when cycles is None."""
        count = 0
        while True:
            if cycles is not None and count >= cycles:
                return
            if cycles is None and not any(r.busy() for r in self.requesters) \
                    and not self.memory.bursts and not self.memory.responses and self.memory.b is None:
                return
            await self.step()
            count += 1

    async def step(self):
        """One cycle: drive at the falling edge, sample the handshakes of the next rising edge."""
        dut = self.dut
        for requester in self.requesters:
            requester.drive()
        self.memory.drive(self.cycle)
        await ReadOnly()
        self.sample()
        await FallingEdge(dut.clk)
        self.cycle += 1

    # -------------------------------------------------------------------------
    # Checks, sampled before each rising edge
    # -------------------------------------------------------------------------

    def sample(self):
        dut = self.dut
        memory = self.memory

        # requester AW grants and fairness
        granted = []
        for requester in self.requesters:
            if requester.aw is not None and int(requester.port("aw_ready").value):
                granted.append(requester)
        if len(granted) > 1:
            self.fail(f"{len(granted)} requesters granted in one cycle")
        for requester in granted:
            for other in self.requesters:
                if other is requester:
                    continue
                if other.aw is not None:
                    self.passed[other.id] += 1
                    self.max_passed = max(self.max_passed, self.passed[other.id])
                    if self.passed[other.id] > GRANT_BOUND:
                        self.fail(f"{other.name} passed over {self.passed[other.id]} times "
                                  "while it waited")
                else:
                    self.passed[other.id] = 0
            self.passed[requester.id] = 0
            requester.b_queue.append(requester.aw)
            requester.aw = None

        # requester W and B
        for requester in self.requesters:
            if requester.w_queue and int(requester.port("w_ready").value):
                burst = requester.w_queue[0]
                burst.beats_taken += 1
                if burst.beats_taken == len(burst.data):
                    requester.w_queue.popleft()
            if int(requester.port("b_valid").value) and requester.b_ready:
                resp = int(requester.port("b_resp").value)
                if not requester.b_queue:
                    self.fail(f"{requester.name} got a B with no burst outstanding")
                else:
                    burst = requester.b_queue.popleft()
                    if resp != burst.resp:
                        self.fail(f"{requester.name} burst {burst.address:#x} answered {resp}, "
                                  f"expected {burst.resp}")
                requester.responses += 1

        # master AW
        if int(dut.m_axi_awvalid.value) and memory.aw_ready:
            awid = int(dut.m_axi_awid.value)
            address = int(dut.m_axi_awaddr.value)
            beats = int(dut.m_axi_awlen.value) + 1
            fields = (int(dut.m_axi_awsize.value), int(dut.m_axi_awburst.value),
                      int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value))
            if fields != AW_FIELDS:
                self.fail(f"AW size/burst/cache/prot {fields}")
            if address % PAGE + beats * BEAT > PAGE:
                self.fail(f"burst at {address:#x} of {beats} beats crosses 4 KB")
            requester = self.by_id.get(awid)
            burst = None
            if requester is None:
                self.fail(f"AW with unknown ID {awid}")
            else:
                index = self.accepted[awid]
                if index >= len(requester.issued):
                    self.fail(f"AW on ID {awid} that {requester.name} never issued")
                else:
                    burst = requester.issued[index]
                    if (address, beats) != (burst.address, len(burst.data)):
                        self.fail(f"AW {index} of {requester.name} is {address:#x}/{beats}, "
                                  f"expected {burst.address:#x}/{len(burst.data)}")
                self.accepted[awid] = index + 1
            memory.bursts.append(Received(awid, address, beats, burst, self.cycle))

        self.check_held("aw", memory.aw_ready, ("awid", "awaddr", "awlen"))
        self.check_held("w", memory.w_ready, ("wdata", "wstrb", "wlast"))

        # master W: order, timing, data
        w_valid = int(dut.m_axi_wvalid.value)
        if w_valid and not memory.bursts and not int(dut.m_axi_awvalid.value):
            self.fail("WVALID with no AW issued")
        if memory.bursts:
            head = memory.bursts[0]
            if self.in_burst and not w_valid:
                self.fail(f"WVALID dropped inside the burst at {head.address:#x}")
            if head.first_w < 0:
                waited = self.cycle - max(head.cycle, self.last_w_end)
                if waited > W_START_BOUND:
                    self.fail(f"no WVALID within {W_START_BOUND} cycles of the AW at "
                              f"{head.address:#x}")
                if w_valid or waited > W_START_BOUND:
                    head.first_w = self.cycle
                    self.max_w_start = max(self.max_w_start, waited)
        if w_valid and memory.w_ready:
            head = memory.bursts[0]
            last = int(dut.m_axi_wlast.value)
            beat = len(head.data)
            head.data.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value)))
            if last != (beat == head.beats - 1):
                self.fail(f"WLAST {last} on beat {beat} of {head.beats} at {head.address:#x}")
            if head.burst is not None and beat < len(head.burst.data):
                expected = (head.burst.data[beat], head.burst.strobes[beat])
                if head.data[-1] != expected:
                    self.fail(f"beat {beat} of {head.address:#x} (ID {head.id}) has wrong "
                              "data or strobes")
            self.in_burst = not last
            if last or beat == head.beats - 1:
                memory.bursts.popleft()
                memory.land(head, self.cycle)
                self.last_w_end = self.cycle + 1
                self.in_burst = False
        elif w_valid:
            self.in_burst = True

        # master B
        if memory.b is not None and int(dut.m_axi_bready.value):
            memory.b = None

    def check_held(self, channel, ready, payload):
        """A valid without ready must stay, with the same payload, to the next cycle."""
        dut = self.dut
        valid = int(getattr(dut, f"m_axi_{channel}valid").value)
        values = None
        if valid:
            values = tuple(str(getattr(dut, f"m_axi_{name}").value) for name in payload)
        before = self.held.get(channel)
        if before is not None and (not valid or values != before):
            self.fail(f"{channel.upper()} changed or dropped before its handshake")
        self.held[channel] = values if valid and not ready else None

    # -------------------------------------------------------------------------
    # End of traffic
    # -------------------------------------------------------------------------

    def expected_bytes(self):
        expected = {}
        for requester in self.requesters:
            for burst in requester.issued:
                if burst.error:
                    continue
                for beat, (data, strobe) in enumerate(zip(burst.data, burst.strobes)):
                    for lane in range(BEAT):
                        if strobe >> lane & 1:
                            expected[burst.address + beat * BEAT + lane] = (data >> (8 * lane)) & 0xFF
        return expected

    def finish(self, label):
        for requester in self.requesters:
            if requester.responses != len(requester.issued):
                self.fail(f"{requester.name}: {requester.responses} responses for "
                          f"{len(requester.issued)} bursts")
        expected = self.expected_bytes()
        wrong = [a for a in expected if self.memory.bytes.get(a) != expected[a]]
        extra = [a for a in self.memory.bytes if a not in expected]
        if wrong:
            self.fail(f"{len(wrong)} bytes wrong in memory, first at {wrong[0]:#x}")
        if extra:
            self.fail(f"{len(extra)} bytes written outside the bursts, first at {extra[0]:#x}")
        self.dut._log.info(f"{label}: {sum(len(r.issued) for r in self.requesters)} bursts, "
                           f"{len(expected)} bytes, {self.cycle} cycles, most grants to others "
                           f"while one waited {self.max_passed}, longest W start {self.max_w_start} cycles")
        assert not self.errors, "\n".join(self.errors)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def random_traffic(dut):
    """Random bursts, gaps, strobes, backpressure, latency and SLVERR."""
    bench = Bench(dut, salt=1)
    await bench.start()
    bench.load(300)
    await bench.run()
    bench.finish("random traffic")


@cocotb.test()
async def both_busy(dut):
    """Back-to-back bursts on every requester: fairness and W hand-over."""
    bench = Bench(dut, salt=2, aw_busy=0.1, w_busy=0.1, b_busy=0.1, latency=(0, 8), depth=4)
    await bench.start()
    bench.load(120, error_rate=0.05, gap_rate=0.0)
    await bench.run()
    assert bench.max_passed >= 2, "no request waited through both other requesters' grants"
    bench.finish("both busy")


@cocotb.test()
async def free_running_memory(dut):
    """No backpressure and no response latency, so the sharing itself sets the pace."""
    bench = Bench(dut, salt=3, aw_busy=0.0, w_busy=0.0, b_busy=0.0, latency=(0, 0))
    await bench.start()
    bench.load(100, error_rate=0.1, gap_rate=0.0)
    await bench.run()
    bench.finish("free-running memory")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with bursts in flight, the memory reset too, then clean traffic."""
    bench = Bench(dut, salt=4)
    await bench.start()
    for attempt, cycles in enumerate((350, 17, 900)):
        bench.load(60)
        await bench.run(cycles=cycles)
        assert any(r.busy() for r in bench.requesters), "reset did not land in traffic"
        assert not bench.errors, "\n".join(bench.errors)
        await bench.reset(3 + attempt)
    bench.load(80)
    await bench.run()
    bench.finish("after reset")
