# =============================================================================
# test_axi_rd_mux.py : random bursts through the AXI read sharing
# =============================================================================

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000

BEAT            = 32
MAX_BEATS       = 16
PAGE            = 4096
OKAY            = 0
SLVERR          = 2
AR_FIELDS       = (5, 1, 0b0011, 0)     # arsize, arburst, arcache, arprot
ERROR_BIT       = 1 << 39
READS_IN_FLIGHT = 16
MEMORY_AR_SLOTS = 32
WATCHDOG        = 300_000

REQUESTERS = {
    "desc": dict(id=0, base=0x01_0000_0000, beats=(2, 2)),
    "harq": dict(id=1, base=0x02_0000_0000, beats=(1, MAX_BEATS)),
}


# =============================================================================
# Stimulus
# =============================================================================


@dataclass
class Burst:
    address: int
    beats: int
    error: bool
    gap: int
    beats_taken: int = 0

    @property
    def resp(self):
        return SLVERR if self.error else OKAY


def make_burst(draw, name, error_rate, gap_rate):
    low, high = REQUESTERS[name]["beats"]
    beats = draw.randint(low, high)
    page = draw.randrange(64)
    offset = draw.randrange(0, (PAGE - beats * BEAT) // BEAT + 1) * BEAT
    error = draw.random() < error_rate
    address = REQUESTERS[name]["base"] + page * PAGE + offset + (ERROR_BIT if error else 0)
    gap = 0 if draw.random() >= gap_rate else draw.randint(1, 30)
    return Burst(address, beats, error, gap)


def word(address):
    """Memory contents: a fixed 256-bit pattern of each beat address."""
    value = 0
    state = address ^ 0x5DEECE66D
    for _ in range(4):
        state = (state * 6364136223846793005 + 1442695040888963407) % 2**64
        value = (value << 64) | state
    return value


# =============================================================================
# Requester model
# =============================================================================


class Requester:
    def __init__(self, name, dut, draw, r_busy):
        self.name = name
        self.id = REQUESTERS[name]["id"]
        self.dut = dut
        self.draw = draw
        self.r_busy = r_busy
        self.clear()

    def clear(self):
        self.pending = deque()
        self.issued = []
        self.ar = None
        self.wait = 0
        self.outstanding = deque()
        self.r_ready = 0
        self.beats = 0

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    def busy(self):
        return bool(self.pending or self.ar or self.outstanding)

    def drive(self):
        if self.ar is None and self.pending:
            if self.wait < self.pending[0].gap:
                self.wait += 1
            else:
                self.wait = 0
                self.ar = self.pending.popleft()
                self.issued.append(self.ar)
        self.port("ar_valid").value = int(self.ar is not None)
        if self.ar is not None:
            self.port("ar_addr").value = self.ar.address
            self.port("ar_len").value = self.ar.beats - 1
        self.r_ready = int(self.draw.random() >= self.r_busy)
        self.port("r_ready").value = self.r_ready

    def idle_outputs(self):
        for signal in ("ar_valid", "ar_addr", "ar_len", "r_ready"):
            self.port(signal).value = 0


# =============================================================================
# Memory model on the master port
# =============================================================================


@dataclass
class Read:
    id: int
    address: int
    beats: int
    due: int
    sent: int = 0


class Memory:
    """AXI4 read slave with random latency, R gaps and SLVERR by address.

    Bursts of one ID are answered in order. With interleave set, each beat
    may come from any ID whose head burst is due, as AXI4 allows for reads
    of different IDs; otherwise bursts are answered whole in AR order.
    """

    def __init__(self, dut, draw, ar_busy, r_busy, latency, interleave):
        self.dut = dut
        self.draw = draw
        self.ar_busy = ar_busy
        self.r_busy = r_busy
        self.latency = latency
        self.interleave = interleave
        self.clear()

    def clear(self):
        self.reads = deque()
        self.beat = None
        self.current = None
        self.ar_ready = 0

    def accept(self, awid, address, beats, cycle):
        self.reads.append(Read(awid, address, beats, cycle + 1 + self.draw.randint(*self.latency)))

    def choose(self, cycle):
        if self.interleave:
            heads = {}
            for read in self.reads:
                heads.setdefault(read.id, read)
            due = [read for read in heads.values() if read.due <= cycle]
            return self.draw.choice(due) if due else None
        if self.current is None and self.reads and self.reads[0].due <= cycle:
            self.current = self.reads[0]
        return self.current

    def drive(self, cycle):
        dut = self.dut
        self.ar_ready = int(len(self.reads) < MEMORY_AR_SLOTS and self.draw.random() >= self.ar_busy)
        dut.m_axi_arready.value = self.ar_ready
        if self.beat is None and self.draw.random() >= self.r_busy:
            read = self.choose(cycle)
            if read is not None:
                address = read.address + read.sent * BEAT
                error = bool(read.address & ERROR_BIT)
                last = read.sent == read.beats - 1
                self.beat = (read, 0 if error else word(address), SLVERR if error else OKAY, last)
        dut.m_axi_rvalid.value = int(self.beat is not None)
        if self.beat is not None:
            read, data, resp, last = self.beat
            dut.m_axi_rid.value = read.id
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(last)

    def taken(self):
        read = self.beat[0]
        self.beat = None
        read.sent += 1
        if read.sent == read.beats:
            self.reads.remove(read)
            self.current = None

    def idle_outputs(self):
        for signal in ("arready", "rvalid", "rid", "rdata", "rresp", "rlast"):
            getattr(self.dut, f"m_axi_{signal}").value = 0


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, ar_busy=0.2, r_gap=0.3, r_busy=0.3, latency=(0, 200),
                 interleave=True):
        self.dut = dut
        self.draw = rng(salt)
        self.requesters = [Requester(name, dut, rng(salt + 1 + n), r_busy)
                           for n, name in enumerate(REQUESTERS)]
        self.by_id = {r.id: r for r in self.requesters}
        self.memory = Memory(dut, rng(salt + 10), ar_busy, r_gap, latency, interleave)
        self.errors = []
        self.cycle = 0
        self.clear_counters()

    def clear_counters(self):
        self.accepted = {r.id: 0 for r in self.requesters}
        self.in_flight = 0
        self.max_in_flight = 0
        self.switches = 0
        self.r_stalls = 0
        self.beats_in = 0
        self.held = {}

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def load(self, counts, error_rate=0.1, gap_rate=0.5):
        for requester, count in zip(self.requesters, counts):
            for _ in range(count):
                requester.pending.append(make_burst(self.draw, requester.name, error_rate, gap_rate))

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
        channels = handshakes(dut, "desc_ar_", "desc_r_", "harq_ar_", "harq_r_", "m_axi_ar", "m_axi_r")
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
        names = ["m_axi_arvalid", "m_axi_rready"]
        for requester in self.requesters:
            names += [f"{requester.name}_{s}" for s in ("ar_ready", "r_valid")]
        for name in names:
            if str(getattr(self.dut, name).value) != "0":
                self.fail(f"{name} is {getattr(self.dut, name).value} in reset")

    def idle(self):
        return not any(r.busy() for r in self.requesters) and not self.memory.reads

    async def run(self, cycles=None):
        """Run cycles, or until every read has returned when cycles is None."""
        count = 0
        while (count < cycles) if cycles is not None else not self.idle():
            await self.step()
            count += 1

    async def step(self):
        """One cycle: drive at the falling edge, sample the handshakes of the next rising edge."""
        for requester in self.requesters:
            requester.drive()
        self.memory.drive(self.cycle)
        await ReadOnly()
        self.sample()
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    # -------------------------------------------------------------------------
    # Checks, sampled before each rising edge
    # -------------------------------------------------------------------------

    def check_held(self, key, valid, ready, payload):
        """A valid without ready must stay, with the same payload, to the next cycle."""
        values = tuple(str(signal.value) for signal in payload) if valid else None
        before = self.held.get(key)
        if before is not None and (not valid or values != before):
            self.fail(f"{key} changed or dropped before its handshake")
        self.held[key] = values if valid and not ready else None

    def sample(self):
        dut = self.dut
        memory = self.memory

        # requester AR and R
        for requester in self.requesters:
            if requester.ar is not None and int(requester.port("ar_ready").value):
                requester.outstanding.append(requester.ar)
                requester.ar = None
            r_valid = int(requester.port("r_valid").value)
            self.check_held(f"{requester.name} R", r_valid, requester.r_ready,
                            [requester.port(s) for s in ("r_data", "r_resp", "r_last")])
            if not (r_valid and requester.r_ready):
                continue
            requester.beats += 1
            if not requester.outstanding:
                self.fail(f"{requester.name} got a beat with no read outstanding")
                continue
            burst = requester.outstanding[0]
            beat = burst.beats_taken
            address = burst.address + beat * BEAT
            resp = int(requester.port("r_resp").value)
            last = int(requester.port("r_last").value)
            if resp != burst.resp:
                self.fail(f"{requester.name} beat {beat} of {burst.address:#x} answered {resp}, "
                          f"expected {burst.resp}")
            if not burst.error and int(requester.port("r_data").value) != word(address):
                self.fail(f"{requester.name} beat {beat} of {burst.address:#x} has wrong data")
            if last != (beat == burst.beats - 1):
                self.fail(f"{requester.name} RLAST {last} on beat {beat} of {burst.beats}")
            burst.beats_taken += 1
            if burst.beats_taken == burst.beats:
                requester.outstanding.popleft()

        # master AR
        ar_valid = int(dut.m_axi_arvalid.value)
        self.check_held("AR", ar_valid, memory.ar_ready,
                        [dut.m_axi_arid, dut.m_axi_araddr, dut.m_axi_arlen])
        if ar_valid and memory.ar_ready:
            arid = int(dut.m_axi_arid.value)
            address = int(dut.m_axi_araddr.value)
            beats = int(dut.m_axi_arlen.value) + 1
            fields = (int(dut.m_axi_arsize.value), int(dut.m_axi_arburst.value),
                      int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value))
            if fields != AR_FIELDS:
                self.fail(f"AR size/burst/cache/prot {fields}")
            if beats > MAX_BEATS or address % PAGE + beats * BEAT > PAGE:
                self.fail(f"burst at {address:#x} of {beats} beats is too long or crosses 4 KB")
            requester = self.by_id.get(arid)
            if requester is None:
                self.fail(f"AR with unknown ID {arid}")
            else:
                index = self.accepted[arid]
                if index >= len(requester.issued):
                    self.fail(f"AR on ID {arid} that {requester.name} never issued")
                elif (address, beats) != (requester.issued[index].address,
                                          requester.issued[index].beats):
                    self.fail(f"AR {index} of {requester.name} is {address:#x}/{beats}")
                self.accepted[arid] = index + 1
            memory.accept(arid, address, beats, self.cycle)
            self.in_flight += 1

        # master R
        if memory.beat is not None and not int(dut.m_axi_rready.value):
            self.r_stalls += 1
        if memory.beat is not None and int(dut.m_axi_rready.value):
            self.beats_in += 1
            read, _, _, last = memory.beat
            if any(other.id != read.id and 0 < other.sent for other in memory.reads):
                self.switches += 1
            if last:
                self.in_flight -= 1
            memory.taken()
        self.max_in_flight = max(self.max_in_flight, self.in_flight)
        if self.in_flight > READS_IN_FLIGHT:
            self.fail(f"{self.in_flight} reads outstanding at the AR port")

    # -------------------------------------------------------------------------
    # End of traffic
    # -------------------------------------------------------------------------

    def finish(self, label):
        for requester in self.requesters:
            expected = sum(b.beats for b in requester.issued)
            if requester.beats != expected:
                self.fail(f"{requester.name}: {requester.beats} beats for {expected} requested")
        beats = sum(r.beats for r in self.requesters)
        self.dut._log.info(f"{label}: {sum(len(r.issued) for r in self.requesters)} bursts, "
                           f"{beats} beats, {self.cycle} cycles, at most {self.max_in_flight} "
                           f"reads outstanding, {self.switches} beats inside another ID's burst")
        assert not self.errors, "\n".join(self.errors)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def random_traffic(dut):
    """Random bursts, latency up to 200 cycles, interleaved R, gaps and SLVERR."""
    bench = Bench(dut, salt=1)
    await bench.start()
    bench.load((120, 240))
    await bench.run()
    assert bench.switches > 0, "no beat came inside another ID's burst"
    bench.finish("random traffic")


@cocotb.test()
async def read_cap(dut):
    """Back-to-back requests against a slow memory fill the 16 reads in flight."""
    bench = Bench(dut, salt=2, ar_busy=0.0, r_gap=0.0, r_busy=0.1, latency=(150, 200))
    await bench.start()
    bench.load((80, 160), error_rate=0.05, gap_rate=0.0)
    await bench.run()
    assert bench.max_in_flight == READS_IN_FLIGHT, \
        f"reads outstanding peaked at {bench.max_in_flight}, the cap was never reached"
    bench.finish("read cap")


@cocotb.test()
async def in_order_memory(dut):
    """Whole bursts in AR order from a short-latency memory."""
    bench = Bench(dut, salt=3, ar_busy=0.3, r_gap=0.2, r_busy=0.2, latency=(0, 10),
                  interleave=False)
    await bench.start()
    bench.load((100, 200), gap_rate=0.3)
    await bench.run()
    bench.finish("in-order memory")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with reads in flight, the memory reset too, then clean traffic."""
    bench = Bench(dut, salt=4)
    await bench.start()
    for attempt, cycles in enumerate((400, 23, 1200)):
        bench.load((40, 80))
        await bench.run(cycles=cycles)
        assert any(r.busy() for r in bench.requesters), "reset did not land in traffic"
        assert not bench.errors, "\n".join(bench.errors)
        await bench.reset(3 + attempt)
    bench.load((60, 120))
    await bench.run()
    bench.finish("after reset")


@cocotb.test()
async def full_rate(dut):
    """Requesters always ready and a memory without R gaps: one beat every cycle, no stall."""
    bench = Bench(dut, salt=5, ar_busy=0.0, r_gap=0.0, r_busy=0.0, latency=(20, 40))
    await bench.start()
    bench.load((40, 120), gap_rate=0.0)
    await bench.run()
    assert bench.beats_in > 1000, f"only {bench.beats_in} beats"
    assert bench.r_stalls == 0, f"RREADY low in {bench.r_stalls} cycles with a beat offered"
    bench.finish("full rate")
