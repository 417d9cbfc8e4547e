# =============================================================================
# test_ldpc.py : LDPC decoder against the bit-exact model
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from alm_model import basegraph, crc, ldpc, vectors
from alm_model.basegraph import LIFTING_SIZES, SYSTEMATIC_COLUMNS
from alm_model.params import (Descriptor, derive, job_param_fields, pack_job_param, package_constants,
                              rows_for)
from tb.clock_reset import reset, start_clock
from tb.seeds import param, rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 50_000

SLOTS = 8
TAGS = 16
BUFFERS = 3
CRC_DELAY = 3
BUFFER_COLUMNS = 66
SIGN_RULE_SEED = 22
INPUTS = ("slot_load_valid", "slot_load_index", "slot_load_lap", "slot_load_param",
          "slot_free_valid", "slot_free_index", "slot_abort", "token_valid", "token_job",
          "token_cb", "token_buffer", "token_skip", "token_last_cb", "col_rsp_valid",
          "col_rsp_llr", "ro_col_ready", "ro_crc_valid", "ro_crc_pass", "ro_done_ready")


# =============================================================================
# CB cases
# =============================================================================


@dataclass
class Cb:
    job: object
    index: int
    buffer: np.ndarray            # [column - 2][lane], what the CB buffer holds
    skip: bool = False
    expected: object = None       # ldpc.DecodeResult
    seen: dict = field(default_factory=dict)


@dataclass
class Job:
    tag: int
    params: object
    cbs: list = field(default_factory=list)
    abort_before: int = None      # first CB offered with the slot's abort mark set


def job_params(bg2, zc, tbs, iter_max, et_en, ms_offset, hw_new=None, p=64):
    desc = Descriptor(tbs=tbs, n_re=4 * zc * 10, bg2=bg2, mod=1, zc=zc, iter_max=iter_max,
                      et_en=et_en, new_ctx=1)
    params = derive(desc, ms_offset=ms_offset, p=p)
    assert not params.param_err, params.errors
    if hw_new is not None:
        params.hw_col = params.hw_new = hw_new
        params.rows = rows_for(bg2, hw_new)
    return params


def tbs_for(bg2, zc, draw, largest=False):
    k = (10 if bg2 else 22) * zc
    top = min(k - 16, 3824) // 8 * 8
    # K' must reach 2 Zc, or the job is rejected for fillers in the punctured columns
    low = max(1, -(-(2 * zc - 16) // 8))
    if top < 8 or low > top // 8:
        return None
    return top if largest else int(draw.integers(low, top // 8 + 1)) * 8


def expected_decode(cb):
    params = cb.job.params
    bg = 2 if params.bg2 else 1
    llr = np.zeros((basegraph.GRAPH_COLUMNS[bg], params.zc), dtype=np.int64)
    llr[2:] = cb.buffer[:basegraph.GRAPH_COLUMNS[bg] - 2]
    kind = "24B" if params.c > 1 else crc.tb_crc_kind(params.desc.tbs)
    return ldpc.decode(llr, bg, params.zc, params.k_prime, params.rows, params.desc.iter_max,
                       et_en=bool(params.desc.et_en), ms_offset=params.ms_offset,
                       crc_kind=kind, hw_new=params.hw_new, keep_hard=True)


def random_buffer(params, draw, amplitude=127, above=False):
    zc = params.zc
    buffer = np.zeros((BUFFER_COLUMNS, zc), dtype=np.int64)
    last = params.hw_new - 2 if not above else BUFFER_COLUMNS - 1
    buffer[:last + 1] = draw.integers(-amplitude, amplitude + 1, (last + 1, zc))
    return buffer


def codeword_buffer(params, draw, snr_llr=None, amplitude=40, good_crc=True):
    """CB buffer of a valid codeword, optionally with Gaussian noise on the LLRs."""
    bg = 2 if params.bg2 else 1
    zc, k_prime = params.zc, params.k_prime
    kind = "24B" if params.c > 1 else crc.tb_crc_kind(params.desc.tbs)
    width = 24 if kind != "16" else 16
    data = draw.integers(0, 2, k_prime - width)
    bits = crc.attach(data, kind)
    if not good_crc:
        bits[draw.integers(0, k_prime)] ^= 1
    k = SYSTEMATIC_COLUMNS[bg] * zc
    block = np.concatenate([bits, -np.ones(k - k_prime, dtype=np.int64)])
    full = vectors._encode_cb(block.astype(np.int64), bg, zc)
    llr = (1 - 2 * full.astype(np.int64)) * amplitude
    if snr_llr is not None:
        llr = llr + np.round(draw.normal(0, snr_llr, llr.shape)).astype(np.int64)
    llr = np.clip(llr, -127, 127).reshape(-1, zc)
    llr.reshape(-1)[k_prime:k] = 0
    buffer = np.zeros((BUFFER_COLUMNS, zc), dtype=np.int64)
    buffer[:params.hw_new - 1] = llr[2:params.hw_new + 1]
    return buffer


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, ready=0.8):
        self.dut = dut
        self.draw = rng(salt)
        self.np_draw = np.random.default_rng(self.draw.getrandbits(32))
        self.p = len(dut.ro_col_bits)
        self.latency = param("DEC_COL_LATENCY", package_constants(self.p)["COL_READ_LATENCY"])
        self.ready = ready
        self.cycle = 0
        self.errors = []
        self.responses = deque()
        self.buffers = [None] * BUFFERS
        self.buffer_busy = [False] * BUFFERS
        self.next_buffer = 0
        self.readout = {}
        self.readouts = deque()
        self.crc_pending = deque()
        self.dones = deque()
        self.crc_log = []
        self.tokens_taken = 0
        self.releases = 0
        self.slot_free = [True] * SLOTS
        self.tasks = []

    async def reset_in_traffic(self, task, cycles=4):
        """Reset with CBs in flight; the testbench's buffers, readouts and slots are dropped too."""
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
        self.responses.clear()
        self.buffer_busy = [False] * BUFFERS
        self.next_buffer = 0
        self.readouts.clear()
        self.crc_pending.clear()
        self.dones.clear()
        self.tokens_taken = self.releases = 0
        self.slot_free = [True] * SLOTS
        dut.rst_n.value = 1

    async def start(self, watchdog=2_000_000):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, watchdog).start()
        for name in INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(self.clock_counter())
        await reset(dut.clk, dut.rst_n)
        channels = handshakes(dut, "token_", "ro_col_", "ro_done_")
        channels += [dut.col_req, dut.col_rsp_valid, dut.release_valid, dut.ro_crc_valid]
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
        cocotb.start_soon(self.column_server())
        cocotb.start_soon(self.readout_monitor())
        cocotb.start_soon(self.done_monitor())

    async def clock_counter(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # CB buffer: fixed-latency column reads and release
    def column_word(self, buffer, column):
        data = np.zeros(self.p, dtype=np.int64)
        if buffer is not None and 2 <= column <= 67:
            lanes = buffer.shape[1]
            data[:lanes] = buffer[column - 2]
        return int.from_bytes((data & 0xFF).astype(np.uint8).tobytes(), "little")

    async def column_server(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            edge = self.cycle + 1
            if self.responses and self.responses[0][0] == edge:
                dut.col_rsp_valid.value = 1
                dut.col_rsp_llr.value = self.responses.popleft()[1]
            else:
                dut.col_rsp_valid.value = 0
            await ReadOnly()
            if int(dut.col_req.value):
                index = int(dut.col_req_buffer.value)
                column = int(dut.col_req_column.value)
                if not self.buffer_busy[index]:
                    self.errors.append(f"cycle {edge}: read of buffer {index}, which holds no token")
                if not 2 <= column <= 67:
                    self.errors.append(f"cycle {edge}: read of column {column}")
                self.responses.append((edge + self.latency, self.column_word(self.buffers[index], column)))
            if int(dut.release_valid.value):
                index = int(dut.release_buffer.value)
                if not self.buffer_busy[index]:
                    self.errors.append(f"cycle {edge}: release of idle buffer {index}")
                self.buffer_busy[index] = False
                self.releases += 1

    # readout and CRC checker
    async def readout_monitor(self):
        dut = self.dut
        columns = {}
        while True:
            await FallingEdge(dut.clk)
            edge = self.cycle + 1
            pulse = bool(self.crc_pending and self.crc_pending[0][0] == edge)
            dut.ro_crc_valid.value = int(pulse)
            dut.ro_crc_pass.value = int(self.crc_pending.popleft()[1]) if pulse else 0
            dut.ro_col_ready.value = int(self.draw.random() < self.ready)
            await ReadOnly()
            if int(dut.ro_col_valid.value) and int(dut.ro_col_ready.value):
                key = (int(dut.ro_col_job.value), int(dut.ro_col_cb.value))
                column = int(dut.ro_col_column.value)
                columns.setdefault(key, {})[column] = int(dut.ro_col_bits.value)
                if int(dut.ro_col_last.value):
                    self.readouts.append((key, columns.pop(key), edge))
                    cb = self.cb_of(key)
                    passed = False
                    if cb is not None:
                        bits = self.readout_bits(cb, self.readouts[-1][1])
                        params = cb.job.params
                        passed = crc.cb_check(bits, params.k_prime, params.c, params.desc.tbs)
                    self.crc_pending.append((edge + CRC_DELAY, passed))
                    self.crc_log.append((key, edge, passed))

    async def done_monitor(self):
        dut = self.dut
        held = None
        while True:
            await FallingEdge(dut.clk)
            dut.ro_done_ready.value = int(self.draw.random() < self.ready)
            await ReadOnly()
            valid = int(dut.ro_done_valid.value)
            fields = None
            if valid:
                fields = (int(dut.ro_done_job.value), int(dut.ro_done_cb.value),
                          int(dut.ro_done_skip.value), int(dut.ro_done_commit.value),
                          int(dut.ro_done_iterations.value), int(dut.ro_done_last_cb.value))
            if held is not None and (not valid or fields != held):
                self.errors.append(f"cycle {self.cycle + 1}: decision changed while waiting for "
                                   f"ready, {held} became {fields if valid else 'invalid'}")
            held = fields if valid and not int(dut.ro_done_ready.value) else None
            if valid and int(dut.ro_done_ready.value):
                self.dones.append((int(dut.ro_done_job.value), int(dut.ro_done_cb.value),
                                   int(dut.ro_done_skip.value), int(dut.ro_done_commit.value),
                                   int(dut.ro_done_iterations.value),
                                   int(dut.ro_done_last_cb.value), self.cycle + 1))

    def cb_of(self, key):
        return self.active.get(key)

    def readout_bits(self, cb, columns):
        zc = cb.job.params.zc
        count = SYSTEMATIC_COLUMNS[2 if cb.job.params.bg2 else 1]
        bits = np.zeros(count * zc, dtype=np.uint8)
        for column in range(count):
            word = columns.get(column, 0)
            bits[column * zc:(column + 1) * zc] = [(word >> lane) & 1 for lane in range(zc)]
        return bits

    # slot table and tokens
    async def load(self, job, now=False):
        """Load a slot; with now set, in the current cycle (just after a falling edge)."""
        dut = self.dut
        slot = job.tag % SLOTS
        if not now:
            await FallingEdge(dut.clk)
        dut.slot_load_valid.value = 1
        dut.slot_load_index.value = slot
        dut.slot_load_lap.value = (job.tag // SLOTS) & 1
        dut.slot_load_param.value = pack_job_param(job_param_fields(job.params), p=self.p)
        await FallingEdge(dut.clk)
        dut.slot_load_valid.value = 0
        self.slot_free[slot] = False

    async def free(self, job):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.slot_free_valid.value = 1
        dut.slot_free_index.value = job.tag % SLOTS
        dut.slot_abort.value = int(dut.slot_abort.value) & ~(1 << (job.tag % SLOTS))
        await FallingEdge(dut.clk)
        dut.slot_free_valid.value = 0
        self.slot_free[job.tag % SLOTS] = True

    async def offer(self, cb, gap=0.2):
        dut = self.dut
        index = self.next_buffer
        while self.buffer_busy[index]:
            await FallingEdge(dut.clk)
        self.next_buffer = (index + 1) % BUFFERS
        self.buffers[index] = cb.buffer
        self.buffer_busy[index] = True
        while self.draw.random() < gap:
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if cb.job.abort_before is not None and cb.index == cb.job.abort_before:
            dut.slot_abort.value = int(dut.slot_abort.value) | (1 << (cb.job.tag % SLOTS))
        dut.token_valid.value = 1
        dut.token_job.value = cb.job.tag % TAGS
        dut.token_cb.value = cb.index
        dut.token_buffer.value = index
        dut.token_skip.value = int(cb.skip)
        dut.token_last_cb.value = int(cb.index == len(cb.job.cbs) - 1)
        while True:
            await ReadOnly()
            if int(dut.token_ready.value):
                cb.seen["token"] = self.cycle + 1
                await FallingEdge(dut.clk)
                dut.token_valid.value = 0
                self.tokens_taken += 1
                return
            await FallingEdge(dut.clk)

    # checking, in CB order
    async def collect(self, cb, limit=400_000):
        key = (cb.job.tag % TAGS, cb.index)
        params = cb.job.params
        name = (f"job {cb.job.tag} CB {cb.index} (BG{2 if params.bg2 else 1}, Zc {params.zc}, "
                f"rows {params.rows}, ET {params.desc.et_en}, limit {params.desc.iter_max})")
        expected = cb.expected
        skipped = cb.skip or (cb.job.abort_before is not None and cb.index >= cb.job.abort_before)
        discards = [] if skipped else [t for t in expected.trace[:expected.iterations - 1]
                                       if t.crc_checked and not t.crc_ok]
        sys_columns = SYSTEMATIC_COLUMNS[2 if params.bg2 else 1]
        steps = 0
        readouts = 0
        while True:
            while not self.dones and steps < limit:
                await FallingEdge(self.dut.clk)
                steps += 1
            if not self.dones:
                self.errors.append(f"{name}: no decision")
                return
            job, index, skip, commit, iterations, last_cb, edge = self.dones.popleft()
            if (job, index) != key:
                self.errors.append(f"{name}: decision for job {job} CB {index} out of order")
                return
            if skipped:
                if not skip or self.readouts:
                    self.errors.append(f"{name}: skipped CB gave skip {skip}, "
                                       f"{len(self.readouts)} readouts")
                self.readouts.clear()
                return
            if skip:
                self.errors.append(f"{name}: decision says skipped")
                return
            if not self.readouts:
                self.errors.append(f"{name}: decision without a readout")
                return
            got_key, columns, ro_edge = self.readouts.popleft()
            bits = self.readout_bits(cb, columns)
            if len(columns) != sys_columns:
                self.errors.append(f"{name}: readout of {len(columns)} columns")
            if not commit:
                if readouts >= len(discards):
                    match = [n + 1 for n, t in enumerate(expected.trace)
                             if np.array_equal(t.hard[:sys_columns].ravel(), bits)]
                    self.errors.append(f"{name}: unexpected discard after readout {readouts}, "
                                       f"readout equals the model after iterations {match}; "
                                       f"readout at {ro_edge}, decision at {edge} with {iterations} "
                                       f"iterations, CRC results sent {self.crc_log[-3:]}")
                    return
                want = discards[readouts].hard[:sys_columns].ravel()
                if not np.array_equal(bits, want):
                    self.errors.append(f"{name}: discarded readout {readouts} differs in "
                                       f"{int(np.count_nonzero(bits != want))} bits")
                readouts += 1
                continue
            want = expected.hard[:sys_columns].ravel()
            if readouts != len(discards):
                self.errors.append(f"{name}: {readouts} discards, model {len(discards)}")
            if not np.array_equal(bits, want):
                first = int(np.argmax(bits != want))
                self.errors.append(f"{name}: committed bits differ in "
                                   f"{int(np.count_nonzero(bits != want))} of {len(want)}, "
                                   f"first at bit {first}")
            if iterations != expected.iterations:
                self.errors.append(f"{name}: {iterations} iterations, model {expected.iterations}")
            if last_cb != int(cb.index == len(cb.job.cbs) - 1):
                self.errors.append(f"{name}: last_cb {last_cb}")
            cb.seen["done"] = edge
            cb.seen["readout"] = ro_edge
            return

    async def run(self, jobs, ahead=3, gap=0.2, first_now=False):
        """Offer every CB in order; check decisions as they come."""
        self.active = {}
        order = [cb for job in jobs for cb in job.cbs]
        for cb in order:
            if not cb.skip:
                cb.expected = expected_decode(cb)
        checker = cocotb.start_soon(self.check_all(order))
        self.tasks.append(checker)
        loaded = deque()
        for number, job in enumerate(jobs):
            while not self.slot_free[job.tag % SLOTS] or len(loaded) >= ahead:
                done_job = loaded.popleft()
                while "checked" not in done_job.cbs[-1].seen:
                    await FallingEdge(self.dut.clk)
                await self.free(done_job)
            await self.load(job, now=first_now and number == 0)
            loaded.append(job)
            for cb in job.cbs:
                self.active[(job.tag % TAGS, cb.index)] = cb
                await self.offer(cb, gap)
        await checker
        while loaded:
            await self.free(loaded.popleft())

    async def check_all(self, order):
        for cb in order:
            await self.collect(cb)
            cb.seen["checked"] = True

    def verdict(self):
        self.watchdog.stop()
        if self.releases != self.tokens_taken:
            self.errors.append(f"{self.tokens_taken} tokens but {self.releases} buffer releases")
        assert not self.errors, "\n".join(self.errors[:20])


def sizes_up_to(p, bg2):
    return [z for z in LIFTING_SIZES if z <= p and (bg2 == 0 or z >= 3)]


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def every_row_count(dut):
    """Random LLRs at every row count of both graphs, random lifting size, offset and limit."""
    bench = Bench(dut, 1)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for bg2 in (0, 1):
        for rows in range(4, (42 if bg2 else 46) + 1):
            zc = int(draw.choice(sizes_up_to(bench.p, bg2)))
            hw_new = rows + (9 if bg2 else 21)
            params = job_params(bg2, zc, tbs_for(bg2, zc, draw), int(draw.integers(1, 4)),
                                int(draw.integers(0, 2)), int(draw.integers(0, 4)), hw_new, bench.p)
            job = Job(len(jobs) % TAGS, params)
            job.cbs.append(Cb(job, 0, random_buffer(params, draw, int(draw.choice([20, 60, 127])))))
            jobs.append(job)
    await bench.run(jobs)
    bench.verdict()


@cocotb.test()
async def codewords_across_lifting_sizes(dut):
    """Noiseless and noisy codewords at lifting sizes across the range, both graphs."""
    bench = Bench(dut, 2)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for bg2 in (0, 1):
        sizes = sizes_up_to(bench.p, bg2)
        for zc in sizes[::3] + [sizes[-1]]:
            for noise in (None, 30, 45):
                tbs = tbs_for(bg2, zc, draw)
                last = 51 if bg2 else 67
                hw_new = int(draw.integers(last - 20, last + 1))
                params = job_params(bg2, zc, tbs, 8, int(draw.integers(0, 2)), 1, hw_new, bench.p)
                job = Job(len(jobs) % TAGS, params)
                job.cbs.append(Cb(job, 0, codeword_buffer(params, draw, noise)))
                jobs.append(job)
    await bench.run(jobs)
    bench.verdict()


@cocotb.test()
async def smallest_lifting_sizes_with_fillers(dut):
    """Graph 2 at Zc 3 to 8 with many filler bits, and graph 1 at Zc 2 to 6."""
    bench = Bench(dut, 3)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for bg2, sizes in ((1, (3, 4, 5, 6, 7, 8)), (0, (2, 3, 4, 5, 6))):
        for zc in sizes:
            for noise in (None, 35):
                params = job_params(bg2, zc, 8, 6, 1, 1, None, bench.p)
                assert params.f > 0
                job = Job(len(jobs) % TAGS, params)
                job.cbs.append(Cb(job, 0, codeword_buffer(params, draw, noise)))
                jobs.append(job)
    await bench.run(jobs, gap=0.0)
    bench.verdict()


@cocotb.test()
async def crc_failure_resumes(dut):
    """A codeword whose CRC fails stops on the syndrome, is discarded each time, and runs to the limit."""
    bench = Bench(dut, 4)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for bg2 in (0, 1):
        for zc in (sizes_up_to(bench.p, bg2)[-1], 12):
            params = job_params(bg2, zc, tbs_for(bg2, zc, draw), 5, 1, 1, None, bench.p)
            job = Job(len(jobs) % TAGS, params)
            job.cbs.append(Cb(job, 0, codeword_buffer(params, draw, None, good_crc=False)))
            jobs.append(job)
    await bench.run(jobs)
    for job in jobs:
        assert len([t for t in job.cbs[0].expected.trace if t.crc_checked]) >= 3
    bench.verdict()


@cocotb.test()
async def fixed_iterations_to_the_limit(dut):
    """Without early termination the decoder runs exactly ITER_MAX iterations, up to 31."""
    bench = Bench(dut, 5, ready=1.0)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for limit, bg2 in ((31, 1), (17, 0), (1, 0), (2, 1)):
        zc = int(draw.choice(sizes_up_to(bench.p, bg2)[:8]))
        params = job_params(bg2, zc, tbs_for(bg2, zc, draw), limit, 0, 2, None, bench.p)
        job = Job(len(jobs), params)
        job.cbs.append(Cb(job, 0, codeword_buffer(params, draw, None)))
        jobs.append(job)
    await bench.run(jobs)
    bench.verdict()


@cocotb.test()
async def skips_aborts_and_tag_wrap(dut):
    """Skipped tokens, an abort mark before a CB, and job tags wrapping past 15."""
    bench = Bench(dut, 6)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for n in range(20):
        bg2 = n % 2
        zc = int(draw.choice(sizes_up_to(bench.p, bg2)[:10]))
        params = job_params(bg2, zc, tbs_for(bg2, zc, draw), 3, 1, 1, None, bench.p)
        job = Job(n % TAGS, params)
        count = int(draw.integers(1, 4))
        for r in range(count):
            job.cbs.append(Cb(job, r, random_buffer(params, draw, 30), skip=bool(draw.random() < 0.25)))
        if n % 5 == 3:
            job.abort_before = count - 1
        jobs.append(job)
    await bench.run(jobs, ahead=1)
    bench.verdict()


@cocotb.test()
async def columns_above_high_water_are_zero(dut):
    """Buffer columns above hw_new and filler lanes start as zero and +511 whatever they hold."""
    bench = Bench(dut, 7)
    await bench.start()
    draw = bench.np_draw
    jobs = []
    for bg2 in (0, 1):
        zc = sizes_up_to(bench.p, bg2)[-1]
        last = 51 if bg2 else 67
        for hw_new in (last - 30, last - 5):
            params = job_params(bg2, zc, tbs_for(bg2, zc, draw), 2, 0, 1, hw_new, bench.p)
            job = Job(len(jobs), params)
            job.cbs.append(Cb(job, 0, random_buffer(params, draw, 50, above=True)))
            jobs.append(job)
    await bench.run(jobs)
    bench.verdict()


@cocotb.test()
async def cycles_per_iteration(dut):
    """Decoder cycles per iteration and per CB for every row count, one CB in flight."""
    bench = Bench(dut, 8, ready=1.0)
    await bench.start()
    draw = bench.np_draw
    report = []
    for bg2 in (0, 1):
        graph_rows = 42 if bg2 else 46
        zc = sizes_up_to(bench.p, bg2)[-1]
        graph = basegraph.base_graph(2 if bg2 else 1, zc)
        for rows in sorted({4, 5, 8, 12, 20, 30, graph_rows}):
            hw_new = rows + (9 if bg2 else 21)
            cycles = {}
            for limit in (1, 3):
                params = job_params(bg2, zc, tbs_for(bg2, zc, draw), limit, 0, 1, hw_new, bench.p)
                job = Job(len(report) * 2 + limit // 3, params)
                job.tag %= TAGS
                job.cbs.append(Cb(job, 0, random_buffer(params, draw, 40)))
                await bench.run([job], gap=0.0)
                cb = job.cbs[0]
                cycles[limit] = cb.seen["done"] - cb.seen["token"]
            per_iteration = (cycles[3] - cycles[1]) / 2
            edges = graph.edges(rows)
            serial = sum(2 * graph.degree(m) + 8 for m in range(rows))
            report.append((2 if bg2 else 1, rows, edges, per_iteration, cycles[1], serial))
            if per_iteration > serial:
                bench.errors.append(f"BG{2 if bg2 else 1} rows {rows}: {per_iteration} cycles per "
                                    f"iteration, more than without layer overlap ({serial})")
    for bg, rows, edges, per_iteration, one, serial in report:
        dut._log.info("BG%d rows %2d edges %3d: %6.1f cycles per iteration, %5d for one "
                      "iteration with copy-in and readout, %4d without overlap",
                      bg, rows, edges, per_iteration, one, serial)
    bench.verdict()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with CBs decoding and reading out, then jobs from tag 0 loaded in the first cycle."""
    bench = Bench(dut, 9, ready=1.0)
    await bench.start()
    draw = bench.np_draw

    def jobs_from(count, first_tag=0):
        out = []
        for n in range(count):
            bg2 = n % 2
            zc = int(draw.choice(sizes_up_to(bench.p, bg2)))
            params = job_params(bg2, zc, tbs_for(bg2, zc, draw), 3, 0, 1, None, bench.p)
            job = Job(first_tag + n, params)
            for r in range(2):
                job.cbs.append(Cb(job, r, random_buffer(params, draw, 40)))
            out.append(job)
        return out

    for cycles in (50, 700, 2500):
        task = cocotb.start_soon(bench.run(jobs_from(4)))
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        await bench.reset_in_traffic(task)
        await bench.run(jobs_from(3), first_now=True)
    bench.verdict()


def sign_rule_case(bench, draw, limit=2000):
    """A noisy codeword whose posterior flips a sign and flips it back within one iteration.

    There, a check of every write and a comparison of the hard decisions at the
    start and end of the iteration stop at different iterations.
    """
    for _ in range(limit):
        bg2 = int(draw.integers(0, 2))
        zc = int(draw.choice([z for z in (16, 24, 32, 48, 64) if z <= bench.p]))
        params = job_params(bg2, zc, tbs_for(bg2, zc, draw), 12, 1, 1, None, bench.p)
        job = Job(0, params)
        cb = Cb(job, 0, codeword_buffer(params, draw, float(draw.choice([40, 50, 55]))))
        job.cbs.append(cb)
        result = expected_decode(cb)
        bg = 2 if bg2 else 1
        start = ldpc.initial_posterior(np.vstack([np.zeros((2, zc), np.int64), cb.buffer])[:basegraph.GRAPH_COLUMNS[bg]],
                                       bg, zc, params.k_prime, params.hw_new)
        previous = (start < 0).astype(np.uint8)
        for step in result.trace:
            quiet = np.array_equal(step.hard, previous)
            previous = step.hard
            if step.unsatisfied == 0 and quiet != (step.sign_changes == 0):
                return job
    return None


@cocotb.test()
async def sign_change_within_an_iteration(dut):
    """Early termination checks every posterior write for a sign change, not only the iteration's ends."""
    bench = Bench(dut, 10)
    await bench.start()

    # Such cases are rare (about one codeword in 300); this seed reaches one
    # within 60 draws, so the search stays short.
    job = sign_rule_case(bench, np.random.default_rng(SIGN_RULE_SEED), limit=60)
    assert job is not None, "no case separates the two sign-change rules"
    await bench.run([job])
    bench.verdict()
