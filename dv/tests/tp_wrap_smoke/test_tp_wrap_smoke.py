# =============================================================================
# test_tp_wrap_smoke.py : deprecoder plumbing, order, bypass and flags
# =============================================================================

import math

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import FlatSource, job_tag
from tb.watchdog import Watchdog

# The engine of this build is the stand-in that leaves every point where the
# input side wrote it, so a sample is the input RE that the two index maps
# and the digit reversal of section 6.10 place at output i
ENGINE_STUB = True

SAMPLE_MAX = (1 << 15) - 1
FLAG_TP_SAT = 11
SLOTS = 8

# =============================================================================
# Reference
# =============================================================================


def valid_mrb():
    """M_RB of the form 2^a 3^b 5^c up to 270, in ascending order."""
    sizes = []
    for mrb in range(1, 271):
        rest = mrb
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            sizes.append(mrb)
    return sizes


SIZES = valid_mrb()


class Size:
    def __init__(self, mrb):
        self.mrb = mrb
        self.index = SIZES.index(mrb)
        self.m = 12 * mrb
        self.factors = []
        self.radices = []
        for prime in (2, 3, 5):
            count = 0
            n = self.m
            while n % prime == 0:
                n //= prime
                count += 1
            if prime == 2:
                radices = [4] * (count // 2) + [2] * (count % 2)
            else:
                radices = [prime] * count
            self.factors.append(prime ** count)
            self.radices.append(radices)
        self.steps = [pow(self.m // n, -1, n) if n > 1 else 0 for n in self.factors]
        h = self.m.bit_length() // 2
        self.c = math.floor(2 ** (14 + h) / math.sqrt(self.m) + 0.5)

    def position(self, k, dim):
        """Place of output k of a dimension after its in-place stages."""
        n = self.factors[dim]
        place = 0
        span = n
        for radix in self.radices[dim]:
            span //= radix
            place += (k % radix) * span
            k //= radix
        return place

    def source_re(self, i):
        """RE whose point the stand-in engine leaves at the place of x(i)."""
        places = [self.position((i * self.steps[d]) % self.factors[d], d) for d in range(3)]
        for n in range(self.m):
            if all(n % self.factors[d] == places[d] for d in range(3)):
                return n
        raise AssertionError("no RE maps to that place")


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-SAMPLE_MAX - 1, min(SAMPLE_MAX, value)), not -SAMPLE_MAX - 1 <= value <= SAMPLE_MAX


def expected_symbol(size, res, gain, order):
    """Samples of one symbol and whether any saturated."""
    factor = rnd(size.c * gain, 6)
    samples = []
    saturated = False
    for i in range(size.m):
        y = res[order[i]]
        x_i, sat_i = sat16(rnd(y[0] * factor, 14))
        x_q, sat_q = sat16(rnd(y[1] * factor, 14))
        saturated |= sat_i or sat_q
        samples.append((x_i, x_q))
    return samples, saturated


ORDERS = {}


def output_order(size):
    if size.mrb not in ORDERS:
        ORDERS[size.mrb] = [size.source_re(i) for i in range(size.m)]
    return ORDERS[size.mrb]


# =============================================================================
# Jobs
# =============================================================================


class Job:
    """Beats in and expected beats out of one job."""

    def __init__(self, number, draw, mrb=None, symbols=1, amplitude=4096, pad_from=None,
                 layers=1, beats=6, big=False):
        self.number = number
        self.tag = job_tag(number)
        self.tp = mrb is not None
        self.beats = []
        self.expected = []
        self.sat = False
        if not self.tp:
            for b in range(beats):
                beat = dict(in_job=self.tag, in_count=layers,
                            in_sample_i=draw.getrandbits(32), in_sample_q=draw.getrandbits(32),
                            in_scale=draw.getrandbits(16), in_pad=int(draw.random() < 0.1),
                            in_last=int(b == beats - 1))
                self.beats.append(beat)
                self.expected.append(dict(out_job=self.tag, out_count=layers,
                                          out_sample_i=beat["in_sample_i"],
                                          out_sample_q=beat["in_sample_q"],
                                          out_scale=beat["in_scale"], out_pad=beat["in_pad"],
                                          out_last=beat["in_last"]))
            return
        self.size = Size(mrb)
        order = output_order(self.size)
        total = symbols * self.size.m
        for symbol in range(symbols):
            res = []
            for _ in range(self.size.m):
                if big:
                    res.append((draw.choice((-1, 1)) * draw.randint(20000, 32767),
                                draw.choice((-1, 1)) * draw.randint(20000, 32767)))
                else:
                    res.append((draw.randint(-amplitude, amplitude),
                                draw.randint(-amplitude, amplitude)))
            scale = draw.randint(1, 255)
            gain = draw.choice((64, 64, draw.randint(16, 255)))
            padded = pad_from is not None and symbol * self.size.m + self.size.m > pad_from
            for n, (y_i, y_q) in enumerate(res):
                index = symbol * self.size.m + n
                last_re = n == self.size.m - 1
                self.beats.append(dict(
                    in_job=self.tag, in_count=1,
                    in_sample_i=(draw.getrandbits(16) << 16) | (y_i & 0xFFFF),
                    in_sample_q=(draw.getrandbits(16) << 16) | (y_q & 0xFFFF),
                    in_scale=(gain << 8 | scale) if last_re else draw.getrandbits(16),
                    in_pad=int(pad_from is not None and index >= pad_from),
                    in_last=int(index == total - 1)))
            if padded:
                samples = [(0, 0)] * self.size.m
            else:
                samples, saturated = expected_symbol(self.size, res, gain, order)
                self.sat |= saturated
            for i, (x_i, x_q) in enumerate(samples):
                self.expected.append(dict(
                    out_job=self.tag, out_count=1,
                    out_sample_i=x_i & 0xFFFF, out_sample_q=x_q & 0xFFFF,
                    out_scale=0 if padded else scale, out_pad=int(padded),
                    out_last=int(symbol == symbols - 1 and i == self.size.m - 1)))


# =============================================================================
# Bench
# =============================================================================

IN_FIELDS = {name: name for name in ("in_job", "in_count", "in_sample_i", "in_sample_q",
                                     "in_scale", "in_pad", "in_last")}
OUT_FIELDS = ("out_job", "out_count", "out_sample_i", "out_sample_q", "out_scale", "out_pad",
              "out_last")


class Monitor:
    """Output beats and flag pulses with random ready, in cycle order."""

    def __init__(self, dut, draw, stall):
        self.dut = dut
        self.draw = draw
        self.stall = stall
        self.beats = []
        self.flags = []
        self.in_stalls = 0
        self.task = None

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.draw.random() >= self.stall
            dut.out_ready.value = int(ready)
            await ReadOnly()
            if int(dut.flag_valid.value):
                self.flags.append((int(dut.flag_job.value), int(dut.flag_flags.value),
                                   len(self.beats)))
            if int(dut.in_valid.value) and not int(dut.in_ready.value):
                self.in_stalls += 1
            if ready and int(dut.out_valid.value):
                self.beats.append({name: int(getattr(dut, name).value) for name in OUT_FIELDS})

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None


async def setup(dut):
    start_clock(dut.clk, reset_n=dut.rst_n)
    dut.slot_write.value = 0
    dut.slot_index.value = 0
    dut.slot_tp_en.value = 0
    dut.slot_tp_size.value = 0
    dut.out_ready.value = 0
    source = FlatSource(dut, "in_valid", "in_ready", IN_FIELDS, rng(1))
    source.idle()
    await reset(dut.clk, dut.rst_n)
    return source


async def load_slot(dut, job):
    await FallingEdge(dut.clk)
    dut.slot_write.value = 1
    dut.slot_index.value = job.number % SLOTS
    dut.slot_tp_en.value = int(job.tp)
    dut.slot_tp_size.value = job.size.index if job.tp else 0
    await FallingEdge(dut.clk)
    dut.slot_write.value = 0


async def send_jobs(dut, source, jobs):
    for job in jobs:
        await load_slot(dut, job)
        await source.send(job.beats)


async def wait_beats(dut, monitor, count, limit):
    for _ in range(limit):
        if len(monitor.beats) >= count:
            return
        await RisingEdge(dut.clk)
    raise AssertionError(f"{len(monitor.beats)} of {count} beats after {limit} cycles")


def check(dut, jobs, monitor):
    expected = [beat for job in jobs for beat in job.expected]
    assert len(monitor.beats) == len(expected), \
        f"{len(monitor.beats)} beats out, {len(expected)} expected"
    for number, (got, want) in enumerate(zip(monitor.beats, expected)):
        assert got == want, f"beat {number}: got {got}, expected {want}"
    # One TP_SAT pulse per saturated job, no later than its last sample
    last_index = {}
    position = 0
    for job in jobs:
        position += len(job.expected)
        last_index[job.tag] = position
    flagged = [job for job in jobs if job.sat]
    assert len(monitor.flags) == len(flagged), \
        f"{len(monitor.flags)} flag pulses, {len(flagged)} saturated jobs"
    for (tag, flags, seen), job in zip(monitor.flags, flagged):
        assert tag == job.tag, f"flag for job {tag:#x}, expected {job.tag:#x}"
        assert flags == 1 << FLAG_TP_SAT, f"flags {flags:#x}"
        assert seen < last_index[job.tag], "TP_SAT came after the job's last sample"
    dut._log.info("%d beats and %d flags checked", len(expected), len(monitor.flags))


async def run(dut, jobs, stall=0.0, gap=0.0, seed=2):
    source = await setup(dut)
    source.gap = gap
    monitor = Monitor(dut, rng(seed), stall).start()
    watchdog = Watchdog(dut.clk, 400_000).start()
    await send_jobs(dut, source, jobs)
    total = sum(len(job.expected) for job in jobs)
    await wait_beats(dut, monitor, total, 200_000)
    await ClockCycles(dut.clk, 20)
    watchdog.stop()
    monitor.stop()
    check(dut, jobs, monitor)
    return monitor


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_sizes(dut):
    """Several sizes, gains and symbols per job, with gaps and stalls."""
    draw = rng(10)
    jobs = []
    for number, mrb in enumerate((1, 2, 3, 5, 4, 9, 10, 1)):
        jobs.append(Job(number, draw, mrb=mrb, symbols=draw.randint(1, 3)))
    await run(dut, jobs, stall=0.3, gap=0.2)


@cocotb.test()
async def test_bypass_order(dut):
    """Jobs without transform precoding keep their place behind precoded ones."""
    draw = rng(11)
    jobs = []
    kinds = [None, 1, None, None, 2, 5, None, 1, None, 3]
    for number, mrb in enumerate(kinds):
        if mrb is None:
            jobs.append(Job(number, draw, layers=draw.choice((1, 2)), beats=draw.randint(1, 8)))
        else:
            jobs.append(Job(number, draw, mrb=mrb, symbols=2))
    await run(dut, jobs, stall=0.2, gap=0.1)


@cocotb.test()
async def test_padding_and_saturation(dut):
    """A padded tail gives zero samples and no flag, full-scale REs set TP_SAT."""
    draw = rng(12)
    jobs = [
        Job(0, draw, mrb=2, symbols=3, pad_from=24 + 5),
        Job(1, draw, mrb=1, symbols=2, big=True),
        Job(2, draw, mrb=1, symbols=2, big=True, pad_from=0),
        Job(3, draw, mrb=3, symbols=1),
        Job(4, draw, mrb=1, symbols=3, big=True, pad_from=24),
    ]
    assert jobs[1].sat and not jobs[2].sat
    await run(dut, jobs, stall=0.5)


@cocotb.test()
async def test_large_symbol(dut):
    """One symbol of the largest size at full rate."""
    draw = rng(13)
    jobs = [Job(0, draw, mrb=270, symbols=1, amplitude=8192), Job(1, draw, mrb=27, symbols=2)]
    await run(dut, jobs)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with symbols in the buffers, then a beat in the first cycle after it."""
    draw = rng(14)
    source = await setup(dut)
    monitor = Monitor(dut, rng(15), 0.6).start()
    sender = cocotb.start_soon(send_jobs(dut, source, [Job(0, draw, mrb=4, symbols=4)]))
    await ClockCycles(dut.clk, 150)
    sender.cancel()

    # Slots are written and the first beat offered while the reset is held
    jobs = [Job(0, draw, mrb=1, symbols=2), Job(1, draw, beats=3), Job(2, draw, mrb=2, symbols=1)]
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for job in jobs:
        dut.slot_write.value = 1
        dut.slot_index.value = job.number % SLOTS
        dut.slot_tp_en.value = int(job.tp)
        dut.slot_tp_size.value = job.size.index if job.tp else 0
        await FallingEdge(dut.clk)
    dut.slot_write.value = 0
    for name, value in jobs[0].beats[0].items():
        getattr(dut, name).value = value
    dut.in_valid.value = 1
    await ReadOnly()
    assert not int(dut.in_ready.value), "input ready during reset"
    assert not int(dut.out_valid.value), "output valid during reset"
    await FallingEdge(dut.clk)
    monitor.beats.clear()
    monitor.flags.clear()
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.in_ready.value), "first beat after reset not taken"
    await source.send(jobs[0].beats[1:])
    await send_jobs(dut, source, jobs[1:])
    total = sum(len(job.expected) for job in jobs)
    await wait_beats(dut, monitor, total, 50_000)
    await ClockCycles(dut.clk, 20)
    monitor.stop()
    check(dut, jobs, monitor)


@cocotb.test()
async def test_carrier_pace(dut):
    """Input at one RE per 3.5 cycles is never held back."""
    draw = rng(16)
    jobs = [Job(0, draw, mrb=25, symbols=4)]
    source = await setup(dut)
    monitor = Monitor(dut, rng(17), 0.0).start()
    await load_slot(dut, jobs[0])
    beats = jobs[0].beats
    for number, beat in enumerate(beats):
        await FallingEdge(dut.clk)
        for name, value in beat.items():
            getattr(dut, name).value = value
        dut.in_valid.value = 1
        await ReadOnly()
        assert int(dut.in_ready.value), f"RE {number} held back at the carrier pace"
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        await ClockCycles(dut.clk, 2 if number % 2 else 1, rising=False)
    await wait_beats(dut, monitor, len(jobs[0].expected), 50_000)
    await ClockCycles(dut.clk, 20)
    monitor.stop()
    check(dut, jobs, monitor)
