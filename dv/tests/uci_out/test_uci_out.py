# =============================================================================
# test_uci_out.py : UCI buffer layout, bursts, errors and abort of the UCI writer
# =============================================================================

import logging
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

from tb.axi import DelayedResponses
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000

SLOTS = 8
TAGS = 16
UCI_ID = 4
FILL_ID = 2
FILL_BASE = 0x1F_0000_0000
BEAT = 32
PAGE = 4096
MAX_BEATS = 16
FILL = 0xA5
ACK, CSI1, CSI2 = 1, 2, 3
CLASSES = (ACK, CSI1, CSI2)
NAMES = {ACK: "HARQ-ACK", CSI1: "CSI part 1", CSI2: "CSI part 2"}

# Interface specification, section 6.9: bursts raised this many cycles after
# an error response or an abort mark are never issued
ERROR_BOUND = 2
ABORT_BOUND = 4

# Cycles the intake spends on a job before its first beat, and on each class
# whose last beat leaves bytes for a second line
JOB_START_CYCLES = 4

# With three classes filling in lock-step, a class whose segment is full waits
# until the read of the next queued segment starts
LOCKSTEP_STALL_SHARE = 0.15

INPUTS = ("entry_we", "entry_slot", "entry_reject", "entry_uci_en", "entry_uci_addr",
          "entry_ack_bytes", "entry_csi1_bytes", "entry_csi2_bytes", "slot_ready", "slot_lap",
          "slot_abort", "in_valid", "in_job", "in_cls", "in_punct", "in_count", "in_llr",
          "done_ready", "fill_aw_valid", "fill_aw_addr", "fill_aw_len", "fill_w_valid",
          "fill_w_last")


# =============================================================================
# Memory with response latency, backpressure and error ranges
# =============================================================================


class LatencyRam(AxiRamWrite):
    """Write memory whose bursts touching an error range answer SLVERR."""

    def __init__(self, bench, latency):
        dut = bench.dut
        super().__init__(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                         reset_active_level=False, size=2 ** 40)
        self.log.setLevel(logging.WARNING)
        self.b_source = self.b_channel
        self.b_channel = DelayedResponses(self.b_channel, bench, latency)
        self.error_ranges = []

    async def _write(self, address, data):
        for low, high in self.error_ranges:
            if address < high and low < address + len(data):
                raise IOError("injected write error")
        self.write(address, data)


def pauses(draw, busy):
    while True:
        yield draw.random() < busy


# =============================================================================
# Jobs and the expected buffer layout
# =============================================================================


@dataclass
class Job:
    number: int
    addr: int = 0
    layers: int = 2
    qm: int = 8
    res: tuple = (0, 0, 0)          # Q'_ACK, Q'_CSI1, Q'_CSI2
    reject: bool = False
    uci_en: bool = True
    order: str = "random"
    punct: float = 0.0              # share of CSI part 2 REs punctured by HARQ-ACK
    error_class: int = 0
    abort_after: int = -1
    abort_waiting: bool = False     # abort while a later request waits in the sharing
    abort_on_w: bool = False        # abort while a waiting request has its first line on W
    llrs: dict = field(default_factory=dict)
    beats: list = field(default_factory=list)
    seen: dict = field(default_factory=dict)

    @property
    def aborted(self):
        return self.abort_after >= 0 or self.abort_waiting or self.abort_on_w

    @property
    def tag(self):
        return self.number % TAGS

    @property
    def slot(self):
        return self.number % SLOTS

    @property
    def has_uci(self):
        return not self.reject and self.uci_en and any(self.sizes)

    @property
    def sizes(self):
        """G_ACK, G_CSI1 and G_CSI2 in bytes: NL * Qm * Q' (Interface specification, 4.3)."""
        return tuple(self.layers * self.qm * q for q in self.res)

    def regions(self):
        """Start and size of each class: ACK at UCI_ADDR, each next class from the
        first 32-byte boundary at or after the end of the one before."""
        start = self.addr
        regions = {}
        for cls, size in zip(CLASSES, self.sizes):
            regions[cls] = (start, size)
            start += -(-size // BEAT) * BEAT
        return regions

    def extent(self):
        start = self.addr
        end = max(a + -(-s // BEAT) * BEAT for a, s in self.regions().values())
        return start, end


def re_beats(job):
    """LLR counts of the beats of one RE: two layers per beat, one RE is one or two beats."""
    if job.layers <= 2:
        return [job.layers * job.qm]
    return [2 * job.qm, (job.layers - 2) * job.qm]


def build_stream(job, draw):
    """Random LLRs per class and the beat sequence in RE order.

    A punctured RE counts as one HARQ-ACK RE and one CSI part 2 RE. Its beats
    carry the HARQ-ACK LLRs with the puncture flag, and the CSI part 2
    sequence holds zeros in its place (Interface specification, 6.8).
    """
    left = {cls: q for cls, q in zip(CLASSES, job.res)}
    job.llrs = {cls: bytearray(draw.getrandbits(8) for _ in range(size))
                for cls, size in zip(CLASSES, job.sizes)}
    if not job.has_uci:
        job.llrs = {cls: b"" for cls in CLASSES}
        job.beats = []
        return
    taken = {cls: 0 for cls in CLASSES}
    order = []
    turn = 0
    while any(left.values()):
        if job.order == "interleave":
            # ACK, CSI1 and CSI2 in turn, skipping a class that has ended
            while not left[CLASSES[turn % 3]]:
                turn += 1
            cls = CLASSES[turn % 3]
            turn += 1
        elif job.order == "runs" and order and left[order[-1][0]] and draw.random() < 0.9:
            cls = order[-1][0]
        else:
            weights = [left[c] for c in CLASSES]
            cls = draw.choices(CLASSES, weights)[0]
        punct = cls == CSI2 and left[ACK] > 0 and draw.random() < job.punct
        if cls == ACK and left[CSI2] and left[ACK] <= left[CSI2] * job.punct:
            # keep HARQ-ACK REs for the punctures still to come
            cls, punct = CSI2, True
        left[cls] -= 1
        if punct:
            left[ACK] -= 1
        order.append((cls, punct))
    job.beats = []
    for cls, punct in order:
        for count in re_beats(job):
            if punct:
                data = bytes(job.llrs[ACK][taken[ACK]:taken[ACK] + count])
                taken[ACK] += count
                job.llrs[CSI2][taken[CSI2]:taken[CSI2] + count] = bytes(count)
            else:
                data = bytes(job.llrs[cls][taken[cls]:taken[cls] + count])
            taken[cls] += count
            job.beats.append((cls, punct, count, data))
    assert all(taken[cls] == len(job.llrs[cls]) for cls in CLASSES)


def random_job(number, draw, base, page_offset=None):
    job = Job(number)
    job.layers = draw.randint(1, 4)
    job.qm = draw.choice((2, 4, 6, 8))
    big = draw.random() < 0.3
    job.res = tuple(0 if draw.random() < 0.15 else draw.randint(1, 400 if big else 60)
                    for _ in CLASSES)
    job.order = draw.choice(("random", "interleave", "runs"))
    job.punct = draw.choice((0.0, 0.0, 0.3, 0.8))
    if page_offset is None:
        page_offset = draw.choice((0, PAGE - BEAT, PAGE - 8 * BEAT, draw.randrange(PAGE // BEAT) * BEAT))
    job.addr = base + page_offset
    return job


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, aw_busy=0.3, w_busy=0.3, b_busy=0.3, latency=60,
                 gap=0.2, done_busy=0.3):
        self.dut = dut
        self.draw = rng(salt)
        self.cycle = 0
        self.errors = []
        self.latency = latency
        self.busy = (aw_busy, w_busy, b_busy)
        self.gap = gap
        self.done_busy = done_busy
        self.done = []              # (edge, tag, wr_err)
        self.aw_log = []            # dicts: raise, accept, addr, beats
        self.b_log = []             # (edge, resp)
        self.w_bursts = []          # strobes of each W burst, WLAST to WLAST
        self.stalls = 0
        self.stall_by_job = {}
        self.punct_stalls = 0
        self.aw_stalls = set()      # edges with the port's AW held by AWREADY
        self.waiting = set()        # edges with a writer request not granted
        self.held_on_w = {}         # edge: address of a waiting request whose line is on W
        self.withdrawn = []         # (edge, address, beats, first line on W) of withdrawals
        self.filling = False

    def fail(self, text):
        if len(self.errors) < 30:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        for name in INPUTS:
            getattr(dut, name).value = 0
        self.watchdog = Watchdog(dut.clk, 400_000).start()
        cocotb.start_soon(self.clock_counter())
        self.ram = LatencyRam(self, self.latency)
        aw_busy, w_busy, b_busy = self.busy
        self.ram.aw_channel.set_pause_generator(pauses(rng(self.draw.getrandbits(20)), aw_busy))
        self.ram.w_channel.set_pause_generator(pauses(rng(self.draw.getrandbits(20)), w_busy))
        self.ram.b_source.set_pause_generator(pauses(rng(self.draw.getrandbits(20)), b_busy))
        await reset(dut.clk, dut.rst_n, cycles=5)
        channels = handshakes(dut, "in_", "done_", "m_axi_aw", "m_axi_w", "m_axi_b")
        self.progress = ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.filler())

    async def clock_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # -------------------------------------------------------------------------
    # AXI and report monitor, sampled before each rising edge
    # -------------------------------------------------------------------------

    async def monitor(self):
        dut = self.dut
        strobes = []
        presented = None
        w_order = deque()
        granted = 0                 # the writer's requests granted
        started = 0                 # the writer's W bursts with a beat presented
        in_burst = False
        held = None                 # (address, beats, first line on W) of a waiting request
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            edge = self.cycle + 1
            awvalid = int(dut.m_axi_awvalid.value)
            awready = int(dut.m_axi_awready.value)
            if awvalid:
                fields = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
                if presented is None:
                    presented = (edge, fields)
                elif presented[1] != fields:
                    self.fail("AW changed before its handshake")
            elif presented is not None:
                self.fail("AWVALID dropped before its handshake")
            if awvalid and not awready:
                self.aw_stalls.add(edge)
            if int(dut.uci_request.value) and not int(dut.uci_grant.value):
                self.waiting.add(edge)

            # The writer's W runs ahead of its grants only with the waiting
            # burst's first line, which the sharing cannot take
            request = int(dut.uci_request.value)
            if held is not None and not request:
                self.withdrawn.append((edge, *held))
                if held[2]:
                    started -= 1
                    in_burst = False
            w_valid = int(dut.uci_w_valid.value)
            if w_valid and not in_burst:
                started += 1
                in_burst = True
            held = None
            if request and not int(dut.uci_grant.value):
                held = (int(dut.uci_aw_addr.value), int(dut.uci_aw_len.value) + 1,
                        bool(w_valid and started > granted))
                if held[2]:
                    self.held_on_w[edge] = held[0]
            if request and int(dut.uci_grant.value):
                granted += 1
            if w_valid and int(dut.uci_w_ready.value):
                if started > granted:
                    self.fail("the writer's W beat taken before its burst was granted")
                if int(dut.uci_w_last.value):
                    in_burst = False
            if awvalid and awready and int(dut.m_axi_awid.value) != UCI_ID:
                w_order.append(int(dut.m_axi_awid.value))
                presented = None
            elif awvalid and awready:
                w_order.append(UCI_ID)
                address, beats = presented[1]
                ids = (int(dut.m_axi_awid.value), int(dut.m_axi_awsize.value),
                       int(dut.m_axi_awburst.value), int(dut.m_axi_awcache.value),
                       int(dut.m_axi_awprot.value))
                if ids != (UCI_ID, 5, 1, 3, 0):
                    self.fail(f"AW id/size/burst/cache/prot {ids}")
                if beats > MAX_BEATS:
                    self.fail(f"burst of {beats} beats at {address:#x}")
                if address % BEAT:
                    self.fail(f"burst address {address:#x} not on a beat boundary")
                if address % PAGE + beats * BEAT > PAGE:
                    self.fail(f"burst at {address:#x} of {beats} beats crosses 4 KB")
                self.aw_log.append(dict(raise_edge=presented[0], accept=edge, addr=address,
                                        beats=beats))
                presented = None
            # W bursts follow the AWs in order, the filler's among them
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                strobes.append(int(dut.m_axi_wstrb.value))
                if int(dut.m_axi_wlast.value):
                    if not w_order:
                        self.fail("WLAST without an AW")
                    elif w_order.popleft() == UCI_ID:
                        self.w_bursts.append(strobes)
                    strobes = []
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) \
                    and int(dut.m_axi_bid.value) == UCI_ID:
                self.b_log.append((edge, int(dut.m_axi_bresp.value)))
            if int(dut.done_valid.value) and int(dut.done_ready.value):
                self.done.append((edge, int(dut.done_job.value), int(dut.done_wr_err.value)))
            if int(dut.in_valid.value) and not int(dut.in_ready.value):
                self.stalls += 1
                # the input register takes a job's first two beats, and the
                # third waits for the job's start
                if int(dut.in_punct.value) and not self.job_start:
                    self.punct_stalls += 1
                job = self.streaming
                if job is not None:
                    self.stall_by_job[job.number] = self.stall_by_job.get(job.number, 0) + 1

    # -------------------------------------------------------------------------
    # Filler bursts of 16 beats on the sharing's HARQ port while filling is set
    # -------------------------------------------------------------------------

    async def filler(self):
        dut = self.dut
        address = FILL_BASE
        requested = False
        granted = 0                 # bursts granted whose W has not ended
        beat = 0
        while True:
            await FallingEdge(dut.clk)
            if not requested and self.filling:
                dut.fill_aw_addr.value = address
                dut.fill_aw_len.value = MAX_BEATS - 1
                address += MAX_BEATS * BEAT
                requested = True
            dut.fill_aw_valid.value = int(requested)
            dut.fill_w_valid.value = int(granted > 0)
            dut.fill_w_last.value = int(beat == MAX_BEATS - 1)
            await ReadOnly()
            if requested and int(dut.fill_aw_ready.value):
                requested = False
                granted += 1
            if granted and int(dut.fill_w_ready.value):
                beat += 1
                if beat == MAX_BEATS:
                    beat = 0
                    granted -= 1

    # -------------------------------------------------------------------------
    # Stimulus: UCI store, slot levels, beats and report ready, at falling edges
    # -------------------------------------------------------------------------

    async def run(self, jobs, ahead=6):
        dut = self.dut
        for job in jobs:
            build_stream(job, self.draw)
            self.prefill(job)
            if job.error_class:
                start, size = job.regions()[job.error_class]
                line = error_line(job)
                self.ram.error_ranges.append((line, line + BEAT))
        ready = lap = abort = 0
        loaded = 0                  # jobs whose slot is ready
        streaming = 0               # job whose beats are offered
        sent = 0                    # beats of that job taken
        reported = 0
        self.streaming = None
        self.job_start = False
        pending_ready = None
        offered = None
        while reported < len(jobs):
            await FallingEdge(dut.clk)
            dut.entry_we.value = 0

            # reports free their slots
            while reported < len(self.done):
                edge, tag, wr_err = self.done[reported]
                if reported < len(jobs):
                    job = jobs[reported]
                    job.seen["done"] = (edge, tag, wr_err)
                    ready &= ~(1 << job.slot)
                    abort &= ~(1 << job.slot)
                reported += 1

            # a written entry becomes ready one cycle later
            if pending_ready is not None:
                job = jobs[pending_ready]
                ready |= 1 << job.slot
                lap = (lap & ~(1 << job.slot)) | (((job.number // SLOTS) & 1) << job.slot)
                job.seen["ready"] = self.cycle + 1
                loaded = pending_ready + 1
                pending_ready = None
            elif loaded < len(jobs) and loaded - reported < ahead \
                    and not ready >> jobs[loaded].slot & 1:
                job = jobs[loaded]
                dut.entry_we.value = 1
                dut.entry_slot.value = job.slot
                dut.entry_reject.value = int(job.reject)
                dut.entry_uci_en.value = int(job.uci_en)
                dut.entry_uci_addr.value = job.addr
                dut.entry_ack_bytes.value = job.sizes[0]
                dut.entry_csi1_bytes.value = job.sizes[1]
                dut.entry_csi2_bytes.value = job.sizes[2]
                pending_ready = loaded

            # beats, in job order, once the job's slot is ready
            while streaming < loaded and sent == len(jobs[streaming].beats):
                streaming += 1
                sent = 0
            self.streaming = jobs[streaming] if streaming < loaded else None
            self.job_start = sent < 3
            if offered is None:
                if self.streaming is not None and self.draw.random() >= self.gap:
                    cls, punct, count, data = self.streaming.beats[sent]
                    offered = (cls, punct, count, data)
                    dut.in_valid.value = 1
                    dut.in_job.value = self.streaming.tag
                    dut.in_cls.value = cls
                    dut.in_punct.value = int(punct)
                    dut.in_count.value = count
                    padded = data + bytes(self.draw.getrandbits(8) for _ in range(16 - count))
                    dut.in_llr.value = int.from_bytes(padded, "little")
                else:
                    dut.in_valid.value = 0

            job = self.streaming
            if job is not None and job.abort_after >= 0 and sent >= job.abort_after \
                    and not abort >> job.slot & 1:
                abort |= 1 << job.slot
                job.seen["abort"] = self.cycle + 1
            for job in jobs[reported:loaded]:
                if job.abort_waiting and "abort" not in job.seen and self.cycle in self.waiting \
                        and any(self.owner([job], b["addr"])[0] is job for b in self.aw_log):
                    abort |= 1 << job.slot
                    job.seen["abort"] = self.cycle + 1
                if job.abort_on_w and "abort" not in job.seen and self.cycle in self.held_on_w \
                        and self.owner([job], self.held_on_w[self.cycle])[0] is job:
                    abort |= 1 << job.slot
                    job.seen["abort"] = self.cycle + 1

            dut.slot_ready.value = ready
            dut.slot_lap.value = lap
            dut.slot_abort.value = abort
            dut.done_ready.value = int(self.draw.random() >= self.done_busy)

            await ReadOnly()
            if offered is not None and int(dut.in_ready.value):
                sent += 1
                offered = None
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0

    def prefill(self, job):
        start, end = job.extent()
        self.ram.write(start - 2 * BEAT, bytes([FILL]) * (end - start + 4 * BEAT))

    async def settle(self, cycles=100):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Checks against the layout of the specification
    # -------------------------------------------------------------------------

    def owner(self, jobs, address):
        for job in jobs:
            for cls, (start, size) in job.regions().items():
                if size and start <= address < start + -(-size // BEAT) * BEAT:
                    return job, cls
        return None, None

    def check(self, jobs):
        # one report per job, in job order, with the job's error flag
        tags = [tag for _, tag, _ in self.done]
        if tags != [job.tag for job in jobs]:
            self.fail(f"reports {tags}, expected {[job.tag for job in jobs]}")
        for job in jobs:
            if "done" not in job.seen:
                continue
            _, _, wr_err = job.seen["done"]
            if wr_err != int(bool(job.error_class) and not job.aborted):
                self.fail(f"job {job.number}: wr_err {wr_err}")

        # W bursts: one per AW, with its length
        if len(self.w_bursts) != len(self.aw_log):
            self.fail(f"{len(self.w_bursts)} W bursts for {len(self.aw_log)} AWs")
        for burst, strobes in zip(self.aw_log, self.w_bursts):
            burst["strobes"] = strobes
            if len(strobes) != burst["beats"]:
                self.fail(f"burst at {burst['addr']:#x}: {len(strobes)} W beats for "
                          f"{burst['beats']}")

        # bursts: inside one class region, in address order per class
        by_class = {}
        for burst in self.aw_log:
            job, cls = self.owner(jobs, burst["addr"])
            if job is None:
                self.fail(f"burst at {burst['addr']:#x} outside every UCI region")
                continue
            start, size = job.regions()[cls]
            end = start + -(-size // BEAT) * BEAT
            if burst["addr"] + burst["beats"] * BEAT > end:
                self.fail(f"job {job.number}: burst at {burst['addr']:#x} runs past {NAMES[cls]}")
            final_line = start + (size - 1) // BEAT * BEAT
            for index, strobe in enumerate(burst.get("strobes", [])):
                line = burst["addr"] + index * BEAT
                tail = size - (line - start)
                expected = (1 << min(tail, BEAT)) - 1 if line == final_line else (1 << BEAT) - 1
                if strobe != expected:
                    self.fail(f"job {job.number}: strobe {strobe:#x} at {line:#x}, "
                              f"expected {expected:#x}")
            by_class.setdefault((job.number, cls), []).append(burst)
        for (number, cls), bursts in by_class.items():
            job = jobs[number - jobs[0].number]
            start, size = job.regions()[cls]
            clean = not job.error_class and not job.aborted
            expected = start
            for burst in bursts:
                if burst["addr"] < expected or (clean and burst["addr"] != expected):
                    self.fail(f"job {number}: {NAMES[cls]} burst at {burst['addr']:#x} "
                              f"out of order, expected {expected:#x}")
                expected = burst["addr"] + burst["beats"] * BEAT
            if clean and expected != start + -(-size // BEAT) * BEAT:
                self.fail(f"job {number}: {NAMES[cls]} bursts end at {expected:#x}")

        # memory: each class's LLRs in order, nothing else written
        for job in jobs:
            start, end = job.extent()
            seen = self.ram.read(start - 2 * BEAT, end - start + 4 * BEAT)
            expected = bytearray([FILL]) * len(seen)
            for cls, (region, size) in job.regions().items():
                offset = region - start + 2 * BEAT
                expected[offset:offset + size] = job.llrs[cls]
            clean = not job.error_class and not job.aborted
            for index, (got, want) in enumerate(zip(seen, expected)):
                if got != want and (clean or got != FILL or index < 2 * BEAT
                                    or index >= len(seen) - 2 * BEAT):
                    self.fail(f"job {job.number}: byte at {start - 2 * BEAT + index:#x} is "
                              f"{got:#04x}, expected {want:#04x}")
                    break
            if not job.has_uci and any(self.owner([job], b["addr"])[0] for b in self.aw_log):
                self.fail(f"job {job.number} without UCI wrote a burst")

    def check_stops(self, jobs):
        """No burst of a job rises more than the bound after its error or abort."""
        for job in jobs:
            mine = [b for b in self.aw_log if self.owner([job], b["addr"])[0] is job]
            if job.error_class:
                line = error_line(job)
                failing = [b for b in mine if b["addr"] <= line < b["addr"] + b["beats"] * BEAT]
                if not job.aborted and len(failing) != 1:
                    self.fail(f"job {job.number}: {len(failing)} bursts over the failing line")
                    continue
                # responses return in AW order, so the failing burst's is at its index
                index = self.aw_log.index(failing[0]) if failing else len(self.b_log)
                after = [self.b_log[index][0]] if index < len(self.b_log) else []
                if after and not self.b_log[index][1] & 2:
                    self.fail(f"job {job.number}: the failing burst was answered OKAY")
                if after:
                    late = [b for b in mine
                            if b["raise_edge"] > after[0] + ERROR_BOUND + self.growth(after[0], b)]
                    if late:
                        self.fail(f"job {job.number}: {len(late)} bursts raised after the "
                                  f"error response of cycle {after[0]}")
                lines = sum(-(-size // BEAT) for size in job.sizes)
                job.seen["unwritten"] = lines - sum(b["beats"] for b in mine)
            if job.aborted and "abort" in job.seen:
                stop = job.seen["abort"]
                late = [b for b in mine
                        if b["raise_edge"] > stop + ABORT_BOUND + self.growth(stop, b)]
                if late:
                    self.fail(f"job {job.number}: {len(late)} bursts raised after the abort "
                              f"of cycle {job.seen['abort']}")

    def growth(self, stop, burst):
        """Cycles after the stop in which the port's AW held another address, which
        extend the stop bound (Interface specification, 6.9)."""
        return sum(1 for edge in self.aw_stalls if stop < edge < burst["raise_edge"])

    def verdict(self, jobs):
        self.watchdog.stop()
        self.check(jobs)
        self.check_stops(jobs)
        self.dut._log.info(f"{len(jobs)} jobs, {len(self.aw_log)} bursts, "
                           f"{sum(b['beats'] for b in self.aw_log)} beats, {self.cycle} cycles, "
                           f"{self.stalls} input stall cycles")
        assert not self.errors, "\n".join(self.errors)


def error_line(job):
    """The line that answers SLVERR: the third line of the failing class."""
    start, size = job.regions()[job.error_class]
    return start + min(2, (size - 1) // BEAT) * BEAT


def placed(jobs, base, stride=0x10000):
    for index, job in enumerate(jobs):
        job.addr = base + index * stride + job.addr % PAGE
    return jobs


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def interleave_one_one_one(dut):
    """ACK, CSI1 and CSI2 in turn on one symbol, 16 LLRs per RE, with memory backpressure."""
    bench = Bench(dut, 1, aw_busy=0.4, w_busy=0.4, b_busy=0.4, latency=150, gap=0.0)
    await bench.start()
    jobs = [Job(n, layers=2, qm=8, res=(40, 40, 120), order="interleave") for n in range(3)]
    jobs += [Job(n, layers=2, qm=8, res=(300, 300, 500), order="interleave") for n in range(3, 5)]
    jobs.append(Job(5, layers=4, qm=8, res=(97, 131, 65), order="interleave"))
    jobs.append(Job(6, layers=2, qm=8, res=(150, 200, 400), order="interleave", punct=0.5))
    placed(jobs, 0x10_0000_0000 + 0x40)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def interleave_full_rate(dut):
    """One beat per cycle into a ready memory: two classes never wait, three in lock-step
    wait only while every segment is taken."""
    bench = Bench(dut, 2, aw_busy=0.0, w_busy=0.0, b_busy=0.0, latency=200, gap=0.0,
                  done_busy=0.0)
    await bench.start()
    pairs = [Job(n, layers=2, qm=8, res=(300, 0, 900), order="interleave") for n in range(2)]
    pairs += [Job(2, layers=4, qm=6, res=(0, 200, 200), order="interleave")]
    triples = [Job(n, layers=2, qm=8, res=(300, 300, 900), order="interleave") for n in range(3, 5)]
    jobs = placed(pairs + triples, 0x11_0000_0000)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)
    for job in pairs:
        stalls = bench.stall_by_job.get(job.number, 0)
        assert stalls <= JOB_START_CYCLES + 3, \
            f"job {job.number}: input waited {stalls} cycles with two classes and a ready memory"
    beats = sum(len(job.beats) for job in triples)
    stalls = sum(bench.stall_by_job.get(job.number, 0) for job in triples)
    dut._log.info(f"three classes in lock-step: {stalls} stall cycles for {beats} beats")
    assert stalls <= beats * LOCKSTEP_STALL_SHARE, f"{stalls} stall cycles for {beats} beats"


@cocotb.test()
async def random_jobs(dut):
    """Random layers, modulation, class sizes and orders, with jobs without UCI and rejected jobs."""
    bench = Bench(dut, 3)
    await bench.start()
    draw = bench.draw
    jobs = []
    for n in range(28):
        job = random_job(n, draw, 0x12_0000_0000 + n * 0x10000)
        kind = draw.random()
        if kind < 0.12:
            job.reject = True
        elif kind < 0.24:
            job.uci_en = False
        jobs.append(job)
    jobs[3].res = (0, 0, 0)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def page_crossings(dut):
    """Regions that start just below a 4 KB boundary and classes that span several pages."""
    bench = Bench(dut, 4, aw_busy=0.2, w_busy=0.5)
    await bench.start()
    jobs = []
    for n, offset in enumerate((PAGE - BEAT, PAGE - 3 * BEAT, PAGE - 16 * BEAT, 0, PAGE - 17 * BEAT)):
        job = Job(n, addr=0x13_0000_0000 + n * 0x10000 + offset, layers=3, qm=6,
                  res=(170, 23, 250), order="runs" if n % 2 else "interleave")
        jobs.append(job)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def write_errors(dut):
    """An error response in each class stops the job's later bursts and sets wr_err."""
    bench = Bench(dut, 5, latency=20)
    await bench.start()
    jobs = []
    for n in range(7):
        job = Job(n, addr=0x14_0000_0000 + n * 0x10000, layers=2, qm=8, res=(200, 250, 300),
                  order="interleave" if n % 2 else "random")
        job.error_class = (0, ACK, 0, CSI1, 0, CSI2, ACK)[n]
        jobs.append(job)
    await bench.run(jobs, ahead=3)
    await bench.settle()
    bench.verdict(jobs)
    unwritten = [job.seen.get("unwritten", 0) for job in jobs if job.error_class]
    dut._log.info(f"lines left unwritten by the error jobs: {unwritten}")
    assert all(unwritten), f"an error job wrote every line: {unwritten}"


@cocotb.test()
async def abort_mid_job(dut):
    """An abort mark in the middle of a job's beats: later bursts are dropped, the job reports."""
    bench = Bench(dut, 6, latency=80)
    await bench.start()
    jobs = []
    for n in range(8):
        job = Job(n, addr=0x15_0000_0000 + n * 0x10000, layers=2, qm=4, res=(150, 200, 250),
                  order="interleave")
        if n in (1, 4, 6):
            job.abort_after = (20, 150, 1)[(1, 4, 6).index(n)]
        jobs.append(job)
    jobs[5].uci_en = False
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)
    for job in jobs:
        if job.abort_after >= 0:
            mine = [b for b in bench.aw_log if bench.owner([job], b["addr"])[0] is job]
            total = sum(-(-size // BEAT) for size in job.sizes)
            assert sum(b["beats"] for b in mine) < total, f"job {job.number} wrote every line"


@cocotb.test()
async def reports_in_order(dut):
    """Jobs without UCI and rejected jobs between UCI jobs are reported at once, in order."""
    bench = Bench(dut, 7, latency=300)
    await bench.start()
    jobs = []
    for n in range(20):
        job = Job(n, addr=0x16_0000_0000 + n * 0x10000, layers=1, qm=2, res=(5, 9, 12))
        job.reject = n % 4 == 1
        job.uci_en = n % 4 != 2
        jobs.append(job)
    await bench.run(jobs, ahead=8)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def punctured_full_rate(dut):
    """Punctured CSI part 2 beats at one beat per cycle into a ready memory: each
    is taken in the cycle it is offered, apart from the wait at a job's start,
    and HARQ-ACK gets its LLRs and CSI part 2 as many zeros."""
    bench = Bench(dut, 8, aw_busy=0.0, w_busy=0.0, b_busy=0.0, latency=200, gap=0.0,
                  done_busy=0.0)
    await bench.start()
    jobs = [Job(0, layers=2, qm=8, res=(200, 0, 400), order="interleave", punct=1.0),
            Job(1, layers=2, qm=8, res=(300, 0, 500), order="random", punct=0.5),
            Job(2, layers=1, qm=6, res=(90, 0, 120), order="runs", punct=0.7),
            Job(3, layers=4, qm=4, res=(60, 0, 200), order="random", punct=0.4),
            Job(4, layers=2, qm=8, res=(33, 0, 33), order="interleave", punct=1.0)]
    jobs = placed(jobs, 0x17_0000_0000)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)
    punctured = sum(1 for job in jobs for beat in job.beats if beat[1])
    assert punctured > 0
    dut._log.info(f"{punctured} punctured beats, {bench.punct_stalls} of their cycles stalled")
    assert bench.punct_stalls == 0, f"punctured beats waited {bench.punct_stalls} cycles"
    for job in jobs:
        stalls = bench.stall_by_job.get(job.number, 0)
        assert stalls <= JOB_START_CYCLES + 3, \
            f"job {job.number}: input waited {stalls} cycles with two classes and a ready memory"


@cocotb.test()
async def one_llr_per_symbol(dut):
    """pi/2-BPSK: one-layer jobs of one LLR a beat, classes of odd byte counts
    that end mid-beat and below 4 KB boundaries, punctured REs included."""
    bench = Bench(dut, 9, aw_busy=0.3, w_busy=0.3)
    await bench.start()
    draw = bench.draw
    jobs = []
    for n in range(12):
        job = random_job(n, draw, 0x17_0000_0000 + n * 0x10000)
        job.layers, job.qm = 1, 1
        job.res = tuple(draw.choice((0, 1, 31, 33, draw.randint(1, 700))) for _ in CLASSES)
        jobs.append(job)
    jobs[0].res = (1, 1, 1)
    jobs[1].res = (33, 0, 4097)
    jobs[2].punct = 1.0
    jobs[2].res = (120, 7, 200)
    jobs.insert(6, random_job(12, draw, 0x17_0000_0000 + 12 * 0x10000))
    for n, job in enumerate(jobs):
        job.number = n
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


async def stop_behind_full_queue(dut, salt, error):
    """One UCI job of seven CSI part 1 bursts behind a filler that keeps the
    sharing's queue full on a slow W channel. The first burst fails, or the job
    is aborted, while the second waits in the sharing."""
    bench = Bench(dut, salt, aw_busy=0.0, w_busy=0.8, b_busy=0.0, latency=4, gap=0.0,
                  done_busy=0.0)
    await bench.start()
    # The memory takes every address at once, so a request waits only for the
    # sharing's queue and never on the AW channel
    bench.ram.aw_channel.queue_occupancy_limit = 16
    bench.filling = True
    await bench.settle(150)
    job = Job(0, addr=0x18_0000_0000, layers=2, qm=8, res=(0, 200, 0), order="runs")
    if error:
        job.error_class = CSI1
    else:
        job.abort_waiting = True
    jobs = [job, Job(1, addr=0x18_0001_0000, layers=2, qm=8, res=(0, 40, 0), order="runs")]
    await bench.run(jobs)
    bench.filling = False
    await bench.settle(2000)
    bench.verdict(jobs)

    # the case must have reached its stop with a request waiting in the sharing
    mine = [b for b in bench.aw_log if bench.owner([job], b["addr"])[0] is job]
    if error:
        index = bench.aw_log.index(mine[0])
        stop = bench.b_log[index][0]
    else:
        stop = job.seen["abort"]
    dut._log.info(f"stop at cycle {stop}, the job's AWVALID rose at {[b['raise_edge'] for b in mine]}")
    assert any(edge in bench.waiting for edge in range(stop, stop + 3)), \
        f"no writer request waited in the sharing at the stop of cycle {stop}"
    total = sum(-(-size // BEAT) for size in job.sizes)
    assert sum(b["beats"] for b in mine) < total, "the stopped job wrote every line"
    clean = [b for b in bench.aw_log if bench.owner([jobs[1]], b["addr"])[0] is jobs[1]]
    assert sum(b["beats"] for b in clean) == sum(-(-s // BEAT) for s in jobs[1].sizes)


@cocotb.test()
async def error_behind_full_queue(dut):
    """An error response to a UCI burst while the job's next request waits behind a
    full write sharing: the request is withdrawn, and no burst of the job rises
    later than the bound."""
    await stop_behind_full_queue(dut, 10, error=True)


@cocotb.test()
async def abort_behind_full_queue(dut):
    """An abort while the job's next request waits behind a full write sharing."""
    await stop_behind_full_queue(dut, 11, error=False)


@cocotb.test()
async def abort_with_line_on_w(dut):
    """Aborts while the job's request waits for its grant with the burst's first
    line already read toward W: the request is withdrawn, the line never reaches
    the port, and the burst's read runs to its end without W. A write error in
    the middle job stops only that job, while the clean job after it waits."""
    bench = Bench(dut, 12, aw_busy=0.7, w_busy=0.5, b_busy=0.0, latency=60, gap=0.0,
                  done_busy=0.0)
    await bench.start()
    bench.filling = True
    await bench.settle(150)
    jobs = [Job(0, layers=2, qm=8, res=(0, 200, 60), order="runs"),
            Job(1, layers=2, qm=8, res=(20, 40, 30), order="runs"),
            Job(2, layers=2, qm=8, res=(10, 100, 50), order="runs"),
            Job(3, layers=2, qm=8, res=(0, 0, 6), order="runs"),
            Job(4, layers=2, qm=8, res=(60, 60, 60), order="runs"),
            Job(5, layers=2, qm=8, res=(0, 90, 40), order="random")]
    for job in jobs:
        job.abort_on_w = job.number not in (3, 4)
    jobs[3].error_class = CSI2
    placed(jobs, 0x19_0000_0000)
    await bench.run(jobs)
    bench.filling = False
    await bench.settle(1000)
    bench.verdict(jobs)

    # the case must have withdrawn a burst of several lines whose first line was on W
    skipped = [entry for entry in bench.withdrawn if entry[3] and entry[2] > 1]
    dut._log.info(f"{len(bench.withdrawn)} requests withdrawn, {len(skipped)} of several lines "
                  f"with the first on W")
    assert skipped, "no burst of several lines was withdrawn with its first line on W"
    stopped = [job.number for job in jobs if "abort" in job.seen]
    assert stopped, "no job was aborted"
