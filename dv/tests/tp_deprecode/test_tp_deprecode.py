# =============================================================================
# test_tp_deprecode.py : transform deprecoder against the reference model
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tp_deprecode.tp_bench import (CYCLES_PER_POINT, MODULATIONS, SAMPLE_ONE, SIZES, Bench,
                                   full_scale_symbol, random_symbol, report_timing, sweep)

# =============================================================================
# Sizes and timing
# =============================================================================


@cocotb.test()
async def sizes_bit_exact_and_timed(dut):
    """Every one of the 53 sizes, bit-exact on a random symbol and on a py3gpp
    symbol whose modulation turns with the size. The symbols of each size
    follow each other at full input rate, and their first samples must be at
    most 3.5 M_sc cycles apart."""
    bench = Bench(dut, 1)
    await bench.start()
    rows = []
    for number, m_rb in enumerate(SIZES):
        rows += await sweep(bench, [m_rb], [MODULATIONS[number % len(MODULATIONS)]])
    report_timing(bench, rows)


@cocotb.test()
async def every_modulation(dut):
    """py3gpp symbols of every modulation and pi/2-BPSK at sizes that use
    every radix and the largest one."""
    bench = Bench(dut, 2)
    await bench.start()
    await sweep(bench, [1, 2, 5, 16, 25, 27, 270], MODULATIONS)


@cocotb.test()
async def carrier_pace_never_waits(dut):
    """Input at one RE per 3.5 cycles is never held, at the smallest sizes
    and the largest, over several symbols."""
    bench = Bench(dut, 3)
    await bench.start()
    for m_rb, count in ((1, 12), (2, 8), (3, 6), (5, 4), (27, 3), (270, 2)):
        job = bench.tp_random(m_rb, count)
        await bench.load([job])
        task = cocotb.start_soon(paced(bench, job.beats))
        held = await task
        while len(bench.sink.beats) < len(job.expected):
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 64)
        bench.check([job])
        assert held == 0, f"M_RB {m_rb}: {held} cycles of input held at the carrier pace"
        bench.sink.beats.clear()
        bench.sink.taken.clear()
        bench.flags.pulses.clear()
        bench.number = 0


async def paced(bench, beats):
    """Offer beat n at cycle floor(3.5 n) from the start; count cycles held."""
    dut = bench.dut
    source = bench.source
    held = 0
    start = bench.cycles.now + 1
    for number, beat in enumerate(beats):
        while bench.cycles.now < start + int(number * CYCLES_PER_POINT):
            await FallingEdge(dut.clk)
            dut.in_valid.value = 0
        for name, value in beat.items():
            source.signals[name].value = value
        dut.in_valid.value = 1
        await ReadOnly()
        while not int(dut.in_ready.value):
            held += 1
            await FallingEdge(dut.clk)
            await ReadOnly()
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
    return held


# =============================================================================
# Saturation
# =============================================================================


@cocotb.test()
async def saturation_flag(dut):
    """TP_SAT for exactly the jobs in which the model saturates: a constant
    symbol whose energy lands on one output, full-scale random REs, a gain
    of 255, and plain symbols between them that must leave no flag. A
    saturating symbol that is padded raises nothing."""
    bench = Bench(dut, 4)
    await bench.start()
    draw = bench.draw
    for m_rb in (1, 3, 25, 100):
        m_sc = 12 * m_rb
        constant = np.full(m_sc, 20000 + 0j) + 1j * np.full(m_sc, -20000)
        jobs = [
            bench.tp(m_rb, [constant], gains=[64]),
            bench.tp_random(m_rb, 1, rms=SAMPLE_ONE / 2, gains=[64]),
            bench.tp(m_rb, [full_scale_symbol(draw, m_sc)]),
            bench.tp_random(m_rb, 2, gains=[255, 255]),
            bench.tp_random(m_rb, 1, rms=SAMPLE_ONE / 2, gains=[64]),
            bench.tp(m_rb, [random_symbol(draw, m_sc, SAMPLE_ONE / 2), constant],
                     gains=[64, 64], cut=m_sc + m_sc // 2),
        ]
        assert jobs[0].saturated, "the model does not saturate on a constant symbol"
        assert not jobs[-1].saturated
        await bench.run(jobs)
        bench.number = 0


# =============================================================================
# Streams
# =============================================================================


def mixed_jobs(bench, count):
    """TP jobs of mixed sizes and symbol counts with plain jobs between."""
    draw = bench.draw
    jobs = []
    for _ in range(count):
        if draw.random() < 0.3:
            jobs.append(bench.plain(draw.randint(1, 40)))
        else:
            m_rb = draw.choice([m for m in SIZES if m <= 40] + [75, 135])
            jobs.append(bench.tp_random(m_rb, draw.randint(1, 3)))
    return jobs


@cocotb.test()
async def mixed_sizes_back_to_back(dut):
    """Back-to-back symbols of mixed sizes across jobs, plain jobs of one
    and two layers between them, input at full rate and output ready."""
    bench = Bench(dut, 5)
    await bench.start()
    for _ in range(4):
        await bench.run(mixed_jobs(bench, 8))


@cocotb.test()
async def gaps_and_backpressure(dut):
    """Random input gaps and output backpressure, light and heavy."""
    bench = Bench(dut, 6)
    await bench.start()
    for gap, stall in ((0.3, 0.3), (0.0, 0.7), (0.7, 0.0), (0.5, 0.9)):
        await bench.run(mixed_jobs(bench, 6), gap=gap, stall=stall)


@cocotb.test()
async def bypass_order(dut):
    """A plain job behind a TP job leaves only after the TP job's last
    sample, and a plain job ahead of a TP job passes on the one-register
    bypass, one cycle from input to output."""
    bench = Bench(dut, 7)
    await bench.start()
    for m_rb in (1, 27, 270):
        jobs = [bench.tp_random(m_rb, 2), bench.plain(30), bench.plain(5, layers=2)]
        (_, tp_out), (plain_in, plain_out), _ = await bench.run(jobs)
        assert plain_out[0] > tp_out[-1], "plain beat left before the TP job's last sample"

        jobs = [bench.plain(20, layers=1), bench.plain(10), bench.tp_random(m_rb, 1)]
        (plain_in, plain_out), _, (tp_in, tp_out) = await bench.run(jobs)
        delays = {out - taken for taken, out in zip(plain_in, plain_out)}
        assert delays == {1}, f"bypass took {sorted(delays)} cycles, one expected"
        bench.number = 0


@cocotb.test()
async def short_packet(dut):
    """A packet that ends inside a symbol: that symbol and every later one
    give zero samples with scale 0 and pad set, earlier ones are
    transformed, and the job after it is unaffected."""
    bench = Bench(dut, 8)
    await bench.start()
    for m_rb in (1, 4, 27):
        m_sc = 12 * m_rb
        for cut in (1, m_sc - 1, m_sc + m_sc // 3, 2 * m_sc - 1):
            jobs = [bench.tp_random(m_rb, 3, cut=cut), bench.tp_random(m_rb, 1),
                    bench.plain(7, cut=3)]
            await bench.run(jobs, gap=0.2, stall=0.2)
        bench.number = 0


@cocotb.test()
async def scale_and_gain_from_last_re(dut):
    """The scale and gain of a symbol come from its last RE alone. The same
    samples with other TUSER on every other RE give the same output beats,
    compared with each other as well as with the model."""
    bench = Bench(dut, 9)
    await bench.start()
    for m_rb in (1, 6, 45):
        m_sc = 12 * m_rb
        symbols = [random_symbol(bench.draw, m_sc) for _ in range(2)]
        scales, gains = [17, 230], [40, 100]
        first = bench.tp(m_rb, symbols, scales=scales, gains=gains)
        second = bench.tp(m_rb, symbols, scales=scales, gains=gains)
        assert any(a["scale0"] != b["scale0"] for a, b in zip(first.beats, second.beats))
        await bench.run([first, second])
        seen = bench.sink.beats
        half = len(first.expected)
        for a, b in zip(seen[:half], seen[half:]):
            a = {k: v for k, v in a.items() if k not in ("job", "sample_i1", "sample_q1")}
            b = {k: v for k, v in b.items() if k not in ("job", "sample_i1", "sample_q1")}
            assert a == b, f"other REs' TUSER changed the output: {a} against {b}"
        assert {beat["scale0"] for beat in seen[:m_sc]} == {17}
        bench.number = 0


# =============================================================================
# Reset
# =============================================================================


@cocotb.test()
async def reset_mid_transform(dut):
    """Reset while a symbol is in the transform and another is queued: no
    beat or flag of the old jobs leaves, every valid and ready output is low
    in reset, and a job whose first beat is offered in the first cycle after
    reset comes through whole."""
    bench = Bench(dut, 10)
    await bench.start()
    for m_rb in (270, 5):
        old = [bench.tp_random(m_rb, 2), bench.plain(4)]
        await bench.load(old)
        task = cocotb.start_soon(bench.source.send([beat for job in old for beat in job.beats]))
        m_sc = 12 * m_rb
        while len(bench.source.taken) < m_sc + 2:
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, m_sc // 2)
        task.cancel()
        bench.source.idle()

        # the next jobs are loaded while the block is in reset, so that no
        # slot changes under a job in flight
        bench.number = 0
        jobs = [bench.tp_random(12, 1), bench.plain(6), bench.tp_random(1, 2)]
        in_reset = cocotb.start_soon(bench.reset(cycles=8))
        await ClockCycles(dut.clk, 2)
        await bench.load(jobs)
        await in_reset
        bench.number = len(jobs)
        await bench.run(jobs, first_at_once=True)
        bench.number = 0
