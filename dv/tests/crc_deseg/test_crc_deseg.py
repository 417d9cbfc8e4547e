# =============================================================================
# test_crc_deseg.py : CB CRC, core queues and desegmentation against the model
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from alm_model import crc, deseg
from alm_model.basegraph import LIFTING_SIZES, SYSTEMATIC_COLUMNS
from alm_model.params import Descriptor, derive, job_param_fields, pack_job_param
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 5_000

CRC_DELAY = 3
SLOTS = 8
TAGS = 16
ORDER_DEPTH = 8
BENCH_CORES = 2
CORE_INPUTS = ("col_valid", "col_job", "col_cb", "col_column", "col_bits", "col_last",
               "done_valid", "done_job", "done_cb", "done_skip", "done_commit",
               "done_iterations", "done_last_cb")
INPUTS = (("param_we", "param_slot", "param_data", "status_we", "status_slot", "status_data",
           "slot_ready", "slot_lap", "slot_abort", "slot_wb_done", "order_valid", "order_core",
           "order_job", "order_cb", "payload_ready", "status_ready")
          + tuple(f"core{core}_{name}" for core in range(BENCH_CORES) for name in CORE_INPUTS))

# Decoding time of a token in cycles, as (weight, shortest, longest)
DECODE_QUICK = ((1.0, 0, 20),)
DECODE_MIXED = ((0.5, 0, 30), (0.3, 60, 300), (0.2, 500, 1_500))


# =============================================================================
# Job plans
# =============================================================================


@dataclass
class CbPlan:
    readouts: list              # (bits of columns 0.., commit)
    skip: bool = False
    iterations: int = 1


@dataclass
class JobPlan:
    tag: int
    params: object
    cbs: list
    payload: bytes = b""
    statuses: list = field(default_factory=list)


@dataclass
class Token:
    job: JobPlan
    cb: int
    decode: int = 0
    sequence: int = 0


def plan_job(tag, bg2, zc, tbs, modes, draw, p, discards=1):
    """A job whose CBs follow modes: pass, fail, discard (bad readouts first) or skip."""
    k = (10 if bg2 else 22) * zc
    desc = Descriptor(tbs=tbs, n_re=max(64, k), bg2=bg2, mod=1, zc=zc, iter_max=31, new_ctx=1)
    params = derive(desc, desc_index=tag, p=p)
    assert not params.param_err, params.errors
    c, k_prime = params.c, params.k_prime
    assert len(modes) == c

    tb_bits = draw.integers(0, 2, tbs)
    tb_crc = crc.attach(tb_bits, crc.tb_crc_kind(tbs))
    cbs, committed, skipped = [], [], []
    for r, part in enumerate(np.split(tb_crc, c)):
        block = crc.attach(part, "24B") if c > 1 else part
        good = np.concatenate([block, draw.integers(0, 2, k - k_prime)]).astype(np.uint8)
        bad = good.copy()
        bad[draw.integers(0, k_prime)] ^= 1
        iterations = int(draw.integers(1, 32))
        mode = modes[r]
        if mode == "skip":
            cbs.append(CbPlan([], True, 0))
            committed.append(np.zeros(k, np.uint8))
        elif mode == "fail":
            cbs.append(CbPlan([(bad, True)], False, iterations))
            committed.append(bad)
        elif mode == "discard":
            cbs.append(CbPlan([(bad, False)] * discards + [(good, True)], False, iterations))
            committed.append(good)
        else:
            cbs.append(CbPlan([(good, True)], False, iterations))
            committed.append(good)
        skipped.append(mode == "skip")

    job = JobPlan(tag, params, cbs)
    out = deseg.desegment(committed, tbs, k_prime, skipped)
    job.payload = out.payload
    for r, cb in enumerate(cbs):
        ok = (not cb.skip) and crc.cb_check(committed[r], k_prime, c, tbs)
        job.statuses.append((r, ok, cb.skip, cb.iterations, r == c - 1,
                             out.tb_crc_ok if r == c - 1 else None))
    return job


def small_tbs(bg2, zc, draw):
    """A random TBS with C = 1 that fits Zc, or None."""
    k = (10 if bg2 else 22) * zc
    top = min(k - 16, 3824) // 8 * 8
    # K' must reach 2 Zc, or the job is rejected for fillers in the punctured columns
    low = max(1, -(-(2 * zc - 16) // 8))
    if top < 8 or low > top // 8:
        return None
    return int(draw.integers(low, top // 8 + 1)) * 8


def multi_cb_tbs(bg2, zc, most=128):
    """The largest TBS with 1 < C <= most whose CBs fit Zc, or None."""
    k = (10 if bg2 else 22) * zc
    kcb = 3840 if bg2 else 8448
    for tbs in range(min(most * (kcb - 24), 40 * k) // 8 * 8, kcb - 24, -8):
        b = tbs + 24
        c = -(-b // (kcb - 24))
        if b % c == 0 and b // c + 24 <= k and 1 < c <= most:
            return tbs
    return None


def random_modes(c, draw):
    """Random CB modes; one job in four is aborted, so its CBs from a random one on are skipped."""
    modes = [["pass", "pass", "fail", "discard", "skip"][int(draw.integers(0, 5))] for _ in range(c)]
    if draw.random() < 0.25:
        first = int(draw.integers(0, c))
        modes[first:] = ["skip"] * (c - first)
    return modes


# =============================================================================
# Testbench
# =============================================================================


class Core:
    """Bench side of one decoder core: readouts, CRC results and decisions."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.prefix = f"core{index}_"
        self.crc_results = deque()
        self.busy = False
        self.col_waits = 0
        self.skip_waits = 0

    def sig(self, name):
        return getattr(self.bench.dut, self.prefix + name)

    async def crc_monitor(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(self.sig("crc_valid").value):
                self.crc_results.append((self.bench.cycle + 1, int(self.sig("crc_pass").value)))
            if int(self.sig("col_valid").value) and not int(self.sig("col_ready").value):
                self.col_waits += 1
            if (int(self.sig("done_valid").value) and int(self.sig("done_skip").value)
                    and not int(self.sig("done_ready").value)):
                self.skip_waits += 1

    async def send_readout(self, token, bits):
        bench = self.bench
        job = token.job
        zc = job.params.zc
        columns = SYSTEMATIC_COLUMNS[2 if job.params.bg2 else 1]
        mask = (1 << zc) - 1
        edge = None
        for column in range(columns):
            await bench.gap(0.3)
            await FallingEdge(bench.dut.clk)
            word = int("".join(str(b) for b in bits[column * zc:(column + 1) * zc][::-1]), 2)
            self.sig("col_valid").value = 1
            self.sig("col_job").value = job.tag
            self.sig("col_cb").value = token.cb
            self.sig("col_column").value = column
            self.sig("col_bits").value = word & mask
            self.sig("col_last").value = int(column == columns - 1)
            edge = await bench.handshake(self.sig("col_valid"), self.sig("col_ready"))
        return edge

    async def send_done(self, token, plan, commit):
        bench = self.bench
        job = token.job
        await bench.gap(0.3)
        await FallingEdge(bench.dut.clk)
        self.sig("done_valid").value = 1
        self.sig("done_job").value = job.tag
        self.sig("done_cb").value = token.cb
        self.sig("done_skip").value = int(plan.skip)
        self.sig("done_commit").value = int(commit)
        self.sig("done_iterations").value = plan.iterations
        self.sig("done_last_cb").value = int(token.cb == job.params.c - 1)
        await bench.handshake(self.sig("done_valid"), self.sig("done_ready"))

    async def run(self, token):
        """Decode one token: its readouts and their CRC results, then its done."""
        bench = self.bench
        job = token.job
        plan = job.cbs[token.cb]
        for _ in range(token.decode):
            await FallingEdge(bench.dut.clk)
        for bits, commit in plan.readouts:
            edge = await self.send_readout(token, bits)
            for _ in range(CRC_DELAY + 8):
                if self.crc_results:
                    break
                await FallingEdge(bench.dut.clk)
            if not self.crc_results:
                bench.errors.append(f"core {self.index} job {job.tag} CB {token.cb}: no CRC result")
                continue
            seen_edge, passed = self.crc_results.popleft()
            expected = crc.cb_check(bits, job.params.k_prime, job.params.c, job.params.desc.tbs)
            if passed != int(expected) or seen_edge - edge != CRC_DELAY:
                bench.errors.append(
                    f"core {self.index} job {job.tag} Zc {job.params.zc} CB {token.cb}: CRC pass "
                    f"{passed} after {seen_edge - edge} cycles, expected {int(expected)} after "
                    f"{CRC_DELAY}")
            await self.send_done(token, plan, commit)
            if not commit:
                bench.discards += 1
                await bench.gap(0.8)
        if plan.skip:
            await self.send_done(token, plan, False)
        bench.finished(token)
        self.busy = False


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.draw = rng(salt)
        self.p = len(dut.core0_col_bits)
        self.cycle = 0
        self.cores = []
        self.errors = []
        self.tasks = []
        self.decode = DECODE_QUICK
        self.policy = "lowest"
        self.stall_chance = 0.0
        self.out_of_order = 0
        self.discards = 0
        self.clear()

    def clear(self):
        """Bench state that a reset drops with the block."""
        self.payload = {}
        self.statuses = {}
        self.slot_free = [True] * SLOTS
        self.tokens = deque()
        self.order_fifo = deque()
        self.expected_order = []
        self.status_order = []
        self.job_order = []
        self.payload_order = []
        self.outstanding = set()
        self.sequence = 0
        for core in self.cores:
            core.busy = False
            core.crc_results.clear()

    async def clock_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, 1_000_000).start()
        for name in INPUTS:
            getattr(dut, name).value = 0
        await reset(dut.clk, dut.rst_n)
        self.core_count = int(dut.cores.value)
        self.cores = [Core(self, index) for index in range(self.core_count)]
        channels = handshakes(dut, "order_", "payload_", "status_")
        for core in self.cores:
            channels += handshakes(dut, f"{core.prefix}col_", f"{core.prefix}done_")
            channels.append(core.sig("crc_valid"))
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
        cocotb.start_soon(self.clock_counter())
        for core in self.cores:
            cocotb.start_soon(core.crc_monitor())
        cocotb.start_soon(self.payload_monitor())
        cocotb.start_soon(self.status_monitor())
        self.start_traffic()

    def start_traffic(self):
        self.tasks.append(cocotb.start_soon(self.dispatcher()))
        self.tasks.append(cocotb.start_soon(self.order_driver()))

    async def reset_in_traffic(self, cycles=4):
        """Reset with traffic in flight; the testbench drops that traffic with the block.

        Called just after a falling edge. The reset is asserted in that same
        cycle, because a driver stopped after its handshake leaves valid high,
        which the next edge would otherwise take as a second transfer.
        """
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        dut = self.dut
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.clear()
        dut.rst_n.value = 1
        self.start_traffic()

    # slot table
    async def load(self, job, now=False):
        """Load a slot; with now set, in the current cycle (just after a falling edge)."""
        dut = self.dut
        slot = job.tag % SLOTS
        word = pack_job_param(job_param_fields(job.params), p=self.p)
        if not now:
            await FallingEdge(dut.clk)
        dut.param_we.value = 1
        dut.param_slot.value = slot
        dut.param_data.value = word
        dut.status_we.value = 1
        dut.status_slot.value = slot
        dut.status_data.value = 0
        await FallingEdge(dut.clk)
        dut.param_we.value = 0
        dut.status_we.value = 0
        lap = (job.tag // SLOTS) & 1
        dut.slot_lap.value = (int(dut.slot_lap.value) & ~(1 << slot)) | (lap << slot)
        dut.slot_ready.value = int(dut.slot_ready.value) | (1 << slot)
        dut.slot_wb_done.value = int(dut.slot_wb_done.value) | (1 << slot)
        self.slot_free[slot] = False

    async def free(self, job):
        slot = job.tag % SLOTS
        await FallingEdge(self.dut.clk)
        self.dut.slot_ready.value = int(self.dut.slot_ready.value) & ~(1 << slot)
        self.dut.slot_wb_done.value = int(self.dut.slot_wb_done.value) & ~(1 << slot)
        self.slot_free[slot] = True

    # dispatch
    def decode_time(self):
        pick = self.draw.random() * sum(weight for weight, _, _ in self.decode)
        for weight, shortest, longest in self.decode:
            if pick < weight:
                return self.draw.randint(shortest, longest)
            pick -= weight
        return 0

    async def dispatcher(self):
        """Hand each token in order to an idle core and name that core in the order FIFO.

        A core is idle once it has sent the done of its last token. The dispatch
        takes the lowest-numbered idle core, or with the random policy any idle
        core, which a core sees as the same subsequence rule.
        """
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not self.tokens:
                continue
            idle = [core for core in self.cores if not core.busy]
            if not idle or len(self.order_fifo) >= ORDER_DEPTH:
                continue
            token = self.tokens.popleft()
            core = idle[0] if self.policy == "lowest" else self.draw.choice(idle)
            core.busy = True
            token.decode = self.decode_time()
            token.sequence = self.sequence
            self.sequence += 1
            self.outstanding.add(token.sequence)
            # An entry may reach the port late, so that a done can arrive first
            lag = self.draw.randint(0, 40) if self.draw.random() < 0.3 else 0
            self.order_fifo.append((self.cycle + lag, core.index, token.job.tag, token.cb))
            self.tasks.append(cocotb.start_soon(core.run(token)))

    def finished(self, token):
        """Count a token that finished while an older one was still out."""
        self.outstanding.discard(token.sequence)
        if any(sequence < token.sequence for sequence in self.outstanding):
            self.out_of_order += 1

    async def order_driver(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            offered = bool(self.order_fifo) and self.order_fifo[0][0] <= self.cycle
            if offered:
                _, core, tag, cb = self.order_fifo[0]
                dut.order_valid.value = 1
                dut.order_core.value = core
                dut.order_job.value = tag
                dut.order_cb.value = cb
            else:
                dut.order_valid.value = 0
            await ReadOnly()
            if offered and int(dut.order_ready.value):
                self.order_fifo.popleft()

    # monitors
    async def payload_monitor(self):
        dut = self.dut
        stall = 0
        while True:
            await FallingEdge(dut.clk)
            if stall == 0 and self.draw.random() < self.stall_chance:
                stall = self.draw.randint(100, 1_500)
            if stall:
                stall -= 1
                dut.payload_ready.value = 0
            else:
                dut.payload_ready.value = int(self.draw.random() < 0.7)
            await ReadOnly()
            if int(dut.payload_valid.value) and int(dut.payload_ready.value):
                tag = int(dut.payload_job.value)
                count = int(dut.payload_bytes.value)
                data = int(dut.payload_data.value).to_bytes(8, "little")
                if not 1 <= count <= 8:
                    self.errors.append(f"payload beat of job {tag} with {count} bytes")
                entry = self.payload.setdefault(tag, [bytearray(), 0])
                entry[0] += data[:count]
                entry[1] += int(dut.payload_last.value)
                if int(dut.payload_last.value):
                    self.payload_order.append(tag)

    async def status_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.status_ready.value = int(self.draw.random() < 0.6)
            await ReadOnly()
            if int(dut.status_valid.value) and int(dut.status_ready.value):
                tag = int(dut.status_job.value)
                last = int(dut.status_last_cb.value)
                status = (int(dut.status_cb.value), bool(int(dut.status_crc_ok.value)),
                          bool(int(dut.status_skipped.value)), int(dut.status_iterations.value),
                          bool(last), bool(int(dut.status_tb_crc_ok.value)) if last else None)
                self.statuses.setdefault(tag, []).append(status)
                self.status_order.append((tag,) + status)

    # drivers
    async def handshake(self, valid, ready):
        """Hold valid until ready; return the edge of the transfer."""
        while True:
            await ReadOnly()
            if int(ready.value):
                edge = self.cycle + 1
                await FallingEdge(self.dut.clk)
                valid.value = 0
                return edge
            await FallingEdge(self.dut.clk)

    async def gap(self, chance):
        while self.draw.random() < chance:
            await FallingEdge(self.dut.clk)

    async def complete(self, job, cycles=40_000):
        for _ in range(cycles):
            got = self.statuses.get(job.tag % TAGS, [])
            entry = self.payload.get(job.tag % TAGS)
            if len(got) >= job.params.c and entry and entry[1]:
                break
            await FallingEdge(self.dut.clk)
        self.check(job)
        self.statuses.pop(job.tag % TAGS, None)
        self.payload.pop(job.tag % TAGS, None)

    def check(self, job):
        name = f"job {job.tag} (BG{2 if job.params.bg2 else 1}, Zc {job.params.zc}, C {job.params.c})"
        entry = self.payload.get(job.tag % TAGS, [b"", 0])
        if bytes(entry[0]) != job.payload:
            first = next((i for i, (a, b) in enumerate(zip(entry[0], job.payload)) if a != b),
                         min(len(entry[0]), len(job.payload)))
            self.errors.append(f"{name}: payload {len(entry[0])} bytes, expected "
                               f"{len(job.payload)}, first difference at byte {first}")
        if entry[1] != 1:
            self.errors.append(f"{name}: {entry[1]} last beats")
        got = self.statuses.get(job.tag % TAGS, [])
        if got != job.statuses:
            self.errors.append(f"{name}: CB status {got} expected {job.statuses}")

    async def run(self, jobs, ahead=4, first_now=False):
        """Jobs in tag order, up to ahead of them loaded at once, their tokens dispatched in order."""
        pending = deque()
        for number, job in enumerate(jobs):
            while len(pending) >= ahead or not self.slot_free[job.tag % SLOTS]:
                done = pending.popleft()
                await self.complete(done)
                await self.free(done)
            await self.load(job, now=first_now and number == 0)
            self.job_order.append(job.tag % TAGS)
            self.expected_order += [(job.tag % TAGS,) + status for status in job.statuses]
            self.tokens.extend(Token(job, r) for r in range(job.params.c))
            pending.append(job)
        while pending:
            job = pending.popleft()
            await self.complete(job)
            await self.free(job)
        self.check_order()

    def check_order(self):
        """Statuses and payload in the dispatch order of the model, across jobs."""
        if self.status_order != self.expected_order:
            first = next((i for i, (a, b) in enumerate(zip(self.status_order, self.expected_order))
                          if a != b), min(len(self.status_order), len(self.expected_order)))
            self.errors.append(f"CB status order differs from dispatch order at status {first}: "
                               f"{self.status_order[first:first + 3]} expected "
                               f"{self.expected_order[first:first + 3]}")
        if self.payload_order != self.job_order:
            self.errors.append(f"payload of jobs {self.payload_order} ended out of order "
                               f"{self.job_order}")
        self.status_order, self.expected_order = [], []
        self.payload_order, self.job_order = [], []

    def verdict(self):
        self.watchdog.stop()
        assert not self.errors, "\n".join(self.errors[:20])


def jobs_of_small_tbs(bench, draw, count, modes_of):
    jobs = []
    for n in range(count):
        bg2 = n % 2
        sizes = [z for z in LIFTING_SIZES if z <= bench.p and small_tbs(bg2, z, draw)]
        zc = int(draw.choice(sizes))
        jobs.append(plan_job(n % TAGS, bg2, zc, small_tbs(bg2, zc, draw), modes_of(n), draw, bench.p))
    return jobs


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def every_lifting_size(dut):
    """CB CRC pass and fail, one TB each, at every lifting size of both graphs."""
    bench = Bench(dut, 1)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    jobs = []
    for bg2 in (0, 1):
        for zc in LIFTING_SIZES:
            if zc > bench.p:
                continue
            tbs = small_tbs(bg2, zc, draw)
            if tbs is None:
                continue
            for mode in ("pass", "fail"):
                jobs.append(plan_job(len(jobs), bg2, zc, tbs, [mode], draw, bench.p))
    for job in jobs:
        job.tag %= TAGS
    await bench.run(jobs)
    bench.verdict()
    dut._log.info("%d jobs checked", len(jobs))


@cocotb.test()
async def multi_cb_crc24b(dut):
    """CRC24B CBs at every lifting size that can hold C > 1, with skips and discards."""
    bench = Bench(dut, 2)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    jobs = []
    for bg2 in (0, 1):
        for zc in LIFTING_SIZES:
            if zc > bench.p:
                continue
            tbs = multi_cb_tbs(bg2, zc)
            if tbs is None:
                continue
            c = derive(Descriptor(tbs=tbs, n_re=9999, bg2=bg2, mod=1, zc=zc, iter_max=8)).c
            modes = [["pass", "fail", "discard", "skip"][int(draw.integers(0, 4))] for _ in range(c)]
            jobs.append(plan_job(len(jobs) % TAGS, bg2, zc, tbs, modes, draw, bench.p))
            jobs.append(plan_job(len(jobs) % TAGS, bg2, zc, tbs, ["pass"] * c, draw, bench.p))
    if not jobs:
        dut._log.warning("no lifting size up to P = %d holds C > 1", bench.p)
    await bench.run(jobs)
    bench.verdict()
    assert jobs, "build too small for multi-CB jobs"


@cocotb.test()
async def commit_discard_skip(dut):
    """Discarded readouts leave no trace; skipped CBs give zero bytes and fail the TB CRC."""
    bench = Bench(dut, 3)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    jobs = jobs_of_small_tbs(bench, draw, 20, lambda n: [["pass", "fail", "discard", "skip"][n % 4]])
    await bench.run(jobs, ahead=6)
    bench.verdict()


@cocotb.test()
async def cores_finish_out_of_order(dut):
    """Random finishing orders on the cores, full queues and payload stalls, in dispatch order.

    Tokens take from no time to 1,500 cycles to decode, so a later token often
    finishes first on another core, and that core fills both its entries while
    the unpacker waits for the older token. Jobs are aborted part way (their
    remaining CBs skipped) and readouts are discarded, while the payload port
    stalls for up to 1,500 cycles at a time.
    """
    bench = Bench(dut, 5)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    bench.decode = DECODE_MIXED
    bench.stall_chance = 0.002
    jobs = []
    sizes = [(bg2, zc) for bg2 in (0, 1) for zc in LIFTING_SIZES
             if zc <= bench.p and small_tbs(bg2, zc, draw)]
    multi = [(bg2, zc, most) for bg2 in (0, 1) for zc in LIFTING_SIZES for most in range(2, 7)
             if zc <= bench.p and multi_cb_tbs(bg2, zc, most)]
    for n in range(48):
        if n % 3 and multi:
            bg2, zc, most = multi[int(draw.integers(0, len(multi)))]
            tbs = multi_cb_tbs(bg2, zc, most)
        else:
            bg2, zc = sizes[int(draw.integers(0, len(sizes)))]
            tbs = small_tbs(bg2, zc, draw)
        c = derive(Descriptor(tbs=tbs, n_re=9999, bg2=bg2, mod=1, zc=zc, iter_max=8)).c
        jobs.append(plan_job(len(jobs) % TAGS, bg2, zc, tbs, random_modes(c, draw), draw, bench.p,
                             discards=int(draw.integers(1, 3))))
    half = len(jobs) // 2
    await bench.run(jobs[:half], ahead=6)
    bench.policy = "random"
    await bench.run(jobs[half:], ahead=6)
    bench.verdict()

    tokens = sum(job.params.c for job in jobs)
    skipped = sum(cb.skip for job in jobs for cb in job.cbs)
    col_waits = sum(core.col_waits for core in bench.cores)
    skip_waits = sum(core.skip_waits for core in bench.cores)
    dut._log.info("%d jobs, %d tokens (%d skipped, %d readouts discarded), %d finished out of "
                  "order, %d cycles of readouts and %d of skipped dones waiting",
                  len(jobs), tokens, skipped, bench.discards, bench.out_of_order, col_waits,
                  skip_waits)
    assert skipped and bench.discards and col_waits, "stimulus missed skips, discards or waits"
    if bench.core_count > 1:
        assert bench.out_of_order, "no token finished ahead of an older one"
        assert skip_waits, "no skipped done waited for a full queue"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with readouts and payload in flight, then jobs from tag 0 loaded in the first cycle."""
    bench = Bench(dut, 4)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    bench.decode = DECODE_MIXED

    for cycles in (150, 40, 700):
        first = cocotb.start_soon(bench.run(jobs_of_small_tbs(bench, draw, 6, lambda n: ["pass"])))
        bench.tasks.append(first)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        await bench.reset_in_traffic()
        jobs = jobs_of_small_tbs(bench, draw, 5, lambda n: random_modes(1, draw))
        await bench.run(jobs, first_now=True)
    bench.verdict()
