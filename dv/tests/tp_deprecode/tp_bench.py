# =============================================================================
# tp_bench.py : transform deprecoder jobs, drivers and checks
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from py3gpp.nrSymbolModulate import nrSymbolModulate
from py3gpp.nrTransformPrecode import nrTransformPrecode

from alm_model import tp as tp_model
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import SLOTS, job_tag
from tb.watchdog import ProgressCheck, handshakes

# A transform of the largest size may keep every channel quiet for up to
# 3.5 * 3,240 = 11,340 cycles, so a hang is taken at 15,000.
PROGRESS_LIMIT = 15_000

FLAG_TP_SAT = 1 << 11
SAMPLE_ONE = 8192
CYCLES_PER_POINT = 3.5

MODULATIONS = ("pi/2-BPSK", "QPSK", "16QAM", "64QAM", "256QAM")
BITS_PER_SYMBOL = {"pi/2-BPSK": 1, "QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}

IN_FIELDS = ("job", "count", "sample_i0", "sample_i1", "sample_q0", "sample_q1", "scale0",
             "scale1", "pad", "last")
# Lane 1 of a one-layer output carries nothing the specification fixes
TP_FIELDS = ("job", "count", "sample_i0", "sample_q0", "scale0", "scale1", "pad", "last")


def tp_sizes():
    """The 53 values of M_RB (2^a 3^b 5^c, at most 270) in ascending order."""
    sizes = []
    for m_rb in range(1, 271):
        rest = m_rb
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            sizes.append(m_rb)
    return sizes


SIZES = tp_sizes()
assert len(SIZES) == 53


def tp_size_index(m_rb):
    return SIZES.index(m_rb)


def u16(value):
    return int(value) & 0xFFFF


def signed(beat):
    """A beat with its samples shown as signed values."""
    return {name: value - 0x10000 if name.startswith("sample") and value & 0x8000 else value
            for name, value in beat.items()}


def clip16(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


# =============================================================================
# Reference model
# =============================================================================


def model_deprecode(samples, m_rb, gain):
    """One symbol through the reference model's fixed-point inverse transform.

    samples holds the M_sc REs as complex integers. Returns the M_sc output
    samples as complex integers in order of i and whether any value saturated.
    """
    re = np.real(samples).astype(np.int64)[None, :]
    im = np.imag(samples).astype(np.int64)[None, :]
    out_re, out_im, flags = tp_model.deprecode(re, im, [gain], 12 * m_rb)
    return out_re[0] + 1j * out_im[0], bool(flags[0])


# =============================================================================
# Symbols
# =============================================================================


def random_symbol(draw, m_sc, rms=SAMPLE_ONE / np.sqrt(2)):
    """Gaussian REs with the given RMS per component, by default that of a
    unit-power constellation."""
    real = [draw.gauss(0.0, rms) for _ in range(m_sc)]
    imag = [draw.gauss(0.0, rms) for _ in range(m_sc)]
    return clip16(real) + 1j * clip16(imag)


def full_scale_symbol(draw, m_sc):
    """REs drawn uniformly over the whole 16-bit range."""
    real = [draw.randint(-32768, 32767) for _ in range(m_sc)]
    imag = [draw.randint(-32768, 32767) for _ in range(m_sc)]
    return np.array(real, dtype=np.int64) + 1j * np.array(imag, dtype=np.int64)


def py3gpp_symbol(draw, m_rb, modulation):
    """Modulation symbols of random bits, transform precoded by py3gpp."""
    m_sc = 12 * m_rb
    bits = np.array([draw.getrandbits(1) for _ in range(m_sc * BITS_PER_SYMBOL[modulation])])
    points = nrTransformPrecode(nrSymbolModulate(bits, modulation), m_rb) * SAMPLE_ONE
    return clip16(points.real) + 1j * clip16(points.imag)


# =============================================================================
# Jobs
# =============================================================================


class Job:
    """The input beats of one job and the output the specification gives."""

    def __init__(self, number, tp, m_rb=0):
        self.number = number
        self.tag = job_tag(number)
        self.tp = tp
        self.m_rb = m_rb
        self.m_sc = 12 * m_rb
        self.beats = []
        self.expected = []
        self.saturated = False
        self.symbol_saturated = []

    @property
    def fields(self):
        return TP_FIELDS if self.tp else IN_FIELDS


def tp_job(number, m_rb, symbols, draw, scales=None, gains=None, cut=None):
    """A transform-precoded job of whole symbols.

    Every RE but the last of a symbol carries random TUSER, and the last one
    the symbol's scale and gain. REs from index cut on are padding, with
    random samples, as the layer demapper marks the REs of a short packet.
    """
    job = Job(number, True, m_rb)
    m_sc = job.m_sc
    count = len(symbols)
    scales = scales if scales is not None else [draw.randint(1, 255) for _ in range(count)]
    gains = gains if gains is not None else [draw.randint(32, 128) for _ in range(count)]
    total = count * m_sc
    cut = total if cut is None else cut
    for s, symbol in enumerate(symbols):
        assert len(symbol) == m_sc
        padded = (s + 1) * m_sc > cut
        for k, value in enumerate(symbol):
            index = s * m_sc + k
            is_last_re = k == m_sc - 1
            pad = index >= cut
            job.beats.append({
                "job": job.tag, "count": 1,
                "sample_i0": u16(value.real), "sample_q0": u16(value.imag),
                "sample_i1": draw.getrandbits(16), "sample_q1": draw.getrandbits(16),
                "scale0": scales[s] if is_last_re else draw.getrandbits(8),
                "scale1": gains[s] if is_last_re else draw.getrandbits(8),
                "pad": int(pad), "last": int(index == total - 1),
            })
        if padded:
            out = np.zeros(m_sc, dtype=complex)
            scale = 0
            job.symbol_saturated.append(False)
        else:
            out, saturated = model_deprecode(symbol, m_rb, gains[s])
            assert len(out) == m_sc
            scale = scales[s]
            job.symbol_saturated.append(saturated)
            job.saturated |= saturated
        for i, value in enumerate(out):
            job.expected.append({
                "job": job.tag, "count": 1,
                "sample_i0": u16(value.real), "sample_q0": u16(value.imag),
                "scale0": scale, "scale1": 0, "pad": int(padded),
                "last": int(s == count - 1 and i == m_sc - 1),
            })
    return job


def plain_job(number, n_re, draw, layers=None, cut=None):
    """A job without transform precoding: every field of every beat is random."""
    job = Job(number, False)
    cut = n_re if cut is None else cut
    for index in range(n_re):
        count = layers or draw.choice((1, 2))
        beat = {name: draw.getrandbits(16) for name in ("sample_i0", "sample_i1", "sample_q0",
                                                          "sample_q1")}
        beat.update(job=job.tag, count=count, scale0=draw.getrandbits(8),
                    scale1=draw.getrandbits(8), pad=int(index >= cut),
                    last=int(index == n_re - 1))
        job.beats.append(beat)
    job.expected = [dict(beat) for beat in job.beats]
    return job


# =============================================================================
# Drivers
# =============================================================================


class Cycles:
    """Counts falling edges, the phase at which the drivers act."""

    def __init__(self, clock):
        self.clock = clock
        self.now = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.clock)
            self.now += 1


class Source:
    """Drives the symbol input; records the cycle each beat is taken."""

    def __init__(self, dut, cycles, draw):
        self.dut = dut
        self.cycles = cycles
        self.draw = draw
        self.signals = {name: getattr(dut, f"in_{name}") for name in IN_FIELDS}
        self.gap = 0.0
        self.taken = []

    def idle(self):
        self.dut.in_valid.value = 0
        for signal in self.signals.values():
            signal.value = 0

    async def send(self, beats, first_at_once=False):
        """Offer the beats in order. The first is set up at once when
        first_at_once is given, without waiting for a falling edge."""
        for number, beat in enumerate(beats):
            if not (first_at_once and number == 0):
                await FallingEdge(self.dut.clk)
                while self.draw.random() < self.gap:
                    self.dut.in_valid.value = 0
                    await FallingEdge(self.dut.clk)
            for name, value in beat.items():
                self.signals[name].value = value
            self.dut.in_valid.value = 1
            await ReadOnly()
            while not int(self.dut.in_ready.value):
                await FallingEdge(self.dut.clk)
                await ReadOnly()
            self.taken.append(self.cycles.now)
        await FallingEdge(self.dut.clk)
        self.dut.in_valid.value = 0


class Sink:
    """Takes output beats with random ready; records each with its cycle."""

    def __init__(self, dut, cycles, draw):
        self.dut = dut
        self.cycles = cycles
        self.draw = draw
        self.signals = {name: getattr(dut, f"out_{name}") for name in IN_FIELDS}
        self.stall = 0.0
        self.beats = []
        self.taken = []
        self.task = None

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            ready = self.draw.random() >= self.stall
            self.dut.out_ready.value = int(ready)
            await ReadOnly()
            if ready and int(self.dut.out_valid.value):
                self.beats.append({name: int(s.value) for name, s in self.signals.items()})
                self.taken.append(self.cycles.now)

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.dut.out_ready.value = 0


class FlagMonitor:
    """Records every flag pulse as (job tag, flags)."""

    def __init__(self, dut):
        self.dut = dut
        self.pulses = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.flag_valid.value):
                self.pulses.append((int(self.dut.flag_job.value), int(self.dut.flag_flags.value)))


# =============================================================================
# Bench
# =============================================================================


class Bench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.draw = rng(salt)
        self.number = 0
        self.log = dut._log

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.cycles = Cycles(dut.clk)
        self.source = Source(dut, self.cycles, self.draw)
        self.sink = Sink(dut, self.cycles, self.draw)
        self.source.idle()
        self.slot_idle()
        dut.out_ready.value = 0
        await self.reset()
        self.flags = FlagMonitor(dut)
        self.sink.start()
        channels = handshakes(dut, "in_", "out_") + [(dut.flag_valid,)]
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=self.log).start()

    def slot_idle(self):
        for name in ("slot_write", "slot_index", "slot_tp_en", "slot_tp_size", "slot_tp_mrb"):
            getattr(self.dut, name).value = 0

    async def reset(self, cycles=4):
        """Reset, checking that every valid and ready output is low from the
        first edge of the reset on. The job numbering starts again after it."""
        dut = self.dut
        watch = cocotb.start_soon(self._low_in_reset())
        await reset(dut.clk, dut.rst_n, cycles)
        watch.cancel()
        self.number = 0

    async def _low_in_reset(self):
        await FallingEdge(self.dut.clk)
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.rst_n.value):
                continue
            for name in ("in_ready", "out_valid", "flag_valid"):
                assert int(getattr(self.dut, name).value) == 0, f"{name} high in reset"

    # Jobs

    def next_number(self):
        number = self.number
        self.number += 1
        return number

    def tp(self, m_rb, symbols, **options):
        return tp_job(self.next_number(), m_rb, symbols, self.draw, **options)

    def tp_random(self, m_rb, count=1, rms=SAMPLE_ONE / np.sqrt(2), **options):
        symbols = [random_symbol(self.draw, 12 * m_rb, rms) for _ in range(count)]
        return self.tp(m_rb, symbols, **options)

    def plain(self, n_re, **options):
        return plain_job(self.next_number(), n_re, self.draw, **options)

    async def load(self, jobs):
        dut = self.dut
        for job in jobs:
            await FallingEdge(dut.clk)
            dut.slot_write.value = 1
            dut.slot_index.value = job.number % SLOTS
            dut.slot_tp_en.value = int(job.tp)
            dut.slot_tp_size.value = tp_size_index(job.m_rb) if job.tp else 0
            dut.slot_tp_mrb.value = job.m_rb
        await FallingEdge(dut.clk)
        dut.slot_write.value = 0

    async def run(self, jobs, gap=0.0, stall=0.0, first_at_once=False):
        """Send the jobs back to back and check the output and the flags.

        Returns, for each job, the cycles its beats were taken at the input
        and at the output.
        """
        assert len(jobs) <= SLOTS, "a batch holds at most one job per slot"
        if not first_at_once:
            await self.load(jobs)
        self.source.gap = gap
        self.sink.stall = stall
        self.sink.beats.clear()
        self.sink.taken.clear()
        self.source.taken.clear()
        self.flags.pulses.clear()
        expected = [beat for job in jobs for beat in job.expected]
        await self.source.send([beat for job in jobs for beat in job.beats], first_at_once)
        while len(self.sink.beats) < len(expected):
            await FallingEdge(self.dut.clk)
        # room for a late flag pulse and any beat too many
        await ClockCycles(self.dut.clk, 64)
        self.check(jobs)
        return self.timings(jobs)

    def check(self, jobs):
        seen = self.sink.beats
        total = sum(len(job.expected) for job in jobs)
        assert len(seen) == total, f"{len(seen)} output beats, {total} expected"
        position = 0
        for job in jobs:
            kind = f"M_RB {job.m_rb}" if job.tp else "plain"
            for index, want in enumerate(job.expected):
                got = {name: seen[position][name] for name in job.fields}
                want = {name: want[name] for name in job.fields}
                assert got == want, (f"job {job.number} ({kind}) beat {index}: {signed(got)}, "
                                     f"expected {signed(want)}")
                position += 1
        self.check_flags(jobs)

    def check_flags(self, jobs):
        tags = {job.tag: job for job in jobs}
        counted = {}
        raised = set()
        for tag, flags in self.flags.pulses:
            assert tag in tags, f"flag pulse for job tag {tag}, which is not in flight"
            assert flags & ~FLAG_TP_SAT == 0, f"job tag {tag}: flags {flags:#06x} beside TP_SAT"
            counted[tag] = counted.get(tag, 0) + 1
            if flags & FLAG_TP_SAT:
                raised.add(tag)
        for job in jobs:
            pulses = counted.get(job.tag, 0)
            assert pulses <= 1, f"job {job.number}: {pulses} flag pulses"
            seen = "raised" if job.tag in raised else "not raised"
            want = "saturated" if job.saturated else "no saturation"
            assert (job.tag in raised) == job.saturated, \
                f"job {job.number}: TP_SAT {seen}, the model says {want}"

    def timings(self, jobs):
        spans = []
        beat_in = beat_out = 0
        for job in jobs:
            spans.append((self.source.taken[beat_in:beat_in + len(job.beats)],
                          self.sink.taken[beat_out:beat_out + len(job.expected)]))
            beat_in += len(job.beats)
            beat_out += len(job.expected)
        return spans


# =============================================================================
# Size sweep
# =============================================================================


async def sweep(bench, sizes, modulations):
    """One job per size, engine idle at its start, input at full rate and
    output always ready: a random symbol, then one py3gpp symbol per
    modulation. Returns (M_RB, latency, longest spacing) per size."""
    rows = []
    for m_rb in sizes:
        symbols = [random_symbol(bench.draw, 12 * m_rb)]
        symbols += [py3gpp_symbol(bench.draw, m_rb, modulation) for modulation in modulations]
        job = bench.tp(m_rb, symbols)
        (taken_in, taken_out), = await bench.run([job])
        m_sc = 12 * m_rb
        latency = taken_out[0] - taken_in[m_sc - 1]
        spacing = max((taken_out[(s + 1) * m_sc] - taken_out[s * m_sc]
                       for s in range(len(symbols) - 1)), default=0)
        rows.append((m_rb, latency, spacing))
        bench.number = 0
    return rows


def report_timing(bench, rows, latency_bound=False):
    """Print the measured cycles per size and fail on a transform period above
    3.5 M_sc, and with latency_bound also on a latency above it."""
    bench.log.info("transform cycles, last RE in to first sample out (engine idle), "
                   "and longest first-sample spacing at full input rate")
    bench.log.info("%6s %6s %8s %8s %8s %6s", "M_RB", "M_sc", "latency", "spacing", "bound",
                   "ratio")
    over = []
    for m_rb, latency, spacing in rows:
        m_sc = 12 * m_rb
        bound = CYCLES_PER_POINT * m_sc
        bench.log.info("%6d %6d %8d %8d %8.1f %6.2f", m_rb, m_sc, latency, spacing, bound,
                       max(latency, spacing) / m_sc)
        if spacing > bound:
            over.append(f"M_RB {m_rb}: symbols {spacing} cycles apart against {bound:.1f}")
        if latency_bound and latency > bound:
            over.append(f"M_RB {m_rb}: {latency} cycles from last RE to first sample against "
                        f"{bound:.1f}")
    assert not over, "transform over 3.5 M_sc cycles: " + "; ".join(over)
