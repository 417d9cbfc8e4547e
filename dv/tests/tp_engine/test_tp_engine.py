# =============================================================================
# test_tp_engine.py : deprecoder engine against the stage arithmetic
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import Watchdog

W = 18
LIMIT_HIGH = (1 << (W - 1)) - 1
LIMIT_LOW = -(1 << (W - 1))
BANKS = 5
POINT_W = 2 * W
TABLE_SIZES = (1024, 729, 125)
CARRIER_CYCLES_PER_RE = 3.5
ROTATION_CYCLES = 4
STAGE_OVERHEAD = 12
MRB_MAX = 270

# Symbols per size, and the sizes that also take an impulse at every position
SMALL_MSC = 120
SMALL_SYMBOLS = 8
LARGE_SYMBOLS = 3
IMPULSE_MSC = 36


# =============================================================================
# Sizes and stages
# =============================================================================

def sizes():
    """M_RB = 2^a 3^b 5^c up to 270, in ascending order (the size index)."""
    out = []
    for mrb in range(1, MRB_MAX + 1):
        rest = mrb
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            out.append(mrb)
    return out


class Size:
    def __init__(self, index, mrb):
        self.index = index
        self.mrb = mrb
        self.msc = 12 * mrb
        rest, self.exponents = self.msc, []
        for prime in (2, 3, 5):
            e = 0
            while rest % prime == 0:
                rest //= prime
                e += 1
            self.exponents.append(e)
        p, q, s = self.exponents
        self.n = (1 << p, 3 ** q, 5 ** s)
        # (dimension, radix) of every stage, in order
        self.stages = ([(0, 4)] * (p // 2) + [(0, 2)] * (p % 2) + [(1, 3)] * q + [(2, 5)] * s)
        self.shifts = []
        product, previous = 1, 0
        for _, radix in self.stages:
            product *= radix
            h = product.bit_length() // 2
            self.shifts.append(h - previous)
            previous = h
        self.butterflies = sum(self.msc // radix for _, radix in self.stages)

    def budget(self):
        return int(CARRIER_CYCLES_PER_RE * self.msc) - ROTATION_CYCLES

    def layout(self):
        """Bank and address of every position (b1, b2, b3), from its stage digits."""
        n1, n2, n3 = self.n
        b = np.indices(self.n)
        digit_sum = np.zeros(self.n, dtype=np.int64)
        for d in range(3):
            radices = [r for dim, r in self.stages if dim == d]
            length = self.n[d]
            for radix in radices:
                length //= radix
                digit_sum += (b[d] // length) % radix
        bank = digit_sum % BANKS
        addr = ((b[0] % (n1 // 4)) * n2 + b[1]) * n3 + b[2]
        return bank, addr


# =============================================================================
# Stage arithmetic of the specification
# =============================================================================

def twiddle(table, e):
    angle = 2 * np.pi * np.asarray(e, dtype=np.float64) / table
    return (np.floor(16384 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(16384 * np.sin(angle) + 0.5).astype(np.int64))


def rnd(v, n):
    return (v + (1 << (n - 1))) >> n


class Saturation:
    def __init__(self):
        self.seen = False

    def sat(self, v):
        limited = np.clip(v, LIMIT_LOW, LIMIT_HIGH)
        if np.any(limited != v):
            self.seen = True
        return limited


def kernel(radix, u):
    """Exact Q14 sums A_q from the inputs u_m, each a (re, im) pair."""
    def j(x):
        return (-x[1], x[0])

    def add(*terms):
        return (sum(t[0] for t in terms), sum(t[1] for t in terms))

    def neg(x):
        return (-x[0], -x[1])

    def scale(c, x):
        return (c * x[0], c * x[1])

    if radix == 2:
        return [scale(16384, add(u[0], u[1])), scale(16384, add(u[0], neg(u[1])))]
    if radix == 4:
        return [scale(16384, add(u[0], u[1], u[2], u[3])),
                scale(16384, add(u[0], j(u[1]), neg(u[2]), neg(j(u[3])))),
                scale(16384, add(u[0], neg(u[1]), u[2], neg(u[3]))),
                scale(16384, add(u[0], neg(j(u[1])), neg(u[2]), j(u[3])))]
    if radix == 3:
        c, s = (int(v) for v in twiddle(729, 243))
        t1 = add(u[1], u[2])
        t2 = add(u[1], neg(u[2]))
        return [scale(16384, add(u[0], t1)),
                add(scale(16384, u[0]), scale(c, t1), j(scale(s, t2))),
                add(scale(16384, u[0]), scale(c, t1), neg(j(scale(s, t2))))]
    c1, s1 = (int(v) for v in twiddle(125, 25))
    c2, s2 = (int(v) for v in twiddle(125, 50))
    a1, b1 = add(u[1], u[4]), add(u[1], neg(u[4]))
    a2, b2 = add(u[2], u[3]), add(u[2], neg(u[3]))
    r1 = add(scale(16384, u[0]), scale(c1, a1), scale(c2, a2))
    i1 = j(add(scale(s1, b1), scale(s2, b2)))
    r2 = add(scale(16384, u[0]), scale(c2, a1), scale(c1, a2))
    i2 = j(add(scale(s2, b1), neg(scale(s1, b2))))
    return [scale(16384, add(u[0], a1, a2)), add(r1, i1), add(r2, i2), add(r2, neg(i2)),
            add(r1, neg(i1))]


def transform(size, re, im):
    """All stages in place on the (N1, N2, N3) arrays; returns re, im, saturated."""
    re = re.astype(np.int64).copy()
    im = im.astype(np.int64).copy()
    saturation = Saturation()
    length = list(size.n)
    for (d, radix), h in zip(size.stages, size.shifts):
        table = TABLE_SIZES[d]
        big = length[d]
        small = big // radix
        stride = table // big
        x = np.moveaxis(re, d, -1)
        y = np.moveaxis(im, d, -1)
        shape = x.shape[:-1] + (size.n[d] // big, radix, small)
        x = x.reshape(shape)
        y = y.reshape(shape)
        u = [(x[..., m, :], y[..., m, :]) for m in range(radix)]
        sums = kernel(radix, u)
        jj = np.arange(small)
        out_x = np.empty_like(x)
        out_y = np.empty_like(y)
        for q in range(radix):
            vi = saturation.sat(rnd(sums[q][0], 14 + h))
            vq = saturation.sat(rnd(sums[q][1], 14 + h))
            tr, ti = twiddle(table, (jj * q * stride) % table)
            out_x[..., q, :] = saturation.sat(rnd(vi * tr - vq * ti, 14))
            out_y[..., q, :] = saturation.sat(rnd(vi * ti + vq * tr, 14))
        re = np.moveaxis(out_x.reshape(shape[:-3] + (size.n[d],)), -1, d).copy()
        im = np.moveaxis(out_y.reshape(shape[:-3] + (size.n[d],)), -1, d).copy()
        length[d] = small
    return re, im, saturation.seen


def natural_order(size, values):
    """Undo the digit reversal: position b holds element k of each dimension."""
    out = values
    for d in range(3):
        radices = [r for dim, r in size.stages if dim == d]
        positions = np.zeros(size.n[d], dtype=np.int64)
        for k in range(size.n[d]):
            rest, b, length = k, 0, size.n[d]
            for radix in radices:
                length //= radix
                b += (rest % radix) * length
                rest //= radix
            positions[k] = b
        out = np.take(out, positions, axis=d)
    return out


def check_model(size, re, im):
    """The stage arithmetic against the exact transform, to catch a slip in it."""
    out_re, out_im, _ = transform(size, re, im)
    got = natural_order(size, out_re + 1j * out_im)
    exact = np.fft.ifftn(re + 1j * im) * size.msc / (1 << sum(size.shifts))
    error = np.sum(np.abs(got - exact) ** 2)
    signal = np.sum(np.abs(exact) ** 2)
    sqnr = 10 * np.log10(signal / max(error, 1e-30))
    assert sqnr > 40, f"M_sc {size.msc}: model SQNR {sqnr:.1f} dB against the exact transform"


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.draw = rng(7)

    async def setup(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        dut.start.value = 0
        dut.start_size.value = 0
        dut.host_we.value = 0
        dut.host_addr.value = 0
        dut.host_wdata.value = 0
        await reset(dut.clk, dut.rst_n, cycles=4)

    @staticmethod
    def pack(re, im):
        return ((int(re) & ((1 << W) - 1)) << W) | (int(im) & ((1 << W) - 1))

    @staticmethod
    def unpack(word):
        def signed(v):
            return v - (1 << W) if v >> (W - 1) else v
        return signed((word >> W) & ((1 << W) - 1)), signed(word & ((1 << W) - 1))

    def words(self, size, re, im):
        bank, addr = size.layout()
        quarter = size.msc // 4
        table = [[0] * BANKS for _ in range(quarter)]
        seen = np.zeros((BANKS, quarter), dtype=bool)
        for index in np.ndindex(*size.n):
            k, a = int(bank[index]), int(addr[index])
            assert not seen[k, a], f"layout puts two points on bank {k} address {a}"
            seen[k, a] = True
            table[a][k] = self.pack(re[index], im[index])
        return table

    async def load(self, size, re, im):
        dut = self.dut
        for a, row in enumerate(self.words(size, re, im)):
            await FallingEdge(dut.clk)
            dut.host_we.value = 1
            dut.host_addr.value = a
            dut.host_wdata.value = sum(word << (k * POINT_W) for k, word in enumerate(row))
        await FallingEdge(dut.clk)
        dut.host_we.value = 0

    async def read_back(self, size):
        dut = self.dut
        bank, addr = size.layout()
        quarter = size.msc // 4
        rows = []
        for a in range(quarter):
            await FallingEdge(dut.clk)
            dut.host_addr.value = a
            await ReadOnly()
            value = int(dut.host_rdata.value)
            rows.append([(value >> (k * POINT_W)) & ((1 << POINT_W) - 1) for k in range(BANKS)])
        re = np.zeros(size.n, dtype=np.int64)
        im = np.zeros(size.n, dtype=np.int64)
        for index in np.ndindex(*size.n):
            re[index], im[index] = self.unpack(rows[int(addr[index])][int(bank[index])])
        return re, im

    async def start(self, size):
        dut = self.dut
        await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0, "engine busy at start"
        dut.start.value = 1
        dut.start_size.value = size.index
        await FallingEdge(dut.clk)
        dut.start.value = 0

    async def finish(self, size):
        """Wait for done; returns (cycles from start to done, done_sat)."""
        dut = self.dut
        watchdog = Watchdog(dut.clk, 4 * size.budget() + 200, f"M_sc {size.msc}").start()
        await RisingEdge(dut.done)
        await ReadOnly()
        saturated = int(dut.done_sat.value)
        cycles = int(dut.cycles.value)
        await FallingEdge(dut.clk)
        watchdog.stop()
        return cycles, saturated

    async def run(self, size, re, im, label=""):
        await self.load(size, re, im)
        await self.start(size)
        cycles, saturated = await self.finish(size)
        got_re, got_im = await self.read_back(size)
        self.compare(size, re, im, got_re, got_im, saturated, label)
        return cycles

    def compare(self, size, re, im, got_re, got_im, saturated, label):
        want_re, want_im, want_sat = transform(size, re, im)
        bad = np.argwhere((got_re != want_re) | (got_im != want_im))
        if len(bad):
            first = tuple(bad[0])
            raise AssertionError(
                f"M_sc {size.msc} {label}: {len(bad)} of {size.msc} points differ, first at "
                f"{first}: got ({got_re[first]}, {got_im[first]}), "
                f"want ({want_re[first]}, {want_im[first]})")
        assert saturated == int(want_sat), (
            f"M_sc {size.msc} {label}: done_sat {saturated}, model saturation {int(want_sat)}")

    def check_cycles(self, size, cycles):
        overhead = cycles - size.butterflies
        assert cycles <= size.budget(), (
            f"M_sc {size.msc}: {cycles} cycles, budget {size.budget()}")
        assert overhead <= STAGE_OVERHEAD * len(size.stages), (
            f"M_sc {size.msc}: {overhead} cycles over the butterflies in {len(size.stages)} stages")

    def random_symbol(self, size, bits=16):
        high = (1 << (bits - 1)) - 1
        values = [self.draw.randint(-high - 1, high) for _ in range(2 * size.msc)]
        re = np.array(values[:size.msc], dtype=np.int64).reshape(size.n)
        im = np.array(values[size.msc:], dtype=np.int64).reshape(size.n)
        return re, im


def all_sizes():
    return [Size(index, mrb) for index, mrb in enumerate(sizes())]


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def every_size(dut):
    """Every size on random 16-bit symbols, against the stage arithmetic, with
    its cycle count against the carrier budget."""
    bench = Bench(dut)
    await bench.setup()
    table = []
    worst = None
    for size in all_sizes():
        re, im = bench.random_symbol(size)
        check_model(size, re, im)
        count = SMALL_SYMBOLS if size.msc <= SMALL_MSC else LARGE_SYMBOLS
        cycles = None
        for symbol in range(count):
            if symbol:
                re, im = bench.random_symbol(size)
            cycles_now = await bench.run(size, re, im, f"symbol {symbol}")
            assert cycles is None or cycles_now == cycles, (
                f"M_sc {size.msc}: cycle count changed from {cycles} to {cycles_now}")
            cycles = cycles_now
        bench.check_cycles(size, cycles)
        ratio = cycles / size.budget()
        table.append((size.mrb, size.msc, len(size.stages), size.butterflies, cycles, size.budget(),
                      ratio))
        if worst is None or ratio > worst[-1]:
            worst = table[-1]
    bench.log.info("M_RB   M_sc  stages  butterflies  cycles  budget  cycles/budget")
    for mrb, msc, stages, butterflies, cycles, budget, ratio in table:
        bench.log.info(f"{mrb:4d}  {msc:5d}  {stages:6d}  {butterflies:11d}  {cycles:6d}  "
                       f"{budget:6d}  {ratio:13.3f}")
    bench.log.info(f"worst: M_RB {worst[0]}, {worst[4]} of {worst[5]} cycles ({worst[6]:.3f})")


@cocotb.test()
async def impulses(dut):
    """An impulse at every position of the smallest sizes, so that each point's
    bank and address are checked on their own."""
    bench = Bench(dut)
    await bench.setup()
    for size in all_sizes():
        if size.msc > IMPULSE_MSC:
            continue
        for index in np.ndindex(*size.n):
            re = np.zeros(size.n, dtype=np.int64)
            im = np.zeros(size.n, dtype=np.int64)
            re[index] = bench.draw.randint(1, 32767)
            im[index] = -bench.draw.randint(1, 32767)
            await bench.run(size, re, im, f"impulse at {index}")


@cocotb.test()
async def full_scale(dut):
    """Full-scale 18-bit symbols and a constant at the limit saturate and set
    done_sat; a quiet symbol next clears it."""
    bench = Bench(dut)
    await bench.setup()
    for size in (all_sizes()[0], all_sizes()[4], all_sizes()[25], all_sizes()[-1]):
        re, im = bench.random_symbol(size, bits=W)
        await bench.run(size, re, im, "full scale")
        re = np.full(size.n, LIMIT_HIGH, dtype=np.int64)
        im = np.full(size.n, LIMIT_LOW, dtype=np.int64)
        await bench.run(size, re, im, "constant")
        assert transform(size, re, im)[2], "the constant symbol must saturate"
        re, im = bench.random_symbol(size, bits=8)
        await bench.run(size, re, im, "quiet")


@cocotb.test()
async def back_to_back(dut):
    """A start in the cycle after done transforms the result again."""
    bench = Bench(dut)
    await bench.setup()
    for size in (all_sizes()[0], all_sizes()[13], all_sizes()[-1]):
        re, im = bench.random_symbol(size, bits=12)
        await bench.load(size, re, im)
        await bench.start(size)
        await RisingEdge(dut.done)
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0
        dut.start.value = 1
        dut.start_size.value = size.index
        await FallingEdge(dut.clk)
        dut.start.value = 0
        _, saturated = await bench.finish(size)
        got_re, got_im = await bench.read_back(size)
        once_re, once_im, once_sat = transform(size, re, im)
        want_re, want_im, twice_sat = transform(size, once_re, once_im)
        assert np.array_equal(got_re, want_re) and np.array_equal(got_im, want_im), (
            f"M_sc {size.msc}: second transform differs")
        assert saturated == int(twice_sat)


@cocotb.test()
async def reset_in_transform(dut):
    """A reset in mid-transform, then a start in the first cycle after it."""
    bench = Bench(dut)
    await bench.setup()
    draw = rng(11)
    choices = all_sizes()
    for trial in range(6):
        size = choices[draw.randrange(len(choices))]
        re, im = bench.random_symbol(size)
        await bench.load(size, re, im)
        await bench.start(size)
        for _ in range(draw.randrange(1, size.butterflies + 40)):
            await FallingEdge(dut.clk)
        # The host port loads the next symbol while the engine is in reset
        size = choices[draw.randrange(len(choices))]
        re, im = bench.random_symbol(size)
        dut.rst_n.value = 0
        await bench.load(size, re, im)
        for _ in range(2):
            await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0 and int(dut.done.value) == 0
        dut.rst_n.value = 1
        dut.start.value = 1
        dut.start_size.value = size.index
        await FallingEdge(dut.clk)
        dut.start.value = 0
        cycles, saturated = await bench.finish(size)
        got_re, got_im = await bench.read_back(size)
        bench.compare(size, re, im, got_re, got_im, saturated, f"after reset {trial}")
        bench.check_cycles(size, cycles)
