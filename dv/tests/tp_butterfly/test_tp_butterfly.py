# =============================================================================
# test_tp_butterfly.py : deprecoder butterfly against the stage formula
# =============================================================================

import math

import cocotb
from cocotb.triggers import FallingEdge

from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import Watchdog

W = 18
LANES = 5
LATENCY = 6
POINT_BITS = 2 * W
ONE = 16384

RADIX_CODE = {2: 0, 3: 1, 4: 2, 5: 3}
DIM_CODE = {1024: 0, 729: 1, 125: 2}
TABLE_OF_RADIX = {2: 1024, 4: 1024, 3: 729, 5: 125}
POINT_MAX = (1 << (W - 1)) - 1
POINT_MIN = -(1 << (W - 1))


# =============================================================================
# Reference stage (interface specification, section 6.10)
# =============================================================================


def twiddle(n, e):
    angle = 2 * math.pi * e / n
    return math.floor(ONE * math.cos(angle) + 0.5), math.floor(ONE * math.sin(angle) + 0.5)


def rnd(value, n):
    return (value + (1 << (n - 1))) >> n


def sat(value, flags):
    limited = min(max(value, POINT_MIN), POINT_MAX)
    if limited != value:
        flags.append(value)
    return limited


def add(*values):
    return sum(v[0] for v in values), sum(v[1] for v in values)


def neg(a):
    return -a[0], -a[1]


def times_j(a):
    return -a[1], a[0]


def real_times(k, a):
    return k * a[0], k * a[1]


def kernel(radix, u):
    """The exact Q14 sums A_q of one butterfly."""
    if radix == 2:
        return [real_times(ONE, add(u[0], u[1])), real_times(ONE, add(u[0], neg(u[1])))]
    if radix == 4:
        return [
            real_times(ONE, add(u[0], u[1], u[2], u[3])),
            real_times(ONE, add(u[0], times_j(u[1]), neg(u[2]), neg(times_j(u[3])))),
            real_times(ONE, add(u[0], neg(u[1]), u[2], neg(u[3]))),
            real_times(ONE, add(u[0], neg(times_j(u[1])), neg(u[2]), times_j(u[3]))),
        ]
    if radix == 3:
        c, s = twiddle(729, 243)
        t1 = add(u[1], u[2])
        t2 = add(u[1], neg(u[2]))
        rotated = times_j(real_times(s, t2))
        base = add(real_times(ONE, u[0]), real_times(c, t1))
        return [real_times(ONE, add(u[0], t1)), add(base, rotated), add(base, neg(rotated))]
    c1, s1 = twiddle(125, 25)
    c2, s2 = twiddle(125, 50)
    a1, b1 = add(u[1], u[4]), add(u[1], neg(u[4]))
    a2, b2 = add(u[2], u[3]), add(u[2], neg(u[3]))
    r1 = add(real_times(ONE, u[0]), real_times(c1, a1), real_times(c2, a2))
    i1 = times_j(add(real_times(s1, b1), real_times(s2, b2)))
    r2 = add(real_times(ONE, u[0]), real_times(c2, a1), real_times(c1, a2))
    i2 = times_j(add(real_times(s2, b1), neg(real_times(s1, b2))))
    return [
        real_times(ONE, add(u[0], a1, a2)),
        add(r1, i1),
        add(r2, i2),
        add(r2, neg(i2)),
        add(r1, neg(i1)),
    ]


def stage(radix, shift, step, points):
    """Outputs of lanes 0 to 4 (zero past the radix) and the saturation flag."""
    n = TABLE_OF_RADIX[radix]
    flags = []
    out = []
    for q, a in enumerate(kernel(radix, points)):
        v = (sat(rnd(a[0], 14 + shift), flags), sat(rnd(a[1], 14 + shift), flags))
        tr, ti = twiddle(n, (q * step) % n)
        out.append((sat(rnd(v[0] * tr - v[1] * ti, 14), flags),
                    sat(rnd(v[0] * ti + v[1] * tr, 14), flags)))
    out += [(0, 0)] * (LANES - radix)
    return out, bool(flags)


# =============================================================================
# Bench
# =============================================================================


def pack(points):
    word = 0
    for lane, (re, im) in enumerate(points):
        field = ((re & ((1 << W) - 1)) << W) | (im & ((1 << W) - 1))
        word |= field << (POINT_BITS * lane)
    return word


def signed(value):
    return value - (1 << W) if value >> (W - 1) else value


def unpack(word):
    points = []
    for lane in range(LANES):
        field = word >> (POINT_BITS * lane)
        points.append((signed(field >> W & ((1 << W) - 1)), signed(field & ((1 << W) - 1))))
    return points


class Item:
    def __init__(self, radix, shift, step, points):
        self.radix = radix
        self.shift = shift
        self.step = step
        self.points = points
        self.expected = stage(radix, shift, step, points)

    def __repr__(self):
        return f"radix {self.radix} shift {self.shift} step {self.step} points {self.points}"


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.pipe = [None] * LATENCY
        self.checked = 0
        self.saturated = 0

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        Watchdog(dut.clk, 400_000).start()
        self.idle()
        await reset(dut.clk, dut.rst_n)

    def idle(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_radix.value = 0
        dut.in_dim.value = 0
        dut.in_shift.value = 0
        dut.in_step.value = 0
        dut.in_point.value = 0

    async def cycle(self, item, reset_low=False):
        """One cycle: check the outputs of the cycle, then drive its inputs.

        Called just after a falling edge. The model pipe holds the item of each
        of the last six cycles whose rising edge was taken out of reset.
        """
        dut = self.dut
        due = self.pipe[-1]
        valid = int(dut.out_valid.value)
        if due is None:
            assert valid == 0, "out_valid without an input six cycles before"
        else:
            assert valid == 1, f"no out_valid for {due}"
            got = unpack(int(dut.out_point.value)), bool(int(dut.out_sat.value))
            want_points, want_sat = due.expected
            assert got[0] == want_points, f"{due}: points {got[0]}, want {want_points}"
            assert got[1] == want_sat, f"{due}: out_sat {got[1]}, want {want_sat}"
            self.checked += 1
            self.saturated += want_sat

        dut.rst_n.value = 0 if reset_low else 1
        if item is None:
            dut.in_valid.value = 0
        else:
            dut.in_valid.value = 1
            dut.in_radix.value = RADIX_CODE[item.radix]
            dut.in_dim.value = DIM_CODE[TABLE_OF_RADIX[item.radix]]
            dut.in_shift.value = item.shift
            dut.in_step.value = item.step
            dut.in_point.value = pack(item.points)

        taken = None if (item is None or reset_low) else item
        self.pipe = [None] * LATENCY if reset_low else [taken] + self.pipe[:-1]
        await FallingEdge(dut.clk)

    async def run(self, schedule):
        for entry in schedule:
            if isinstance(entry, tuple):
                await self.cycle(entry[0], reset_low=entry[1] == "reset")
            else:
                await self.cycle(entry)
        for _ in range(LATENCY + 2):
            await self.cycle(None)


# =============================================================================
# Stimulus
# =============================================================================


def random_points(draw, amplitude):
    out = []
    for _ in range(LANES):
        out.append((draw.randint(-amplitude, amplitude), draw.randint(-amplitude, amplitude)))
    return out


def full_scale_points(draw):
    choices = (POINT_MAX, POINT_MIN, POINT_MAX - 1, POINT_MIN + 1, 0)
    return [(draw.choice(choices), draw.choice(choices)) for _ in range(LANES)]


def random_item(draw, radix=None, shift=None, amplitude=None):
    radix = radix or draw.choice((2, 3, 4, 5))
    shift = draw.randint(0, 3) if shift is None else shift
    step = draw.randrange(TABLE_OF_RADIX[radix])
    if amplitude is None:
        amplitude = draw.choice((1, 100, 3000, 40000, POINT_MAX))
    if amplitude == "full":
        points = full_scale_points(draw)
    else:
        points = random_points(draw, amplitude)
    return Item(radix, shift, step, points)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def every_radix_and_shift(dut):
    """Every radix with shifts 0 to 3 and random steps, back to back."""
    bench = Bench(dut)
    await bench.start()
    draw = rng(1)
    schedule = []
    for radix in (2, 3, 4, 5):
        for shift in range(4):
            for amplitude in (1, 100, 3000, 40000, POINT_MAX, "full"):
                schedule += [random_item(draw, radix, shift, amplitude) for _ in range(12)]
    await bench.run(schedule)
    assert bench.checked == len(schedule)
    dut._log.info("%d butterflies checked, %d saturated", bench.checked, bench.saturated)


@cocotb.test()
async def saturation(dut):
    """Full-scale inputs saturate in the kernel and in the twiddle product."""
    bench = Bench(dut)
    await bench.start()
    draw = rng(2)
    schedule = []

    # Kernel: equal full-scale lanes sum past W bits with no shift
    for radix in (2, 3, 4, 5):
        n = TABLE_OF_RADIX[radix]
        schedule.append(Item(radix, 0, 0, [(POINT_MAX, POINT_MIN)] * LANES))
        schedule.append(Item(radix, 0, n // 8, [(POINT_MIN, POINT_MIN)] * LANES))

    # Twiddle product: a value at 45 degrees rotated onto an axis grows by sqrt(2)
    schedule.append(Item(2, 0, 128, [(0, 0), (POINT_MIN, POINT_MAX)] + [(0, 0)] * 3))
    schedule.append(Item(4, 0, 128, [(0, 0), (POINT_MAX, POINT_MAX), (0, 0), (0, 0), (0, 0)]))

    # Radix 3 with sums that would saturate in lanes 3 and 4, which the
    # butterfly must not count because those lanes are unused
    for points in (((-131071, -32768), (65535, -32768), (-65536, -32768)),
                   ((-131071, 32767), (-65536, 32767), (65535, 32767)),
                   ((-131071, -32768), (-65536, -32768), (65535, -32768)),
                   ((-131071, 32767), (65535, 32767), (-65536, 32767))):
        schedule.append(Item(3, 0, 0, list(points) + [(0, 0)] * 2))

    # Just below the limits: no flag
    schedule.append(Item(2, 1, 0, [(POINT_MAX, POINT_MIN), (POINT_MAX, POINT_MIN)] + [(0, 0)] * 3))
    schedule += [random_item(draw, amplitude="full") for _ in range(400)]
    await bench.run(schedule)
    flagged = sum(item.expected[1] for item in schedule)
    assert 0 < flagged < len(schedule), "the saturation cases must include both outcomes"
    assert bench.checked == len(schedule)
    dut._log.info("%d of %d saturated", bench.saturated, bench.checked)


@cocotb.test()
async def every_twiddle(dut):
    """Every step of every table, which reads every stored twiddle."""
    bench = Bench(dut)
    await bench.start()
    draw = rng(3)
    schedule = []
    for radix in (4, 3, 5, 2):
        n = TABLE_OF_RADIX[radix]
        for step in range(n):
            amplitude = draw.choice((30000, POINT_MAX))
            schedule.append(Item(radix, draw.randint(0, 2), step, random_points(draw, amplitude)))
    await bench.run(schedule)
    assert bench.checked == len(schedule)


@cocotb.test()
async def gaps(dut):
    """Random gaps between inputs, single cycles and bursts."""
    bench = Bench(dut)
    await bench.start()
    draw = rng(4)
    schedule = []
    for _ in range(1500):
        mode = draw.random()
        if mode < 0.4:
            schedule.append(None)
        elif mode < 0.45:
            schedule += [None] * draw.randint(2, 9)
        else:
            schedule.append(random_item(draw))
    await bench.run(schedule)
    assert bench.checked == sum(1 for entry in schedule if entry is not None)


@cocotb.test()
async def reset_mid_stream(dut):
    """A reset drops every butterfly in flight, and an input in the first
    cycle after it is taken."""
    bench = Bench(dut)
    await bench.start()
    draw = rng(5)
    schedule = []
    for round_index in range(40):
        schedule += [random_item(draw) for _ in range(draw.randint(1, 9))]
        if round_index % 3 == 2:
            schedule.append(None)
        reset_cycles = draw.randint(1, 4)
        schedule += [(random_item(draw) if draw.random() < 0.5 else None, "reset")
                     for _ in range(reset_cycles)]
        schedule.append(random_item(draw))
        schedule += [random_item(draw) if draw.random() < 0.7 else None
                     for _ in range(draw.randint(0, 8))]
    await bench.run(schedule)
    dut._log.info("%d butterflies checked across resets", bench.checked)
    assert bench.checked > 0
