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

# Expected samples come from the stages, index maps and output rounding of
# the interface specification, section 6.10, implemented below

SAMPLE_MAX = (1 << 15) - 1
POINT_MAX = (1 << 17) - 1
TWIDDLE_TABLES = (1024, 729, 125)

# The floating-point cross-check of the reference grows with M_sc squared
FLOAT_CHECK_MAX = 648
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


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return max(-SAMPLE_MAX - 1, min(SAMPLE_MAX, value)), not -SAMPLE_MAX - 1 <= value <= SAMPLE_MAX


def sat_w(value):
    limited = max(-POINT_MAX - 1, min(POINT_MAX, value))
    return limited, limited != value


def twiddle(n, e):
    angle = 2 * math.pi * e / n
    return math.floor(16384 * math.cos(angle) + 0.5), math.floor(16384 * math.sin(angle) + 0.5)


def times_j(value):
    return (-value[1], value[0])


def add(*values):
    return (sum(v[0] for v in values), sum(v[1] for v in values))


def scaled(factor, value):
    return (factor * value[0], factor * value[1])


def kernel(radix, u):
    """Exact Q14 sums A_q of one butterfly, as section 6.10 gives them."""
    one = 16384
    neg = [scaled(-1, v) for v in u]
    if radix == 2:
        return [scaled(one, add(u[0], u[1])), scaled(one, add(u[0], neg[1]))]
    if radix == 4:
        return [scaled(one, add(u[0], u[1], u[2], u[3])),
                scaled(one, add(u[0], times_j(u[1]), neg[2], times_j(neg[3]))),
                scaled(one, add(u[0], neg[1], u[2], neg[3])),
                scaled(one, add(u[0], times_j(neg[1]), neg[2], times_j(u[3])))]
    if radix == 3:
        c, s = twiddle(729, 243)
        t1 = add(u[1], u[2])
        t2 = add(u[1], neg[2])
        base = add(scaled(one, u[0]), scaled(c, t1))
        rotated = times_j(scaled(s, t2))
        return [scaled(one, add(u[0], t1)), add(base, rotated), add(base, scaled(-1, rotated))]
    c1, s1 = twiddle(125, 25)
    c2, s2 = twiddle(125, 50)
    a1, b1 = add(u[1], u[4]), add(u[1], neg[4])
    a2, b2 = add(u[2], u[3]), add(u[2], neg[3])
    r1 = add(scaled(one, u[0]), scaled(c1, a1), scaled(c2, a2))
    i1 = times_j(add(scaled(s1, b1), scaled(s2, b2)))
    r2 = add(scaled(one, u[0]), scaled(c2, a1), scaled(c1, a2))
    i2 = times_j(add(scaled(s2, b1), scaled(-s1, b2)))
    return [scaled(one, add(u[0], a1, a2)), add(r1, i1), add(r2, i2),
            add(r2, scaled(-1, i2)), add(r1, scaled(-1, i1))]


def transform(size, res):
    """Points after every stage, by position, and whether a value saturated."""
    n1, n2, n3 = size.factors
    points = {}
    for n, value in enumerate(res):
        points[(n % n1, n % n2, n % n3)] = value
    saturated = False
    radices_so_far = 1
    shift_so_far = 0
    for dim, table in enumerate(TWIDDLE_TABLES):
        length = size.factors[dim]
        span = length
        for radix in size.radices[dim]:
            radices_so_far *= radix
            total_shift = radices_so_far.bit_length() // 2
            shift = total_shift - shift_so_far
            shift_so_far = total_shift
            part = span // radix
            others = [(a, b) for a in range(size.factors[(dim + 1) % 3])
                      for b in range(size.factors[(dim + 2) % 3])]
            for other in others:
                def key(position):
                    where = [0, 0, 0]
                    where[dim] = position
                    where[(dim + 1) % 3], where[(dim + 2) % 3] = other
                    return tuple(where)
                for block in range(0, length, span):
                    for j in range(part):
                        places = [block + j + m * part for m in range(radix)]
                        sums = kernel(radix, [points[key(p)] for p in places])
                        for q, total in enumerate(sums):
                            v_re, sat_re = sat_w(rnd(total[0], 14 + shift))
                            v_im, sat_im = sat_w(rnd(total[1], 14 + shift))
                            t_re, t_im = twiddle(table, (j * q * (table // span)) % table)
                            o_re, sat_o_re = sat_w(rnd(v_re * t_re - v_im * t_im, 14))
                            o_im, sat_o_im = sat_w(rnd(v_re * t_im + v_im * t_re, 14))
                            saturated |= sat_re or sat_im or sat_o_re or sat_o_im
                            points[key(places[q])] = (o_re, o_im)
            span = part
    return points, saturated


def expected_symbol(size, res, gain):
    """Samples of one symbol and whether any value saturated."""
    points, saturated = transform(size, res)
    factor = rnd(size.c * gain, 6)
    samples = []
    for i in range(size.m):
        place = tuple(size.position((i * size.steps[d]) % size.factors[d], d) for d in range(3))
        z = points[place]
        x_i, sat_i = sat16(rnd(z[0] * factor, 14))
        x_q, sat_q = sat16(rnd(z[1] * factor, 14))
        saturated |= sat_i or sat_q
        samples.append((x_i, x_q))
    if not saturated and gain == 64 and size.m <= FLOAT_CHECK_MAX:
        check_float(size, res, samples)
    return samples, saturated


def check_float(size, res, samples):
    """The fixed-point reference stays close to the unitary inverse transform."""
    worst = 0.0
    for i in range(size.m):
        total = 0j
        for k, (y_re, y_im) in enumerate(res):
            total += complex(y_re, y_im) * complex(math.cos(2 * math.pi * i * k / size.m),
                                                   math.sin(2 * math.pi * i * k / size.m))
        total /= math.sqrt(size.m)
        worst = max(worst, abs(total - complex(*samples[i])))
    assert worst < 64, f"reference off the inverse transform by {worst:.1f} at M_sc {size.m}"


# =============================================================================
# Jobs
# =============================================================================


class Job:
    """Beats in and expected beats out of one job."""

    def __init__(self, number, draw, mrb=None, symbols=1, amplitude=4096, pad_from=None,
                 layers=1, beats=6, big=False, fill=None, gain=None):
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
        total = symbols * self.size.m
        for symbol in range(symbols):
            res = []
            for _ in range(self.size.m):
                if fill is not None:
                    res.append(fill)
                elif big:
                    res.append((draw.choice((-1, 1)) * draw.randint(20000, 32767),
                                draw.choice((-1, 1)) * draw.randint(20000, 32767)))
                else:
                    res.append((draw.randint(-amplitude, amplitude),
                                draw.randint(-amplitude, amplitude)))
            scale = draw.randint(1, 255)
            if gain is None:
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
                samples, saturated = expected_symbol(self.size, res, gain)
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
        self.hold = False
        self.task = None

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            ready = self.draw.random() >= self.stall and not self.hold
            dut.out_ready.value = int(ready)
            await ReadOnly()
            if int(dut.flag_valid.value):
                self.flags.append((int(dut.flag_job.value), int(dut.flag_flags.value),
                                   len(self.beats)))
            if ready and int(dut.out_valid.value):
                self.beats.append({name: int(getattr(dut, name).value) for name in OUT_FIELDS})

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None


async def setup(dut, clock=True):
    if clock:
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


async def run(dut, jobs, stall=0.0, gap=0.0, seed=2, clock=True):
    source = await setup(dut, clock)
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
        Job(5, draw, mrb=2, symbols=1, fill=(32767, -32768), gain=16),
        Job(6, draw, mrb=2, symbols=1, fill=(32767, -32768), gain=16, pad_from=0),
    ]
    assert jobs[1].sat and not jobs[2].sat and jobs[5].sat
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


async def carrier_pace(dut, mrb, symbols, seed):
    """Offer REs at one per 3.5 cycles and fail on any cycle an RE waits."""
    draw = rng(seed)
    jobs = [Job(0, draw, mrb=mrb, symbols=symbols)]
    source = await setup(dut)
    monitor = Monitor(dut, rng(seed + 1), 0.0).start()
    await load_slot(dut, jobs[0])
    for number, beat in enumerate(jobs[0].beats):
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


@cocotb.test()
async def test_carrier_pace(dut):
    """Input at one RE per 3.5 cycles is never held back."""
    await carrier_pace(dut, 25, 4, 16)


@cocotb.test()
async def test_carrier_pace_largest(dut):
    """The largest size at the carrier pace, which the three buffers must carry."""
    await carrier_pace(dut, 270, 3, 20)


@cocotb.test()
async def test_all_sizes(dut):
    """One symbol of every size at full rate, with the engine's cycles per size."""
    draw = rng(21)
    jobs = [Job(number, draw, mrb=mrb, symbols=1, gain=64) for number, mrb in enumerate(SIZES)]
    source = await setup(dut)
    monitor = Monitor(dut, rng(22), 0.0).start()
    starts = []
    dones = []
    inner = dut.u_dut

    async def watch():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(inner.engine_start.value):
                starts.append(cycle)
            if int(inner.engine_done.value):
                dones.append(cycle)

    watcher = cocotb.start_soon(watch())
    for job in jobs:
        await load_slot(dut, job)
        await source.send(job.beats)
        # At most seven jobs in flight, so that no slot is written under a job
        while len(monitor.beats) < sum(len(j.expected) for j in jobs[:max(0, job.number - 6)]):
            await RisingEdge(dut.clk)
    total = sum(len(job.expected) for job in jobs)
    await wait_beats(dut, monitor, total, 400_000)
    await ClockCycles(dut.clk, 20)
    watcher.cancel()
    monitor.stop()
    check(dut, jobs, monitor)

    assert len(starts) == len(SIZES) and len(dones) == len(SIZES)
    worst = 0.0
    over = []
    for mrb, start, done in zip(SIZES, starts, dones):
        size = Size(mrb)
        cycles = done - start + 1
        worst = max(worst, cycles / size.m)
        dut._log.info("M_RB %3d  M_sc %4d  transform %5d cycles  budget %5d", mrb, size.m,
                      cycles, int(3.5 * size.m) - 4)
        if cycles > 3.5 * size.m - 4:
            over.append(mrb)
    dut._log.info("worst transform %.2f cycles per point", worst)
    assert not over, f"transform over 3.5 M_sc - 4 cycles at M_RB {over}"


@cocotb.test()
async def test_rotation_cycles(dut):
    """Engine idle cycles between symbols and the latencies around the engine."""
    draw = rng(18)
    jobs = [Job(0, draw, mrb=1, symbols=6)]
    source = await setup(dut)
    monitor = Monitor(dut, rng(19), 0.0).start()
    events = {"take_last": [], "start": [], "done": [], "first_out": []}
    inner = dut.u_dut

    async def watch():
        cycle = 0
        taken = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.in_valid.value) and int(dut.in_ready.value):
                taken += 1
                if taken % 12 == 0:
                    events["take_last"].append(cycle)
            if int(inner.engine_start.value):
                events["start"].append(cycle)
            if int(inner.engine_done.value):
                events["done"].append(cycle)
            if int(dut.out_valid.value) and int(dut.out_ready.value) and \
                    len(events["first_out"]) * 12 == len(monitor.beats):
                events["first_out"].append(cycle)

    watcher = cocotb.start_soon(watch())
    await send_jobs(dut, source, jobs)
    await wait_beats(dut, monitor, len(jobs[0].expected), 20_000)
    await ClockCycles(dut.clk, 20)
    watcher.cancel()
    monitor.stop()
    check(dut, jobs, monitor)

    # Readout alone: with the output held, every buffer fills, and once it is
    # let go the claims of transformed symbols follow at the readout pace
    claims = []

    async def watch_claims():
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(inner.out_claim.value):
                claims.append(cycle)

    more = [Job(1, draw, mrb=1, symbols=4)]
    monitor.beats.clear()
    monitor.hold = True
    monitor.start()
    claim_watcher = cocotb.start_soon(watch_claims())
    sender = cocotb.start_soon(send_jobs(dut, source, more))
    await ClockCycles(dut.clk, 400)
    monitor.hold = False
    await sender
    await wait_beats(dut, monitor, len(more[0].expected), 20_000)
    await ClockCycles(dut.clk, 20)
    claim_watcher.cancel()
    monitor.stop()
    check(dut, more, monitor)
    readout = min(later - earlier for earlier, later in zip(claims, claims[1:]))
    dut._log.info("readout of a 12-point symbol: %d cycles from claim to claim", readout)
    assert readout == 12, f"readout took {readout} cycles"

    gaps = [start - done for done, start in zip(events["done"], events["start"][1:])]
    to_start = events["start"][0] - events["take_last"][0]
    to_out = [out - done for done, out in zip(events["done"], events["first_out"])]
    dut._log.info("engine idle between symbols: %s cycles", gaps)
    dut._log.info("last RE taken to engine start: %d cycles", to_start)
    dut._log.info("engine done to first sample out: %s cycles", to_out)
    latency = events["first_out"][0] - events["take_last"][0]
    dut._log.info("last RE taken to first sample out, engine idle: %d cycles", latency)
    assert latency <= 3.5 * 12, f"latency {latency} cycles above 3.5 M_sc"
    assert len(events["start"]) == 6 and len(events["done"]) == 6
    # The rotation may cost the engine at most 4 cycles per symbol
    assert max(gaps) <= 4, f"rotation took {max(gaps)} cycles"


@cocotb.test()
async def test_random_mix(dut):
    """Random sizes, padding, saturation and bypass jobs, with reset between rounds."""
    for round_number in range(3):
        draw = rng(30 + round_number)
        jobs = []
        for number in range(14):
            kind = draw.random()
            if kind < 0.3:
                jobs.append(Job(number, draw, layers=draw.choice((1, 2)),
                                beats=draw.randint(1, 12)))
                continue
            mrb = draw.choice([m for m in SIZES if m <= 30])
            symbols = draw.randint(1, 3)
            total = symbols * 12 * mrb
            pad_from = draw.randint(0, total - 1) if draw.random() < 0.2 else None
            jobs.append(Job(number, draw, mrb=mrb, symbols=symbols, pad_from=pad_from,
                            big=draw.random() < 0.15))
        dut._log.info("round %d: %d jobs, %d saturated", round_number, len(jobs),
                      sum(job.sat for job in jobs))
        await run(dut, jobs, stall=draw.choice((0.0, 0.3, 0.7)),
                  gap=draw.choice((0.0, 0.2, 0.5)), seed=40 + round_number,
                  clock=round_number == 0)
