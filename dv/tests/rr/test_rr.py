# =============================================================================
# test_rr.py : rate recovery, CB buffers and HARQ soft buffers
# =============================================================================

import logging
import os
from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from alm_model import params as P
from alm_model import ratematch as R
from alm_model.harq import HarqTable
from tb.axi import AxiMemory, ResponseIds
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import SlotTable, job_tag
from tb.watchdog import Watchdog

STARTUP_BEATS = 4
FLAG_HARQ_RD = 1 << 4
FLAG_HARQ_WR = 1 << 5

# A deadlock shows as a long run of cycles in which no port of the unit moves.
# The longest quiet stretch in passing runs is logged by each case.
IDLE_LIMIT = 20_000
PROGRESS_HANDSHAKES = (("cb_valid", "cb_ready"), ("dec_token_valid", "dec_token_ready"),
                       ("harq_fill_req", "harq_fill_ack"), ("m_axi_arvalid", "m_axi_arready"),
                       ("m_axi_rvalid", "m_axi_rready"), ("m_axi_awvalid", "m_axi_awready"),
                       ("m_axi_wvalid", "m_axi_wready"), ("m_axi_bvalid", "m_axi_bready"))


def startup_limit(qm):
    """Cycles a packet's first beats may wait: the first CB's row set-up of 5 + Qm
    cycles (architecture, rate recovery), one cycle to see its fill begin, one to
    open the CB and one through the input queue."""
    return 5 + qm + 3


def build_p():
    for define in os.environ.get("ALM_DEFINES", "").split():
        name, _, value = define.partition("=")
        if name == "ALM_P":
            return int(value)
    return P.DEFAULT_P


P_BUILD = build_p()


def pack_lanes(values, lanes):
    word = 0
    for lane in range(lanes):
        word |= (int(values[lane]) & 0xFF) << (8 * lane)
    return word


def unpack_lanes(word, lanes):
    raw = np.frombuffer(int(word).to_bytes(lanes, "little"), dtype=np.int8)
    return raw.astype(np.int64)


# =============================================================================
# Jobs
# =============================================================================

class Job:
    def __init__(self, number, params, draw, rd_error_cbs=(), wr_error_cbs=(), rd_error_span=None,
                 wr_error_span=None):
        self.number = number
        self.tag = job_tag(number)
        self.params = params
        self.fmt = params.sb_fmt
        self.shift = params.sb_shift
        self.stride = params.cb_stride
        # byte offsets in the CB that answer errors, the whole CB by default
        self.rd_error_span = rd_error_span or (0, self.stride)
        self.wr_error_span = wr_error_span or (0, self.stride)
        self.llrs = [np.array([draw.randint(-127, 127) for _ in range(params.e_of(cb))])
                     for cb in range(params.c)]
        self.rd_error_cbs = set(rd_error_cbs)
        self.wr_error_cbs = set(wr_error_cbs)
        self.as_new = None
        self.lost = None
        self.tokens = 0
        self.wb_failed = None
        self.flags = 0
        self.wb_count = 0
        self.expected = {}
        self.snapshot = {}
        self.before = {}
        self.skipped = set()
        self.skip_from = None
        self.read_ranges = []
        self.write_ranges = []
        self.pattern = None

    def word(self):
        return P.pack_job_param(P.job_param_fields(self.params), P_BUILD)

    def length(self, hw):
        return R.writeback_length(self.params, hw)

    def image(self, buffer):
        return R.softbuf_image(buffer, self.params, self.params.hw_new)

    def beats(self, cb):
        """Beats of one CB, symbols per beat from the pattern (the layer count by default).

        The pattern restarts at every CB, and the last beat takes what is left.
        """
        params = self.params
        qm = params.qm
        pattern = self.pattern or (params.layers,)
        symbols = params.e_of(cb) // qm
        llrs = self.llrs[cb]
        out = []
        j = 0
        while j < symbols:
            count = min(pattern[len(out) % len(pattern)], symbols - j)
            out.append({"cb_job": self.tag, "cb_cb": cb, "cb_symbols": count,
                        "cb_symbol_index": j,
                        "cb_llr": pack_lanes(llrs[j * qm:(j + count) * qm], qm * count),
                        "cb_first": int(j == 0), "cb_last": int(j + count == symbols),
                        "cb_skip": 0})
            j += count
        return out


def descriptor(draw, **values):
    base = dict(iter_max=4, rnti=0x1234, n_id=5, ctx=0, softbuf_addr=0x40_0000,
                out_addr=0, record_addr=0)
    base.update(values)
    return P.Descriptor(**base)


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut, salt, memory_stall=0.2, input_gap=0.1, decoder_stall=0.3,
                 latency=200, formats=False, seed_memory=False):
        self.dut = dut
        self.formats = formats
        self.seed_memory = seed_memory
        self.context_formats = {}
        self.seeded = set()
        self.draw = rng(salt)
        self.memory_stall = memory_stall
        self.input_gap = input_gap
        self.decoder_stall = decoder_stall
        self.latency = latency
        self.harq = HarqTable()
        self.jobs = {}
        self.order = []
        self.number = 0
        self.images = {}
        self.wb_reports = []
        self.flag_reports = []
        self.stalls = []
        self.first_waits = []
        self.errors = []
        self.longest_idle = 0
        self.slots = SlotTable(dut, write="param_we", index="param_slot", param="param_data")

    async def start(self, cycles=3_000_000):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.WARNING)
        self.slots.idle()
        for name in ("cb_valid", "cb_job", "cb_cb", "cb_symbols", "cb_symbol_index", "cb_llr",
                     "cb_first", "cb_last", "cb_skip", "harq_fill_ack", "harq_fill_as_new",
                     "harq_fill_lost", "dec_token_ready", "dec_col_req", "dec_col_buffer",
                     "dec_col_column", "dec_release_valid", "dec_release_buffer"):
            getattr(dut, name).value = 0
        self.memory = AxiMemory(dut, read_latency=self.latency, write_latency=self.latency)
        self.memory.backpressure(self.memory_stall, salt=self.draw.randint(0, 10_000))
        for name in ("m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_bid",
                     "m_axi_bresp"):
            getattr(dut, name).value = 0
        await reset(dut.clk, dut.rst_n)
        Watchdog(dut.clk, cycles).start()
        ResponseIds(dut).start()
        self.start_tasks()

    def start_tasks(self):
        self.tasks = [cocotb.start_soon(self._fill_responder()),
                      cocotb.start_soon(self._decoder()),
                      cocotb.start_soon(self._reports())]

    async def reset_block(self, feeder=None):
        """Reset the block, its memory and the stand-ins together, in mid-traffic."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for task in self.tasks + ([feeder] if feeder is not None else []):
            task.cancel()
        self.slots.reset()
        for name in ("cb_valid", "harq_fill_ack", "dec_token_ready", "dec_col_req",
                     "dec_release_valid"):
            getattr(dut, name).value = 0
        await FallingEdge(dut.clk)
        await ReadOnly()
        # The AXI channels are block ports and must be quiet in reset. The unit's own
        # handshakes face units that are reset too, so they are only logged.
        busy = [name for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid",
                                  "m_axi_rready", "m_axi_bready")
                if int(getattr(dut, name).value)]
        assert not busy, f"AXI channels active in reset: {busy}"
        internal = [name for name in ("cb_ready", "harq_fill_req", "harq_wb_valid", "flag_valid",
                                      "dec_token_valid")
                    if int(getattr(dut, name).value)]
        if internal:
            dut._log.warning("internal handshakes high in reset: %s", internal)
        await reset(dut.clk, dut.rst_n, cycles=3)
        self.memory.clear_errors()
        self.memory.reads.clear()
        self.memory.writes.clear()
        self.harq.reset()
        self.jobs.clear()
        self.order.clear()
        self.number = 0
        self.errors.clear()
        self.start_tasks()

    # Jobs and model
    def add(self, desc, stored=None, fmt=None, shift=None, **errors):
        """Set the job up in the model's HARQ table, in job order.

        With formats drawn, a context keeps the format and shift of its first job
        unless they are given, so its retransmissions read what was stored.
        """
        if fmt is None:
            fmt, drawn = self.context_formats.get(desc.ctx, (None, None))
            if fmt is None:
                fmt, drawn = (self.draw.randint(0, 2), self.draw.randint(0, 3)) if self.formats \
                    else (desc.sb_fmt, desc.sb_shift)
            shift = drawn if shift is None else shift
        elif shift is None:
            shift = self.draw.randint(0, 3)
        self.context_formats[desc.ctx] = (fmt, shift)
        desc.sb_fmt, desc.sb_shift = fmt, shift
        params = P.derive(desc, desc_index=self.number, p=P_BUILD)
        assert not params.param_err and params.fill_start >= 0, params.errors
        self.harq.setup(params, self.number)
        job = Job(self.number, params, self.draw, **errors)
        self.order.append(job)
        self.number += 1
        if self.seed_memory:
            self.seed(job)
        if stored is not None:
            self.store(job, stored)
        return job

    def cb_address(self, job, cb):
        return R.cb_address(job.params, cb)

    def seed(self, job):
        """Random bytes over every CB area not yet used, so stale bytes show."""
        for cb in range(job.params.c):
            address = self.cb_address(job, cb)
            if address not in self.seeded:
                self.seeded.add(address)
                self.memory.write(address, bytes(self.draw.getrandbits(8)
                                                 for _ in range(job.stride)))

    def store(self, job, amplitude):
        """Overwrite the context's stored CBs with random values in memory and model."""
        params = job.params
        valid = R.valid_mask(params)
        for cb in range(params.c):
            address = self.cb_address(job, cb)
            old = self.images.get(address)
            if old is None:
                continue
            hw = len(old) // (params.groups * P.line_bytes(job.fmt)) + 1
            values = np.array([[self.draw.randint(-amplitude, amplitude) for _ in range(params.zc)]
                               for _ in range(R.COLUMNS)]) * valid
            image = R.softbuf_image(values, params, hw)
            self.images[address] = image
            self.memory.write(address, image)

    def expected_buffer(self, job, cb):
        params = job.params
        stored = None
        hw_old = None
        if not job.as_new and cb not in job.rd_error_cbs:
            hw_old = params.hw_old
            image = self.images.get(self.cb_address(job, cb), b"")
            length = job.length(hw_old)
            image = (image + bytes(length))[:length]
            stored = R.softbuf_parse(image, params, hw_old)
        return R.combine(job.llrs[cb], params, cb, stored, hw_old)

    # HARQ table stand-in
    async def _fill_responder(self):
        dut = self.dut
        answered = set()
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.harq_fill_req.value):
                continue
            tag = int(dut.harq_fill_job.value)
            job = self.jobs.get(tag)
            if job is None or job.number in answered:
                continue
            earlier = [j for j in self.order if j.number < job.number
                       and j.params.desc.ctx == job.params.desc.ctx and j.wb_failed is None]
            if earlier:
                continue
            as_new, lost = self.harq.fill(job.params, job.number)
            job.as_new, job.lost = as_new, lost
            job.before = {cb: self.memory.read(self.cb_address(job, cb), job.stride)
                          for cb in range(job.params.c)}
            answered.add(job.number)
            for cb in job.rd_error_cbs:
                start = self.cb_address(job, cb)
                job.read_ranges.append((start + job.rd_error_span[0], start + job.rd_error_span[1]))
                self.memory.fail_reads(*job.read_ranges[-1])
            for cb in job.wr_error_cbs:
                start = self.cb_address(job, cb)
                job.write_ranges.append((start + job.wr_error_span[0], start + job.wr_error_span[1]))
                self.memory.fail_writes(*job.write_ranges[-1])
            await FallingEdge(dut.clk)
            dut.harq_fill_ack.value = 1
            dut.harq_fill_as_new.value = int(as_new)
            dut.harq_fill_lost.value = int(lost)
            await FallingEdge(dut.clk)
            dut.harq_fill_ack.value = 0
            dut.harq_fill_as_new.value = 0
            dut.harq_fill_lost.value = 0

    # Decoder stand-in
    async def _decoder(self):
        dut = self.dut
        lanes = P_BUILD
        while True:
            await FallingEdge(dut.clk)
            ready = self.draw.random() >= self.decoder_stall
            dut.dec_token_ready.value = int(ready)
            await ReadOnly()
            if not (ready and int(dut.dec_token_valid.value)):
                continue
            tag = int(dut.dec_token_job.value)
            cb = int(dut.dec_token_cb.value)
            buffer = int(dut.dec_token_buffer.value)
            skip = int(dut.dec_token_skip.value)
            last_cb = int(dut.dec_token_last_cb.value)
            await FallingEdge(dut.clk)
            dut.dec_token_ready.value = 0
            job = self.jobs.get(tag)
            if job is None:
                self.errors.append(f"token for unknown job tag {tag}")
                continue
            if cb != job.tokens:
                self.errors.append(f"job {job.number}: token of CB {cb}, expected CB {job.tokens}")
            if last_cb != int(cb == job.params.c - 1):
                self.errors.append(f"job {job.number} CB {cb}: last_cb {last_cb}")
            job.tokens += 1
            if skip:
                job.skipped.add(cb)
            else:
                await self._read_columns(job, cb, buffer, lanes)
            await FallingEdge(dut.clk)
            dut.dec_release_valid.value = 1
            dut.dec_release_buffer.value = buffer
            await FallingEdge(dut.clk)
            dut.dec_release_valid.value = 0

    async def _read_columns(self, job, cb, buffer, lanes):
        dut = self.dut
        expected = self.expected_buffer(job, cb)
        job.expected[cb] = expected
        address = self.cb_address(job, cb)
        self.images[address] = job.image(expected)
        columns = deque(range(2, 68))
        waiting = deque()
        seen = {}
        while columns or waiting:
            request = bool(columns) and self.draw.random() >= 0.2
            if request:
                column = columns.popleft()
                dut.dec_col_req.value = 1
                dut.dec_col_buffer.value = buffer
                dut.dec_col_column.value = column
                waiting.append(column)
            else:
                dut.dec_col_req.value = 0
            await ReadOnly()
            if int(dut.dec_col_rsp_valid.value):
                if not waiting:
                    self.errors.append("column response without request")
                else:
                    column = waiting.popleft()
                    seen[column] = unpack_lanes(int(dut.dec_col_rsp_llr.value), lanes)
            await FallingEdge(dut.clk)
        dut.dec_col_req.value = 0
        zc = job.params.zc
        for column in range(2, 68):
            got = seen[column]
            want = np.zeros(lanes, dtype=np.int64)
            want[:zc] = expected[column - 2]
            if not np.array_equal(got, want):
                bad = np.flatnonzero(got != want)
                self.errors.append(
                    f"job {job.number} CB {cb} column {column}: {len(bad)} lanes differ, lane "
                    f"{bad[0]} expected {want[bad[0]]} seen {got[bad[0]]}")
                break

    # Write-back ends and flags
    async def _reports(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.harq_wb_valid.value):
                job = self.jobs.get(int(dut.harq_wb_job.value))
                failed = int(dut.harq_wb_failed.value)
                self.wb_reports.append((int(dut.harq_wb_job.value), failed))
                if job is not None:
                    job.wb_count += 1
                    job.wb_failed = failed
                    job.snapshot = {cb: self.memory.read(self.cb_address(job, cb), job.stride)
                                    for cb in range(job.params.c)}
                    self.harq.writeback_done(job.params, job.number, complete=not failed)
                    for kind, ranges in (("read", job.read_ranges), ("write", job.write_ranges)):
                        entries = getattr(self.memory.errors, kind)
                        for item in ranges:
                            index = [tuple(entry[:2]) for entry in entries].index(item)
                            del entries[index]
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and \
                    int(dut.m_axi_arid.value) != 1:
                self.errors.append(f"read burst with ID {int(dut.m_axi_arid.value)}")
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value) and \
                    int(dut.m_axi_awid.value) != 2:
                self.errors.append(f"write burst with ID {int(dut.m_axi_awid.value)}")
            if int(dut.flag_valid.value):
                job = self.jobs.get(int(dut.flag_job.value))
                if job is not None:
                    job.flags |= int(dut.flag_flags.value)

    # Input
    async def feed(self, jobs, packet=False):
        """Send the jobs' beats CB by CB, or as one packet with no gap between CBs and jobs.

        A packet loads every job's slot before its first beat, so nothing outside the unit
        holds a beat back.
        """
        dut = self.dut
        if packet:
            beats = []
            for job in jobs:
                while self.slots.busy(job.number):
                    await FallingEdge(dut.clk)
                self.jobs[job.tag] = job
                await self.slots.load(job.number, job.word())
                for cb in range(job.params.c):
                    beats.extend(job.beats(cb))
            await self.send(beats)
            return
        for job in jobs:
            while self.slots.busy(job.number):
                await FallingEdge(dut.clk)
            # tags repeat every 16 jobs, so a job is looked up by tag only while in its slot
            self.jobs[job.tag] = job
            await self.slots.load(job.number, job.word())
            for cb in range(job.params.c):
                beats = job.beats(cb)
                if job.skip_from is not None and cb >= job.skip_from:
                    for beat in beats:
                        beat["cb_skip"] = 1
                if job.skip_from is not None and cb == job.skip_from - 1:
                    self.slots.mark_abort(job.number)
                await self.send(beats)

    async def send(self, beats):
        dut = self.dut
        stalled = []
        for index, beat in enumerate(beats):
            await FallingEdge(dut.clk)
            while self.draw.random() < self.input_gap:
                dut.cb_valid.value = 0
                await FallingEdge(dut.clk)
            for name, value in beat.items():
                getattr(dut, name).value = value
            dut.cb_valid.value = 1
            await ReadOnly()
            waited = 0
            while not int(dut.cb_ready.value):
                if index > 0:
                    stalled.append(index)
                waited += 1
                await FallingEdge(dut.clk)
                await ReadOnly()
            if index == 0:
                self.first_waits.append(waited)
        await FallingEdge(dut.clk)
        dut.cb_valid.value = 0
        self.stalls.append((len(beats), stalled))

    async def _progress(self):
        """Fail when no port moves for IDLE_LIMIT cycles while jobs are open."""
        dut = self.dut
        idle = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            moved = any(int(getattr(dut, a).value) and int(getattr(dut, b).value)
                        for a, b in PROGRESS_HANDSHAKES) or int(dut.dec_col_rsp_valid.value)
            idle = 0 if moved else idle + 1
            self.longest_idle = max(self.longest_idle, idle)
            assert idle < IDLE_LIMIT, f"no handshake on any port for {IDLE_LIMIT} cycles"

    async def run(self, jobs, limit=2_000_000, packet=False):
        feeder = cocotb.start_soon(self.feed(jobs, packet))
        progress = cocotb.start_soon(self._progress())
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            for job in jobs:
                if job.wb_failed is not None and job.tokens == job.params.c and \
                        self.slots.busy(job.number):
                    self.slots.free(job.number)
            if all(j.wb_failed is not None and j.tokens == j.params.c for j in jobs):
                break
        await feeder
        progress.cancel()
        self.dut._log.info("longest time without a handshake: %d cycles", self.longest_idle)
        await ClockCycles(self.dut.clk, 10)
        self.check(jobs)

    def check_addresses(self, jobs, errors):
        """Every burst stays inside a CB range that its job may touch."""
        reads, writes = [], []
        for job in jobs:
            params = job.params
            for cb in range(params.c):
                start = self.cb_address(job, cb)
                writes.append((start, start + 32 * R.writeback_beats(params, params.hw_new)))
                if not job.as_new:
                    reads.append((start, start + 32 * R.writeback_beats(params, params.hw_old)))
        for kind, bursts, allowed in (("read", self.memory.reads, reads),
                                      ("write", [w[:2] for w in self.memory.writes], writes)):
            for address, beats in bursts:
                if not any(lo <= address and address + 32 * beats <= hi for lo, hi in allowed):
                    errors.append(f"{kind} burst at {address:#x} of {beats} beats outside its CBs")
                    break
        self.memory.reads.clear()
        self.memory.writes.clear()

    def check(self, jobs):
        errors = list(self.errors)
        self.check_addresses(jobs, errors)
        for job in jobs:
            params = job.params
            if job.wb_count != 1:
                errors.append(f"job {job.number}: {job.wb_count} write-back reports")
            want_failed = int(bool(job.wr_error_cbs) or job.skip_from is not None)
            if job.wb_failed != want_failed:
                errors.append(f"job {job.number}: write-back failed flag {job.wb_failed}")
            rd = bool(job.flags & FLAG_HARQ_RD)
            if rd != bool(job.rd_error_cbs and not job.as_new):
                errors.append(f"job {job.number}: HARQ_RD_ERR is {rd}")
            if bool(job.flags & FLAG_HARQ_WR) != bool(job.wr_error_cbs):
                errors.append(f"job {job.number}: HARQ_WR_ERR is {bool(job.flags & FLAG_HARQ_WR)}")
            if job.skip_from is not None and not job.skipped:
                errors.append(f"job {job.number}: aborted, but no CB token was skipped")
            for cb in range(params.c):
                got = job.snapshot.get(cb, b"")
                before = job.before.get(cb, b"")
                # bytes past the CB's last line keep what memory held
                length = job.length(params.hw_new)
                want = job.image(job.expected[cb]) + before[length:] if cb in job.expected else None
                failed = cb in job.wr_error_cbs
                if cb in job.skipped or (failed and job.wr_error_span[0] == 0):
                    if got != before:
                        errors.append(f"job {job.number} CB {cb}: skipped or failed CB was written")
                elif want is None:
                    errors.append(f"job {job.number} CB {cb}: never drained")
                elif failed or job.skip_from is not None:
                    # bursts ahead of a failing one are written, the failing one is not,
                    # and each later one is old or new
                    failing = job.wr_error_span[0] // 512 if failed else None
                    for start in range(0, len(want), 512):
                        chunk = got[start:start + 512]
                        new, old = want[start:start + 512], before[start:start + 512]
                        if failing is None or start > failing * 512:
                            allowed, name = (new, old), "neither old nor new"
                        elif start < failing * 512:
                            allowed, name = (new,), "not written"
                        else:
                            allowed, name = (old,), "written though it failed"
                        if chunk not in allowed:
                            errors.append(f"job {job.number} CB {cb}: burst at {start} is {name}")
                            break
                elif got != want:
                    diff = next(n for n in range(len(want)) if got[n] != want[n])
                    count = sum(a != b for a, b in zip(got, want))
                    where = f"line {diff // P.line_bytes(job.fmt)}" if diff < length \
                        else f"{diff - length} bytes past the last line"
                    errors.append(f"job {job.number} CB {cb} (format {job.fmt}, shift {job.shift}): "
                                  f"{count} soft-buffer bytes differ, first at byte {diff} ({where}), "
                                  f"expected {want[diff]:#04x}, seen {got[diff]:#04x}")
        self.errors.clear()
        assert not errors, "\n".join(errors[:12])


# =============================================================================
# Random jobs
# =============================================================================

def random_job_descriptor(draw, ctx, zc=None, bg2=None, limited=None, repetition=False):
    sizes = [z for z in P.LIFTING_SIZES if z <= P_BUILD]
    for _ in range(500):
        bg = draw.getrandbits(1) if bg2 is None else bg2
        size = draw.choice(sizes) if zc is None else zc
        k = (10 if bg else 22) * size
        tbs = 8 * draw.randint(1, max(1, (k - 24) // 8))
        desc = descriptor(draw, tbs=tbs, bg2=bg, zc=size, mod=draw.randint(1, 4),
                          two_layers=draw.getrandbits(1), rv=draw.randint(0, 3), ctx=ctx,
                          softbuf_addr=0x100_0000 * (ctx + 1), n_re=1, ndi=draw.getrandbits(1))
        job = P.derive(desc, p=P_BUILD)
        if job.param_err or job.fill_start < 0:
            continue
        if limited if limited is not None else draw.random() < 0.4:
            low = -(-(2 * job.c * (job.k - 2 * size)) // 3)
            desc.tbs_lbrm = draw.randint(low, low + tbs)
        job = P.derive(desc, p=P_BUILD)
        per_re = desc.layers * desc.qm
        if repetition:
            n_re = draw.randint(job.ncb_free // per_re + 1, 3 * job.ncb_free // per_re + 1)
        else:
            n_re = draw.randint(1, max(1, 2 * job.ncb_free // per_re))
        desc.n_re = min(n_re, 8000)
        if not P.derive(desc, p=P_BUILD).param_err:
            return desc
    raise AssertionError("no descriptor found")


def bpsk_job_descriptor(draw, ctx, limited=None, repetition=False):
    """pi/2-BPSK on one transform-precoded layer, N_RE whole symbols of a few PRBs."""
    for _ in range(500):
        desc = random_job_descriptor(draw, ctx, limited=limited)
        desc.mod, desc.tp_en, desc.layers_minus_1 = 0, 1, 0
        desc.tp_mrb = draw.choice((1, 2, 3, 4, 5, 6, 8))
        m_sc = 12 * desc.tp_mrb
        job = P.derive(desc, p=P_BUILD)
        if repetition:
            llrs = draw.randint(job.ncb_free + 1, 3 * job.ncb_free + 1)
        else:
            llrs = draw.randint(1, max(1, 2 * job.ncb_free))
        desc.n_re = m_sc * max(-(-job.c // m_sc), -(-min(llrs, 8000) // m_sc))
        if not P.derive(desc, p=P_BUILD).param_err:
            return desc
    raise AssertionError("no descriptor found")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def new_data_random_geometry(dut):
    """First transmissions: random E, k0, Ncb, F, Qm and lifting sizes."""
    bench = Bench(dut, 1)
    await bench.start()
    draw = bench.draw
    descs = []
    for zc in (3, 4, 5, 6, 8):   # smallest lifting sizes with fillers on graph 2
        descs.append(random_job_descriptor(draw, ctx=len(descs), zc=zc, bg2=1))
    for _ in range(8):
        descs.append(random_job_descriptor(draw, ctx=len(descs)))
    jobs = [bench.add(d) for d in descs]
    for job in jobs:
        dut._log.info("job %d: %s", job.number, job.params.desc)
    await bench.run(jobs)


@cocotb.test()
async def limited_buffer_and_repetition(dut):
    """Limited buffers with k0 wrapping, and E beyond the buffer."""
    bench = Bench(dut, 2)
    await bench.start()
    draw = bench.draw
    jobs = []
    wrapped = 0
    for index in range(10):
        desc = random_job_descriptor(draw, ctx=index, limited=True, repetition=index % 2 == 1)
        desc.rv = draw.choice((2, 3))
        job = bench.add(desc)
        params = job.params
        if params.q0 + params.e1 > params.ncb_free:
            wrapped += 1
        jobs.append(job)
    assert wrapped >= 5
    await bench.run(jobs)


@cocotb.test()
async def retransmissions_with_stored_buffers(dut):
    """RV 0, 2, 3, 1 on one context with stored soft buffers, a new Qm and saturation."""
    bench = Bench(dut, 3)
    await bench.start()
    draw = bench.draw
    first = random_job_descriptor(draw, ctx=7, limited=False)
    first.rv = 0
    await bench.run([bench.add(first)])
    for rv, amplitude in ((2, 40), (3, 127), (1, 5)):
        desc = P.Descriptor(**{**first.__dict__, "rv": rv, "mod": draw.randint(1, 4)})
        per_re = desc.layers * desc.qm
        desc.n_re = max(P.derive(first).c, first.n_re * first.layers * first.qm // per_re)
        job = bench.add(desc, stored=amplitude)
        assert job.params.harq_retx
        await bench.run([job])
        assert not job.as_new


@cocotb.test()
async def back_to_back_on_one_context(dut):
    """Jobs on one context back to back: the second fill waits for the first write-back."""
    bench = Bench(dut, 4, memory_stall=0.4)
    await bench.start()
    draw = bench.draw
    for segmented in (False, True):
        if segmented:
            desc = descriptor(draw, tbs=4096, bg2=1, zc=224, mod=2, n_re=900, ctx=9,
                              softbuf_addr=0x900_0000)
        else:
            desc = descriptor(draw, tbs=1000, bg2=1, zc=104, mod=1, n_re=700, ctx=8,
                              softbuf_addr=0x800_0000)
        jobs = [bench.add(desc)]
        for rv in (2, 3, 1):
            jobs.append(bench.add(P.Descriptor(**{**desc.__dict__, "rv": rv})))
        await bench.run(jobs)
        assert all(not j.as_new for j in jobs[1:])


@cocotb.test()
async def stale_context_after_ndi_toggle(dut):
    """New data on a context with a higher stored high-water reads nothing above hw_old."""
    bench = Bench(dut, 5)
    await bench.start()
    draw = bench.draw
    wide = descriptor(draw, tbs=1000, bg2=1, zc=104, mod=1, n_re=2500, ctx=3, rv=0)
    await bench.run([bench.add(wide)])
    narrow = P.Descriptor(**{**wide.__dict__, "ndi": 1, "n_re": 200})
    first = bench.add(narrow)
    second = bench.add(P.Descriptor(**{**narrow.__dict__, "rv": 2}))
    third = bench.add(P.Descriptor(**{**narrow.__dict__, "rv": 3}))
    assert first.params.hw_new < bench.order[0].params.hw_new
    await bench.run([first, second, third])


@cocotb.test()
async def prefetch_and_write_back_errors(dut):
    """A prefetch error combines that CB as new; a write-back error makes the context unreadable."""
    bench = Bench(dut, 6)
    await bench.start()
    draw = bench.draw
    desc = descriptor(draw, tbs=4096, bg2=1, zc=224, mod=2, n_re=900, ctx=12,
                      softbuf_addr=0xC00_0000)
    await bench.run([bench.add(desc)])
    retx = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), rd_error_cbs={1})
    await bench.run([retx])
    failing = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}), wr_error_cbs={0})
    after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 1}))
    await bench.run([failing, after])
    assert after.as_new and after.lost


def full_rate_descriptor(draw, e, tbs, number):
    c = P.derive(descriptor(draw, tbs=tbs, zc=384, n_re=1, mod=4)).c
    return descriptor(draw, tbs=tbs, bg2=0, zc=384, mod=4, two_layers=1, n_re=c * e // 16,
                      ctx=20 + number, softbuf_addr=0x1000_0000 * (number + 1))


def packet_stalls(jobs, beats, stalled):
    """Stall cycles of a packet as (job, CB, beat in the CB) for the log."""
    places = [(job.number, cb, index) for job in jobs for cb in range(job.params.c)
              for index in range(len(job.beats(cb)))]
    assert len(places) == beats
    return [places[index] for index in stalled]


async def full_rate_packets(bench, cases, pattern=None):
    """Run each case as one packet and return (E and C per job, beats, start, stalls).

    The start counts the cycles the first STARTUP_BEATS beats of the packet wait, for
    the first buffer's fill and the row starts. Every other stall is listed.
    """
    results = []
    number = 0
    for case in cases:
        jobs = []
        for e, tbs in case:
            job = bench.add(full_rate_descriptor(bench.draw, e, tbs, number))
            job.pattern = pattern
            assert job.params.e0 == job.params.e1 == e
            jobs.append(job)
            number += 1
        bench.stalls.clear()
        bench.first_waits.clear()
        await bench.run(jobs, packet=True)
        (beats, stalled), = bench.stalls
        start = bench.first_waits[0] + sum(1 for index in stalled if index < STARTUP_BEATS)
        late = [index for index in stalled if index >= STARTUP_BEATS]
        results.append(([(j.params.e0, j.params.c) for j in jobs], beats, start,
                         packet_stalls(jobs, beats, late)))
    return results


@cocotb.test()
async def input_stalls_at_largest_lifting_size(dut):
    """At Zc = 384 one beat per cycle is taken over a packet of CBs and of two jobs.

    Only the first STARTUP_BEATS beats of a packet may wait. Every later cycle of the
    packet, the CB boundaries and the boundary between the jobs included, must take a
    beat.
    """
    if P_BUILD < 384:
        raise AssertionError("this case needs a build with P = 384")
    bench = Bench(dut, 7, memory_stall=0.0, input_gap=0.0, decoder_stall=0.0, latency=20)
    await bench.start()
    # (E, TBS) per job: one CB, two CBs at 16000, and two jobs back to back
    cases = (((9216, 8240),), ((24576, 8240),), ((9216, 16000),),
             ((9216, 16000), (9216, 16000)), ((24576, 8240), (9216, 16000)))
    results = await full_rate_packets(bench, cases)
    dut._log.info("(E, C) per job, beats, start cycles, later stalls as (job, CB, beat): %s",
                  results)
    assert all(not stalls for *_, stalls in results), f"input stalls in a packet: {results}"
    limit = startup_limit(8)
    assert all(start <= limit for _, _, start, _ in results), \
        f"a packet's first beats waited more than {limit} cycles: {results}"


@cocotb.test()
async def alternating_two_and_one_symbols(dut):
    """Beats of two and one symbols in turn, as three layers give, whatever the slot's layer count."""
    bench = Bench(dut, 11)
    await bench.start()
    draw = bench.draw
    descs = []
    for zc in (3, 5, 8):
        descs.append(random_job_descriptor(draw, ctx=len(descs), zc=zc, bg2=1))
    for index in range(7):
        descs.append(random_job_descriptor(draw, ctx=len(descs), limited=index % 2 == 0,
                                           repetition=index % 3 == 2))
    jobs = [bench.add(d) for d in descs]
    for job in jobs:
        job.pattern = (2, 1)
        dut._log.info("job %d: %s", job.number, job.params.desc)
    assert any(job.params.layers == 1 for job in jobs) and any(job.params.layers == 2 for job in jobs)
    await bench.run(jobs)
    retx = bench.add(P.Descriptor(**{**descs[-1].__dict__, "rv": 2}), stored=60)
    retx.pattern = (2, 1)
    await bench.run([retx])
    assert not retx.as_new


@cocotb.test()
async def one_symbol_per_beat(dut):
    """One symbol in every beat, also for jobs whose slot gives two layers."""
    bench = Bench(dut, 12)
    await bench.start()
    draw = bench.draw
    descs = []
    for index in range(8):
        desc = random_job_descriptor(draw, ctx=index, limited=index % 2 == 1,
                                     repetition=index % 4 == 3)
        descs.append(desc)
    jobs = [bench.add(d) for d in descs]
    for job in jobs:
        job.pattern = (1,)
        dut._log.info("job %d: %s", job.number, job.params.desc)
    assert any(job.params.layers == 2 for job in jobs)
    await bench.run(jobs)


@cocotb.test()
async def alternating_symbols_at_full_rate(dut):
    """At Zc = 384 beats of two and one symbols in turn are taken one per cycle over a packet."""
    if P_BUILD < 384:
        raise AssertionError("this case needs a build with P = 384")
    bench = Bench(dut, 13, memory_stall=0.0, input_gap=0.0, decoder_stall=0.0, latency=20)
    await bench.start()
    # E = 9216 with Qm = 8 is 1152 symbols, 384 REs of three layers in 768 beats
    cases = (((9216, 8240),), ((9216, 16000),), ((9216, 16000), (9216, 8240)))
    results = await full_rate_packets(bench, cases, pattern=(2, 1))
    dut._log.info("(E, C) per job, beats, start cycles, later stalls as (job, CB, beat): %s",
                  results)
    assert all(beats == 768 * sum(c for _, c in jobs) for jobs, beats, *_ in results), results
    assert all(not stalls for *_, stalls in results), f"input stalls in a packet: {results}"


def four_block_descriptor(draw, ctx, **change):
    # graph 2 at Zc = 320: B = 12024 gives C = 4 and K' = 3030
    values = dict(tbs=12000, bg2=1, zc=320, mod=2, n_re=2400, ctx=ctx,
                  softbuf_addr=0x100_0000 * (ctx + 1))
    values.update(change)
    return descriptor(draw, **values)


@cocotb.test()
async def abort_mid_job(dut):
    """An abort from the second CB on: stream stays aligned, context becomes unreadable."""
    bench = Bench(dut, 8)
    await bench.start()
    draw = bench.draw
    desc = four_block_descriptor(draw, ctx=30)
    await bench.run([bench.add(desc)])
    aborted = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}))
    assert aborted.params.c == 4
    aborted.skip_from = 2
    later = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
    other = bench.add(four_block_descriptor(draw, ctx=31, mod=4))
    await bench.run([aborted, later, other])
    assert {2, 3} <= aborted.skipped
    assert later.as_new and later.lost


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-job with the memory reset too; jobs after it are exact and new."""
    bench = Bench(dut, 9)
    await bench.start()
    draw = bench.draw
    desc = four_block_descriptor(draw, ctx=40)
    await bench.run([bench.add(desc)])
    job = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 1}))
    feeder = cocotb.start_soon(bench.feed([job]))
    await ClockCycles(dut.clk, 1500)
    await bench.reset_block(feeder)
    first = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}))
    second = bench.add(four_block_descriptor(draw, ctx=41))
    await bench.run([first, second])
    assert first.as_new and not first.lost


@cocotb.test()
async def every_lifting_size(dut):
    """One first transmission at every lifting size up to P, both graphs in turn."""
    bench = Bench(dut, 10, memory_stall=0.1, input_gap=0.05, decoder_stall=0.1, latency=60)
    await bench.start()
    draw = bench.draw
    sizes = [z for z in P.LIFTING_SIZES if z <= P_BUILD]
    jobs = []
    for index, zc in enumerate(sizes):
        bg2 = index % 2 if zc > 2 else 0
        desc = random_job_descriptor(draw, ctx=index % 60, zc=zc, bg2=bg2)
        desc.n_re = min(desc.n_re, 1200)
        jobs.append(bench.add(desc))
    for start in range(0, len(jobs), 6):
        await bench.run(jobs[start:start + 6])


# =============================================================================
# Stored formats
# =============================================================================

def descriptor_with_tail(draw, ctx, fmt, partial, **fixed):
    """A random descriptor whose first write-back ends inside a beat, or on a beat edge."""
    for _ in range(400):
        desc = random_job_descriptor(draw, ctx=ctx, **fixed)
        desc.rv, desc.sb_fmt = 0, fmt
        params = P.derive(desc, p=P_BUILD)
        if bool(R.writeback_length(params, params.hw_new) % 32) == partial:
            return desc
    raise AssertionError(f"no descriptor with a {'partial' if partial else 'whole'} last beat")


@cocotb.test()
async def stored_formats_and_retransmissions(dut):
    """Random jobs in every format and shift, then two retransmissions on each context."""
    bench = Bench(dut, 21, formats=True, seed_memory=True)
    await bench.start()
    draw = bench.draw
    descs, jobs = [], []
    # every format with every shift
    for index in range(12):
        fmt, shift = index % 3, index // 3
        desc = descriptor_with_tail(draw, index, fmt, partial=fmt != 0 and index % 2 == 0)
        descs.append(desc)
        jobs.append(bench.add(desc, fmt=fmt, shift=shift))
        dut._log.info("job %d: format %d shift %d, %s", jobs[-1].number, fmt, shift, desc)
    await bench.run(jobs)
    for rv, amplitude in ((2, None), (3, 127)):
        retx = [bench.add(P.Descriptor(**{**desc.__dict__, "rv": rv}), stored=amplitude)
                for desc in descs]
        await bench.run(retx)
        assert all(job.params.harq_retx and not job.as_new for job in retx)


@cocotb.test()
async def stale_bytes_past_the_last_line(dut):
    """A partial last beat keeps the bytes past it, and the prefetch drops them again."""
    bench = Bench(dut, 22, formats=True, seed_memory=True)
    await bench.start()
    draw = bench.draw
    descs, jobs = [], []
    for index, fmt in enumerate((1, 2, 1, 2)):
        desc = descriptor_with_tail(draw, 40 + index, fmt, partial=True)
        descs.append(desc)
        jobs.append(bench.add(desc, fmt=fmt, shift=draw.randint(0, 3)))
    await bench.run(jobs)
    # seed bytes past the stored lines with values a reader would notice
    for job in jobs:
        for cb in range(job.params.c):
            address = bench.cb_address(job, cb)
            length = job.length(job.params.hw_new)
            bench.memory.write(address + length, b"\x7f" * (job.stride - length))
    retx = [bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2})) for desc in descs]
    for job in retx:
        assert job.params.hw_old == jobs[retx.index(job)].params.hw_new
    await bench.run(retx)
    assert all(not job.as_new for job in retx)


def long_cb_descriptor(draw, ctx):
    # graph 2 at Zc = 224: C = 2 and a high-water column well above 10, so a
    # 6-bit CB spans three bursts or more
    return descriptor(draw, tbs=4096, bg2=1, zc=224, mod=2, n_re=900, ctx=ctx,
                      softbuf_addr=0x100_0000 * (ctx + 1))


@cocotb.test()
async def write_back_error_across_a_line(dut):
    """A 6-bit write-back fails on the burst that holds the end of line 21."""
    bench = Bench(dut, 23, formats=True, seed_memory=True)
    await bench.start()
    draw = bench.draw
    desc = long_cb_descriptor(draw, 50)
    first = bench.add(desc, fmt=1, shift=1)
    assert first.length(first.params.hw_new) > 2 * 512
    await bench.run([first])
    # line 21 takes bytes 504 to 527, so the first burst ends inside it
    failing = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), wr_error_cbs={0},
                        wr_error_span=(512, 1024))
    after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
    await bench.run([failing, after])
    assert not failing.as_new
    assert after.as_new and after.lost
    assert failing.snapshot[0][512:528] == failing.before[0][512:528]


@cocotb.test()
async def prefetch_error_inside_a_cb(dut):
    """One failing beat in the middle of a CB makes that CB new data, in each compressed format."""
    bench = Bench(dut, 24, formats=True, seed_memory=True)
    await bench.start()
    draw = bench.draw
    for index, fmt in enumerate((1, 2)):
        desc = long_cb_descriptor(draw, 52 + index)
        first = bench.add(desc, fmt=fmt, shift=2)
        await bench.run([first])
        beats = R.writeback_beats(first.params, first.params.hw_new)
        middle = 32 * (beats // 2 + 1)
        retx = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), rd_error_cbs={1},
                         rd_error_span=(middle, middle + 32))
        later = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
        await bench.run([retx, later])
        assert not retx.as_new and retx.flags & FLAG_HARQ_RD
        assert not later.as_new



@cocotb.test()
async def pi2_bpsk_one_row(dut):
    """Qm = 1: one LLR per symbol on one interleaver row, with odd E, limited
    buffers, repetition and several CBs."""
    bench = Bench(dut, 16)
    await bench.start()
    draw = bench.draw
    descs = [bpsk_job_descriptor(draw, ctx=40 + index, limited=index % 2 == 1,
                                 repetition=index % 3 == 2) for index in range(9)]
    for zc in (3, 5):   # fillers on graph 2
        desc = random_job_descriptor(draw, ctx=50 + zc, zc=zc, bg2=1)
        desc.mod, desc.tp_en, desc.layers_minus_1, desc.tp_mrb = 0, 1, 0, 1
        desc.n_re = 12 * draw.randint(1, 6)
        descs.append(desc)
    # four CBs of 303 and of 243 LLRs
    descs.append(four_block_descriptor(draw, ctx=58, mod=0, tp_en=1, tp_mrb=1, n_re=1212))
    descs.append(four_block_descriptor(draw, ctx=59, mod=0, tp_en=1, tp_mrb=3, n_re=972))
    jobs = [bench.add(d) for d in descs]
    for job in jobs:
        assert job.params.qm == 1
        dut._log.info("job %d: %s", job.number, job.params.desc)
    assert any(job.params.e0 % 2 or job.params.e1 % 2 for job in jobs)
    assert any(job.params.c > 1 for job in jobs)
    await bench.run(jobs)


@cocotb.test()
async def modulation_changes_to_and_from_pi2_bpsk(dut):
    """One context through RV 0, 2, 3, 1 in pi/2-BPSK and other orders: each
    retransmission combines the stored buffer with its own Qm."""
    bench = Bench(dut, 17)
    await bench.start()
    draw = bench.draw
    first = bpsk_job_descriptor(draw, ctx=60, limited=False)
    first.rv = 0
    await bench.run([bench.add(first)])
    llrs = P.derive(first, p=P_BUILD).e1 * P.derive(first, p=P_BUILD).c
    for rv, mod, amplitude in ((2, 2, 40), (3, 0, 127), (1, 4, 5)):
        desc = P.Descriptor(**{**first.__dict__, "rv": rv, "mod": mod})
        if mod:
            desc.tp_en = draw.getrandbits(1)
            desc.n_re = max(P.derive(first).c, llrs // desc.qm)
            if desc.tp_en:
                desc.n_re = 12 * desc.tp_mrb * -(-desc.n_re // (12 * desc.tp_mrb))
        job = bench.add(desc, stored=amplitude)
        assert job.params.harq_retx
        await bench.run([job])
        assert not job.as_new
