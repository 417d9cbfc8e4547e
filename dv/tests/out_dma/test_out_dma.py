# =============================================================================
# test_out_dma.py : payload bursts, records and retirement of the output DMA
# =============================================================================

from collections import deque
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiResp, AxiWriteBus

from alm_model import record
from alm_model.basegraph import LIFTING_SIZES
from alm_model.params import Descriptor, derive, job_param_fields, pack_job_param
from tb.axi import DelayedResponses, ResponseIds
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 10_000

SLOTS = 8
TAGS = 16
OUT_ID = 3
BEAT = 32
FILL = 0xA5
MEMORY_LATENCY = 200
INPUTS = ("param_we", "param_slot", "param_data", "status_we", "status_slot", "status_data",
          "slot_ready", "slot_lap", "slot_abort", "slot_wb_done", "payload_valid", "payload_job",
          "payload_data", "payload_bytes", "payload_last", "status_valid", "status_job",
          "status_cb", "status_crc_ok", "status_skipped", "status_iterations", "status_last_cb",
          "status_tb_crc_ok", "uci_valid", "uci_job", "uci_wr_err")

# Record status flag UCI_WR_ERR (Interface specification, section 6.7)
UCI_WR_ERR = 1 << 10


# =============================================================================
# Memory with write-response latency and error injection
# =============================================================================


class LatencyRam(AxiRamWrite):
    def __init__(self, bench, latency):
        dut = bench.dut
        super().__init__(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                         reset_active_level=False, size=2 ** 40)
        self.b_channel = DelayedResponses(self.b_channel, bench, latency)
        self.error_ranges = []

    async def _write(self, address, data):
        for low, high in self.error_ranges:
            if low <= address < high:
                raise IOError("injected write error")
        self.write(address, data)


def pause_generator(draw, busy):
    while True:
        yield draw.random() < busy


# =============================================================================
# Jobs
# =============================================================================


@dataclass
class Job:
    tag: int
    params: object
    payload: bytes
    statuses: list
    slot_status: int = 0
    out_error: bool = False
    record_error: bool = False
    wb_delay: int = 0
    uci_delay: int = 0
    uci_error: bool = False
    aborted: bool = False
    expected_record: bytes = b""
    seen: dict = field(default_factory=dict)

    @property
    def record_address(self):
        return self.params.desc.record_addr & ~0xFF


def make_job(tag, draw, index, tbs=None, c=None, out_addr=None, zc=None):
    """A job with random payload and CB results; sizes are consistent with derive()."""
    if tbs is None:
        tbs = int(draw.choice([8, 24, 256, 1000, 3824, 8000, 20496, 25104]))
    desc = Descriptor(tbs=tbs, n_re=4000, bg2=0, mod=2, zc=zc or 384, iter_max=10,
                      out_addr=out_addr if out_addr is not None else
                      0x1_0000_0000 + index * 0x10000 + int(draw.integers(0, 128)) * 32,
                      record_addr=0x2_0000_0000 + index * 0x400 + int(draw.integers(0, 256)),
                      softbuf_addr=0, user_tag=int(draw.integers(0, 2 ** 32)))
    if zc is None:
        # smallest lifting size that holds the CB, as the standard picks it, with
        # fewer REs where a small TB cannot take 4,000
        desc.n_re, desc.zc = next((n_re, z) for n_re in (4000, 256, 64) for z in LIFTING_SIZES
                                  if not derive(replace(desc, n_re=n_re, zc=z)).param_err)
    params = derive(desc, desc_index=int(draw.integers(0, 2 ** 16)))
    assert not params.param_err, params.errors
    payload = bytes(draw.integers(0, 256, tbs // 8, dtype=np.uint8))
    statuses = []
    for r in range(params.c):
        skipped = bool(draw.random() < 0.1)
        statuses.append(record.CbStatus(0 if skipped else int(draw.integers(1, 32)), skipped,
                                        (not skipped) and bool(draw.random() < 0.8)))
    tb_ok = all(s.crc_ok for s in statuses) and bool(draw.random() < 0.9)
    job = Job(tag, params, payload, statuses)
    job.tb_crc_ok = tb_ok
    job.slot_status = int(draw.choice([0, record.NEW_DATA, record.INPUT_SHORT | record.NEW_DATA,
                                       record.HARQ_LOST | record.NEW_DATA, record.INPUT_LONG,
                                       record.HARQ_RD_ERR | record.NEW_DATA, record.HARQ_WR_ERR]))
    return job


def make_rejected_job(tag, draw, index, no_record=False):
    """A job rejected at setup, or one entered by SKIP that writes no record."""
    job = make_job(tag, draw, index, tbs=1000)
    job.params.desc.tbs = 1004
    job.params = derive(job.params.desc, desc_index=job.params.desc_index)
    assert job.params.param_err
    job.params.no_record = int(no_record)
    job.payload = b""
    job.statuses = []
    job.tb_crc_ok = False
    job.slot_status = 0 if no_record else record.PARAM_ERR
    return job


def expected_record(job):
    status = job.slot_status | (record.TB_CRC_OK if job.tb_crc_ok else 0)
    status |= record.OUT_WR_ERR if job.out_error else 0
    status |= record.ABORTED if job.aborted else 0
    status |= UCI_WR_ERR if job.uci_error else 0
    rec = record.Record(status, job.params.desc_index, job.params.desc.tbs,
                        job.params.desc.user_tag, job.statuses)
    return rec.to_bytes()


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, aw_busy=0.3, w_busy=0.3, latency=MEMORY_LATENCY):
        self.dut = dut
        self.draw = rng(salt)
        self.np_draw = np.random.default_rng(self.draw.getrandbits(32))
        self.cycle = 0
        self.errors = []
        self.retired = []
        self.aw_log = []            # (cycle, address, beats)
        self.b_log = []             # (cycle, resp)
        self.latency = latency
        self.aw_busy, self.w_busy = aw_busy, w_busy
        self.slot_free = [True] * SLOTS
        self.jobs_by_slot = {}
        self.tasks = []

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, 600_000).start()
        for name in INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(self.clock_counter())
        self.ram = LatencyRam(self, self.latency)
        self.ram.aw_channel.set_pause_generator(pause_generator(self.draw, self.aw_busy))
        self.ram.w_channel.set_pause_generator(pause_generator(self.draw, self.w_busy))
        await reset(dut.clk, dut.rst_n, cycles=5)
        ResponseIds(dut, read=False).start()
        channels = handshakes(dut, "payload_", "status_", "uci_", "m_axi_aw", "m_axi_w",
                              "m_axi_b")
        ProgressCheck(dut.clk, channels + [dut.retire_valid], PROGRESS_LIMIT, log=dut._log).start()
        cocotb.start_soon(self.axi_monitor())
        cocotb.start_soon(self.retire_monitor())

    async def clock_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # AXI protocol rules of the interface specification
    async def axi_monitor(self):
        dut = self.dut
        bursts = deque()
        in_burst = False
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            edge = self.cycle + 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                address = int(dut.m_axi_awaddr.value)
                beats = int(dut.m_axi_awlen.value) + 1
                fields = (int(dut.m_axi_awid.value), int(dut.m_axi_awsize.value),
                          int(dut.m_axi_awburst.value), int(dut.m_axi_awcache.value),
                          int(dut.m_axi_awprot.value))
                if fields != (OUT_ID, 5, 1, 3, 0):
                    self.errors.append(f"AW fields id/size/burst/cache/prot {fields}")
                if beats > 16:
                    self.errors.append(f"burst of {beats} beats at {address:#x}")
                if address % BEAT:
                    self.errors.append(f"burst address {address:#x} not beat aligned")
                if (address % 4096) + beats * BEAT > 4096:
                    self.errors.append(f"burst at {address:#x} of {beats} beats crosses 4 KB")
                bursts.append((edge, beats))
                self.aw_log.append((edge, address, beats))
            wvalid = int(dut.m_axi_wvalid.value)
            if in_burst and not wvalid:
                self.errors.append(f"WVALID dropped inside a burst at cycle {edge}")
            if wvalid and int(dut.m_axi_wready.value):
                in_burst = not int(dut.m_axi_wlast.value)
            elif wvalid:
                in_burst = True
            if bursts and not wvalid and not in_burst and edge - bursts[0][0] > 8:
                self.errors.append(f"no W data 8 cycles after AW of cycle {bursts[0][0]}")
                bursts.popleft()
            if wvalid and int(dut.m_axi_wready.value) and int(dut.m_axi_wlast.value) and bursts:
                bursts.popleft()
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_log.append((edge, int(dut.m_axi_bresp.value)))

    async def retire_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.retire_valid.value):
                self.retired.append((self.cycle + 1, int(dut.retire_job.value),
                                     int(dut.retire_record_err.value)))

    async def reset_in_traffic(self, task, cycles=4):
        """Reset the block and the memory with bursts in flight, and forget that traffic.

        Returns just after the falling edge that releases the reset.
        """
        task.cancel()
        for extra in self.tasks:
            extra.cancel()
        self.tasks = []
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.retired.clear()
        self.aw_log.clear()
        self.b_log.clear()
        self.slot_free = [True] * SLOTS
        self.jobs_by_slot = {}
        dut.rst_n.value = 1

    # slot table
    async def load(self, job, now=False):
        """Load a slot; with now set, in the current cycle (just after a falling edge)."""
        dut = self.dut
        slot = job.tag % SLOTS
        if not now:
            await FallingEdge(dut.clk)
        dut.param_we.value = 1
        dut.param_slot.value = slot
        dut.param_data.value = pack_job_param(job_param_fields(job.params))
        dut.status_we.value = 1
        dut.status_slot.value = slot
        dut.status_data.value = job.slot_status
        await FallingEdge(dut.clk)
        dut.param_we.value = 0
        dut.status_we.value = 0
        lap = (job.tag // SLOTS) & 1
        dut.slot_lap.value = (int(dut.slot_lap.value) & ~(1 << slot)) | (lap << slot)
        dut.slot_ready.value = int(dut.slot_ready.value) | (1 << slot)
        abort = int(dut.slot_abort.value) & ~(1 << slot)
        dut.slot_abort.value = abort | (int(job.aborted) << slot)
        if job.wb_delay == 0:
            dut.slot_wb_done.value = int(dut.slot_wb_done.value) | (1 << slot)
        self.slot_free[slot] = False
        self.jobs_by_slot[slot] = job
        job.seen["loaded"] = self.cycle

    async def free(self, job):
        slot = job.tag % SLOTS
        await FallingEdge(self.dut.clk)
        self.dut.slot_ready.value = int(self.dut.slot_ready.value) & ~(1 << slot)
        self.dut.slot_wb_done.value = int(self.dut.slot_wb_done.value) & ~(1 << slot)
        self.slot_free[slot] = True

    async def set_wb_done(self, job):
        slot = job.tag % SLOTS
        await FallingEdge(self.dut.clk)
        self.dut.slot_wb_done.value = int(self.dut.slot_wb_done.value) | (1 << slot)
        job.seen["wb_done"] = self.cycle + 1

    # input streams
    async def hold(self, valid, ready):
        while True:
            await ReadOnly()
            if int(ready.value):
                await FallingEdge(self.dut.clk)
                valid.value = 0
                return
            await FallingEdge(self.dut.clk)

    async def gap(self, chance):
        while self.draw.random() < chance:
            await FallingEdge(self.dut.clk)

    async def send_job(self, job, busy=0.3):
        dut = self.dut
        c = len(job.statuses)
        total = len(job.payload)
        per_cb = [min(total, (r + 1) * total // c) for r in range(c)]
        sent = 0
        for r in range(c):
            while sent < per_cb[r] and (per_cb[r] - sent >= 8 or r == c - 1):
                count = min(8, total - sent)
                await self.gap(busy)
                await FallingEdge(dut.clk)
                dut.payload_valid.value = 1
                dut.payload_job.value = job.tag % TAGS
                dut.payload_data.value = int.from_bytes(job.payload[sent:sent + count], "little")
                dut.payload_bytes.value = count
                dut.payload_last.value = int(sent + count == total)
                await self.hold(dut.payload_valid, dut.payload_ready)
                sent += count
            status = job.statuses[r]
            await self.gap(busy)
            await FallingEdge(dut.clk)
            dut.status_valid.value = 1
            dut.status_job.value = job.tag % TAGS
            dut.status_cb.value = r
            dut.status_crc_ok.value = int(status.crc_ok)
            dut.status_skipped.value = int(status.skipped)
            dut.status_iterations.value = status.iterations
            dut.status_last_cb.value = int(r == c - 1)
            dut.status_tb_crc_ok.value = int(job.tb_crc_ok and r == c - 1)
            await self.hold(dut.status_valid, dut.status_ready)
        job.seen["input_done"] = self.cycle

    async def report_uci(self, jobs):
        """One UCI report per job in job order: at once when the job's slot is
        live, or uci_delay cycles after its input has been sent."""
        dut = self.dut
        for job in jobs:
            while "loaded" not in job.seen or (job.uci_delay and "input_done" not in job.seen):
                await FallingEdge(dut.clk)
            for _ in range(job.uci_delay):
                await FallingEdge(dut.clk)
            dut.uci_valid.value = 1
            dut.uci_job.value = job.tag % TAGS
            dut.uci_wr_err.value = int(job.uci_error)
            await self.hold(dut.uci_valid, dut.uci_ready)
            job.seen["uci"] = self.cycle

    # sequence
    async def run(self, jobs, ahead=6, busy=0.3, first_now=False):
        for job in jobs:
            self.prefill(job)
        self.tasks.append(cocotb.start_soon(self.report_uci(jobs)))
        active = deque()
        for number, job in enumerate(jobs):
            while not self.slot_free[job.tag % SLOTS] or len(active) >= ahead:
                await self.wait_retire(active.popleft())
            await self.load(job, now=first_now and number == 0)
            active.append(job)
            if job.wb_delay:
                self.tasks.append(cocotb.start_soon(self.delayed_wb(job)))
            await self.send_job(job, busy)
        while active:
            await self.wait_retire(active.popleft())

    async def delayed_wb(self, job):
        while "input_done" not in job.seen:
            await FallingEdge(self.dut.clk)
        for _ in range(job.wb_delay):
            await FallingEdge(self.dut.clk)
        await self.set_wb_done(job)

    async def wait_retire(self, job, cycles=100_000):
        for _ in range(cycles):
            if any(t == job.tag % TAGS for _, t, _ in self.retired):
                break
            await FallingEdge(self.dut.clk)
        else:
            self.errors.append(f"job {job.tag} never retired")
        entry = next((x for x in self.retired if x[1] == job.tag % TAGS), None)
        if entry:
            self.retired.remove(entry)
            job.seen["retire"] = entry[0]
            if entry[2] != int(job.record_error):
                self.errors.append(f"job {job.tag}: retire_record_err {entry[2]}")
        await self.free(job)

    def prefill(self, job):
        out = job.params.desc.out_addr
        self.ram.write(out - 64, bytes([FILL]) * (len(job.payload) + 128))
        self.ram.write(job.record_address, bytes([FILL]) * 256)

    # checks
    def check(self, jobs):
        retire_order = [j.seen.get("retire", -1) for j in jobs]
        if retire_order != sorted(retire_order):
            self.errors.append(f"retirement out of job order: {retire_order}")
        for job in jobs:
            name = f"job {job.tag} (TBS {job.params.desc.tbs}, C {job.params.c})"
            out = job.params.desc.out_addr
            size = len(job.payload)
            seen = self.ram.read(out, size)
            if job.aborted:
                if [a for _, a, _ in self.aw_log if out <= a < out + size]:
                    self.errors.append(f"{name}: payload bursts of a job aborted before its first CB")
            elif not job.out_error and seen != job.payload:
                first = next(i for i in range(size) if seen[i] != job.payload[i])
                self.errors.append(f"{name}: payload differs from byte {first}")
            if self.ram.read(out - 64, 64) != bytes([FILL]) * 64 or \
                    self.ram.read(out + size, 64) != bytes([FILL]) * 64:
                self.errors.append(f"{name}: bytes written outside the payload")
            expected = expected_record(job)
            if not job.record_error and not job.params.no_record:
                got = self.ram.read(job.record_address, len(expected))
                if got != expected:
                    self.errors.append(f"{name}: record {record.describe_difference(expected, got)}")
                after = self.ram.read(job.record_address + len(expected), 256 - len(expected))
                if after != bytes([FILL]) * len(after):
                    self.errors.append(f"{name}: bytes written past the record")
            # record after its payload responses, the write-back done level
            # and the job's UCI report
            record_aw = [e for e, a, _ in self.aw_log if a == job.record_address]
            if "uci" not in job.seen:
                self.errors.append(f"{name}: UCI report never taken")
            elif job.seen.get("retire", -1) <= job.seen["uci"]:
                self.errors.append(f"{name}: retired before its UCI report was taken")
            if job.params.no_record:
                if record_aw or self.ram.read(job.record_address, 256) != bytes([FILL]) * 256:
                    self.errors.append(f"{name}: a job without a record wrote one")
                continue
            if len(record_aw) != 1:
                self.errors.append(f"{name}: {len(record_aw)} record bursts")
                continue
            payload_aw = [e for e, a, _ in self.aw_log if out <= a < out + size]
            if payload_aw and max(payload_aw) > record_aw[0]:
                self.errors.append(f"{name}: payload burst after the record burst")
            if "wb_done" in job.seen and record_aw[0] <= job.seen["wb_done"]:
                self.errors.append(f"{name}: record written before write-back done")
            if record_aw[0] <= job.seen.get("uci", record_aw[0]):
                self.errors.append(f"{name}: record written before its UCI report")

    async def settle(self, cycles=50):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    def verdict(self, jobs):
        self.watchdog.stop()
        self.check(jobs)
        assert not self.errors, "\n".join(self.errors[:20])


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def payload_and_records(dut):
    """Random TB sizes and output offsets, 200-cycle responses, random AW and W backpressure."""
    bench = Bench(dut, 1)
    await bench.start()
    jobs = [make_job(n % TAGS, bench.np_draw, n) for n in range(24)]
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)
    assert sum(b for _, _, b in bench.aw_log) > 200


@cocotb.test()
async def four_kb_boundaries(dut):
    """Payloads that start just below a 4 KB boundary and span several."""
    bench = Bench(dut, 2, aw_busy=0.1, w_busy=0.5)
    await bench.start()
    jobs = []
    for n, offset in enumerate((4096 - 32, 4096 - 512, 4096 - 480, 0, 4096 - 64)):
        out = 0x3_0000_0000 + n * 0x10000 + offset
        jobs.append(make_job(n, bench.np_draw, n, tbs=25104, out_addr=out))
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def record_waits_for_writeback(dut):
    """The record is not written until the slot's write-back done level rises."""
    bench = Bench(dut, 3)
    await bench.start()
    jobs = [make_job(n, bench.np_draw, n, tbs=1000) for n in range(6)]
    for n, job in enumerate(jobs):
        job.wb_delay = 300 + 150 * n
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def payload_write_error(dut):
    """A payload error stops the job's payload, sets OUT_WR_ERR, and the next job is clean."""
    bench = Bench(dut, 4)
    await bench.start()
    jobs = [make_job(n, bench.np_draw, n, tbs=25104) for n in range(4)]
    victim = jobs[1]
    out = victim.params.desc.out_addr
    bench.ram.error_ranges.append((out + 1024, out + 1056))
    victim.out_error = True
    await bench.run(jobs, ahead=2)
    await bench.settle()
    bench.verdict(jobs)

    # no payload burst of the job leaves after its error response has returned
    size = len(victim.payload)
    bursts = [(e, a) for e, a, _ in bench.aw_log if out <= a < out + size]
    failing = next(e for e, a in bursts if a <= out + 1024 < a + 16 * BEAT)
    error_edges = [e for e, resp in bench.b_log if resp != AxiResp.OKAY]
    assert error_edges, "no error response was seen"
    late = [a for e, a in bursts if e > error_edges[0] + 2]
    assert not late, f"payload bursts after the error response: {[hex(a) for a in late]}"
    assert failing <= error_edges[0]


@cocotb.test()
async def record_write_error(dut):
    """A record error is flagged at retirement and the next job continues."""
    bench = Bench(dut, 5)
    await bench.start()
    jobs = [make_job(n, bench.np_draw, n, tbs=3824) for n in range(4)]
    jobs[2].record_error = True
    low = jobs[2].record_address
    bench.ram.error_ranges.append((low, low + 256))
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def streaming_no_backpressure(dut):
    """Back-to-back input with a ready memory, to check nothing waits on itself."""
    bench = Bench(dut, 6, aw_busy=0.0, w_busy=0.0, latency=200)
    await bench.start()
    jobs = [make_job(n % TAGS, bench.np_draw, n, tbs=8000) for n in range(18)]
    await bench.run(jobs, ahead=8, busy=0.0)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def rejected_and_recordless_jobs(dut):
    """A rejected job writes only its record; a skipped descriptor writes nothing but retires."""
    bench = Bench(dut, 7)
    await bench.start()
    draw = bench.np_draw
    jobs = [make_job(0, draw, 0, tbs=1000), make_rejected_job(1, draw, 1),
            make_job(2, draw, 2, tbs=8000), make_rejected_job(3, draw, 3, no_record=True),
            make_rejected_job(4, draw, 4), make_job(5, draw, 5, tbs=256)]
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with payload and record bursts in flight, then jobs from tag 0 loaded in the first cycle."""
    bench = Bench(dut, 8)
    await bench.start()
    next_tag = 0
    for round_number, cycles in enumerate((300, 1200, 60)):
        base = 100 + 20 * round_number
        # the early jobs follow the tags the unit has reached, so that each
        # round's reset finds bursts in flight
        early = [make_job((next_tag + n) % TAGS, bench.np_draw, base + n, tbs=20496)
                 for n in range(4)]
        task = cocotb.start_soon(bench.run(early))
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        await bench.reset_in_traffic(task)
        jobs = [make_job(n, bench.np_draw, base + 10 + n) for n in range(5)]
        await bench.run(jobs, first_now=True)
        next_tag = 5
        await bench.settle()
        bench.check(jobs)
    bench.verdict([])


@cocotb.test()
async def aborted_before_first_cb(dut):
    """A job marked aborted before its first CB writes no payload and an ABORTED record."""
    bench = Bench(dut, 9)
    await bench.start()
    jobs = [make_job(n, bench.np_draw, 200 + n, tbs=8000) for n in range(5)]
    for n in (1, 3):
        job = jobs[n]
        job.aborted = True
        job.statuses = [record.CbStatus(0, True, False) for _ in job.statuses]
        job.tb_crc_ok = False
        job.payload = bytes(len(job.payload))
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def records_up_to_160_cbs(dut):
    """Records of 129, 152 and 160 CBs fill the fifth status line; C = 32 and 33 border a line."""
    bench = Bench(dut, 10)
    await bench.start()
    draw = bench.np_draw
    sizes = (129, 152, 160, 32, 33)
    # payloads of up to 169 KB, each in its own megabyte
    jobs = [make_job(n, draw, 300 + n, tbs=c * 8424 - 24, out_addr=0x5_0000_0000 + n * 0x10_0000)
            for n, c in enumerate(sizes)]
    assert [job.params.c for job in jobs] == list(sizes)
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)


@cocotb.test()
async def records_wait_for_uci_reports(dut):
    """Reports long after the payload, a UCI write error flagged in the record
    of its own job only, and a rejected and a recordless job whose reports
    come late and hold their retirement."""
    bench = Bench(dut, 11)
    await bench.start()
    draw = bench.np_draw
    jobs = [make_job(0, draw, 400, tbs=1000), make_job(1, draw, 401, tbs=8000),
            make_rejected_job(2, draw, 402), make_job(3, draw, 403, tbs=256),
            make_rejected_job(4, draw, 404, no_record=True), make_job(5, draw, 405, tbs=3824),
            make_job(6, draw, 406, tbs=25104), make_job(7, draw, 407, tbs=24)]
    delays = (900, 0, 700, 1500, 600, 0, 50, 400)
    for job, delay in zip(jobs, delays):
        job.uci_delay = delay
    jobs[1].uci_error = True
    jobs[3].uci_error = True
    jobs[6].uci_error = True
    await bench.run(jobs)
    await bench.settle()
    bench.verdict(jobs)
    # a report that comes long after the payload sets when the record leaves
    for job in (jobs[0], jobs[3]):
        record_aw = next(e for e, a, _ in bench.aw_log if a == job.record_address)
        assert record_aw - job.seen["uci"] < 20, (
            f"job {job.tag}: record {record_aw - job.seen['uci']} cycles after its report")
