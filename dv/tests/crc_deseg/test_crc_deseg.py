# =============================================================================
# test_crc_deseg.py : CB CRC, desegmentation and payload against the model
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
INPUTS = ("param_we", "param_slot", "param_data", "status_we", "status_slot", "status_data",
          "slot_ready", "slot_lap", "slot_abort", "slot_wb_done", "col_valid", "col_job",
          "col_cb", "col_column", "col_bits", "col_last", "done_valid", "done_job", "done_cb",
          "done_skip", "done_commit", "done_iterations", "done_last_cb", "payload_ready",
          "status_ready")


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


def plan_job(tag, bg2, zc, tbs, modes, draw, p):
    """A job whose CBs follow modes: pass, fail, discard (a bad readout first) or skip."""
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
            cbs.append(CbPlan([(bad, False), (good, True)], False, iterations))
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


def multi_cb_tbs(bg2, zc):
    """The largest TBS with C > 1 whose CBs fit Zc, or None."""
    k = (10 if bg2 else 22) * zc
    kcb = 3840 if bg2 else 8448
    for tbs in range(min(128 * (kcb - 24), 40 * k) // 8 * 8, kcb - 24, -8):
        b = tbs + 24
        c = -(-b // (kcb - 24))
        if b % c == 0 and b // c + 24 <= k and c > 1:
            return tbs
    return None


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.draw = rng(salt)
        self.p = len(dut.col_bits)
        self.cycle = 0
        self.crc_results = deque()
        self.payload = {}
        self.statuses = {}
        self.errors = []
        self.slot_free = [True] * SLOTS
        self.tasks = []

    async def clock_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, 400_000).start()
        for name in INPUTS:
            getattr(dut, name).value = 0
        await reset(dut.clk, dut.rst_n)
        channels = handshakes(dut, "col_", "done_", "payload_", "status_") + [dut.crc_valid]
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
        cocotb.start_soon(self.clock_counter())
        cocotb.start_soon(self.crc_monitor())
        cocotb.start_soon(self.payload_monitor())
        cocotb.start_soon(self.status_monitor())

    async def reset_in_traffic(self, cycles=4):
        """Reset with traffic in flight; the testbench drops that traffic with the block."""
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.crc_results.clear()
        self.payload.clear()
        self.statuses.clear()
        self.slot_free = [True] * SLOTS
        dut.rst_n.value = 1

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

    # monitors
    async def crc_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.crc_valid.value):
                self.crc_results.append((self.cycle + 1, int(dut.crc_pass.value)))

    async def payload_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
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

    async def status_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.status_ready.value = int(self.draw.random() < 0.6)
            await ReadOnly()
            if int(dut.status_valid.value) and int(dut.status_ready.value):
                tag = int(dut.status_job.value)
                last = int(dut.status_last_cb.value)
                self.statuses.setdefault(tag, []).append((
                    int(dut.status_cb.value), bool(int(dut.status_crc_ok.value)),
                    bool(int(dut.status_skipped.value)), int(dut.status_iterations.value),
                    bool(last), bool(int(dut.status_tb_crc_ok.value)) if last else None))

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

    async def send_readout(self, job, r, bits, zc, columns):
        dut = self.dut
        mask = (1 << zc) - 1
        edge = None
        for column in range(columns):
            await self.gap(0.3)
            await FallingEdge(dut.clk)
            word = int("".join(str(b) for b in bits[column * zc:(column + 1) * zc][::-1]), 2)
            dut.col_valid.value = 1
            dut.col_job.value = job.tag
            dut.col_cb.value = r
            dut.col_column.value = column
            dut.col_bits.value = word & mask
            dut.col_last.value = int(column == columns - 1)
            edge = await self.handshake(dut.col_valid, dut.col_ready)
        return edge

    async def send_done(self, job, r, plan, commit):
        dut = self.dut
        await self.gap(0.3)
        await FallingEdge(dut.clk)
        dut.done_valid.value = 1
        dut.done_job.value = job.tag
        dut.done_cb.value = r
        dut.done_skip.value = int(plan.skip)
        dut.done_commit.value = int(commit)
        dut.done_iterations.value = plan.iterations
        dut.done_last_cb.value = int(r == job.params.c - 1)
        await self.handshake(dut.done_valid, dut.done_ready)

    async def run_job(self, job):
        zc = job.params.zc
        columns = SYSTEMATIC_COLUMNS[2 if job.params.bg2 else 1]
        for r, plan in enumerate(job.cbs):
            for bits, commit in plan.readouts:
                edge = await self.send_readout(job, r, bits, zc, columns)
                for _ in range(CRC_DELAY + 8):
                    if self.crc_results:
                        break
                    await FallingEdge(self.dut.clk)
                if not self.crc_results:
                    self.errors.append(f"job {job.tag} CB {r}: no CRC result")
                    continue
                seen_edge, passed = self.crc_results.popleft()
                expected = crc.cb_check(bits, job.params.k_prime, job.params.c, job.params.desc.tbs)
                if passed != int(expected) or seen_edge - edge != CRC_DELAY:
                    self.errors.append(
                        f"job {job.tag} Zc {zc} CB {r}: CRC pass {passed} after "
                        f"{seen_edge - edge} cycles, expected {int(expected)} after {CRC_DELAY}")
                await self.send_done(job, r, plan, commit)
            if plan.skip:
                await self.send_done(job, r, plan, False)

    async def complete(self, job, cycles=20_000):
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
        """Jobs in tag order, up to ahead of them loaded at once."""
        pending = deque()
        for number, job in enumerate(jobs):
            while len(pending) >= ahead or not self.slot_free[job.tag % SLOTS]:
                done = pending.popleft()
                await done[1]
                await self.complete(done[0])
                await self.free(done[0])
            await self.load(job, now=first_now and number == 0)
            task = cocotb.start_soon(self.run_job(job))
            self.tasks.append(task)
            pending.append((job, task))
            await task
        while pending:
            job, task = pending.popleft()
            await task
            await self.complete(job)
            await self.free(job)

    def verdict(self):
        self.watchdog.stop()
        assert not self.errors, "\n".join(self.errors[:20])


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
    jobs = []
    for n in range(20):
        bg2 = n % 2
        sizes = [z for z in LIFTING_SIZES if z <= bench.p and small_tbs(bg2, z, draw)]
        zc = int(draw.choice(sizes))
        modes = [["pass", "fail", "discard", "skip"][n % 4]]
        jobs.append(plan_job(n % TAGS, bg2, zc, small_tbs(bg2, zc, draw), modes, draw, bench.p))
    await bench.run(jobs, ahead=6)
    bench.verdict()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with readouts and payload in flight, then jobs from tag 0 loaded in the first cycle."""
    bench = Bench(dut, 4)
    await bench.start()
    draw = np.random.default_rng(bench.draw.getrandbits(32))

    def jobs_from(count):
        out = []
        for n in range(count):
            bg2 = n % 2
            sizes = [z for z in LIFTING_SIZES if z <= bench.p and small_tbs(bg2, z, draw)]
            zc = int(draw.choice(sizes))
            out.append(plan_job(n % TAGS, bg2, zc, small_tbs(bg2, zc, draw), ["pass"], draw, bench.p))
        return out

    for cycles in (150, 40, 700):
        first = cocotb.start_soon(bench.run(jobs_from(6)))
        bench.tasks.append(first)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        await bench.reset_in_traffic()
        jobs = jobs_from(5)
        await bench.run(jobs, first_now=True)
    bench.verdict()
