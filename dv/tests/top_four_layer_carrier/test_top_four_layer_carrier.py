# =============================================================================
# test_top_four_layer_carrier.py : four layers at the carrier pace, rate 1/3
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block
from tb.perf import (CARRIER_RE_PACE, TARGETS, InputTiming, WriteBackStarts, decoder_cores,
                     record_cycles)

P = 384
LAYERS = 4
ITERATIONS = 8

# Sixteen CBs of 8,424 data bits on base graph 1 at Zc = 384, each at
# E = 25,344 (rate 1/3): 1,056 REs of 64-QAM or 792 of 256-QAM
CB_COUNT = 16
TBS = segmentable_tbs(CB_COUNT * 8424 - 24)
E = 25344
MODULATIONS = {"64-QAM": 3, "256-QAM": 4}
SNR_DB = {"64-QAM": 9.0, "256-QAM": 11.4}
SEEDS = {"64-QAM": 9300, "256-QAM": 9400}

# An RE of four layers is two beats
BEAT_PACE = CARRIER_RE_PACE / 2

# The packet waits for its job's set-up, so that the counts see only the
# decoding. Set-up takes about 400 cycles.
SETTLE_CYCLES = 1000

measured = {}


async def measure(dut, case):
    mod = MODULATIONS[case]
    n_re = CB_COUNT * E // (2 * mod * LAYERS)
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(2_000_000)
    await block.configure()
    cores = await decoder_cores(block)
    measured["cores"] = cores
    block.stream.pace(BEAT_PACE)
    timing = InputTiming(dut, block.monitor)
    write_back = WriteBackStarts(dut, block.monitor)

    job = tb_job(TBS, bg2=0, zc=384, mod=mod, layers=LAYERS, n_re=n_re, iter_max=ITERATIONS,
                 et_en=0, snr_db=SNR_DB[case], ctx=2, seed=SEEDS[case], rnti=0x3600 + mod,
                 n_id=37)
    assert job.tb.c == CB_COUNT, f"C = {job.tb.c}, expected {CB_COUNT}"
    await block.submit([job], send=False)
    await block.wait_fetched()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    await block.send(job)
    await block.wait_completed(1)
    job.extra["retired"] = True
    block.check_all([job])
    await block.check_idle()

    result = job.result
    assert result.params.e0 == result.params.e1 == E, \
        f"E {result.params.e0} and {result.params.e1}, expected {E}"
    assert result.iterations == [ITERATIONS] * CB_COUNT, f"model iterations {result.iterations}"
    dut._log.info("model: %d of %d CBs pass their CRC", sum(cb.crc_ok for cb in result.cbs),
                  CB_COUNT)

    assert timing.beats == 2 * n_re, f"{timing.beats} input beats, expected {2 * n_re}"
    input_cycles = timing.last - timing.first + 1
    latency = record_cycles(block, [job])[0] - timing.last
    stalls = timing.stall_cycles()
    measured[case] = (stalls, latency)
    starts = write_back.cb_starts(job)
    assert None not in starts, f"CBs without a write-back address: {starts}"
    gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
    targets = TARGETS[cores]
    if targets.carrier_stall_cycles is None:
        wanted = f"reported only with {cores} decoder core"
    else:
        wanted = (f"targets {targets.carrier_stall_cycles} stall cycles and "
                  f"{targets.carrier_latency_cycles} cycles")
    dut._log.info("four layers at the carrier pace (%s, rate 1/3, %d CBs, DEC_CORES = %d): "
                  "%d beats over %d cycles, %d input stall cycles (%d before the first beat; "
                  "after it %s), last input beat to record response %d cycles, %s", case,
                  CB_COUNT, cores, timing.beats, input_cycles, stalls, timing.lead,
                  timing.stall_runs(), latency, wanted)
    dut._log.info("CB write-back starts from the first beat: %s; gaps between CBs %s cycles, "
                  "input per CB %.0f cycles", [cycle - timing.first for cycle in starts], gaps,
                  2 * n_re / CB_COUNT * BEAT_PACE)


def judge(dut, case):
    assert case in measured, f"no {case} measurement"
    stalls, latency = measured[case]
    targets = TARGETS[measured["cores"]]
    if targets.carrier_stall_cycles is None:
        dut._log.info("%s: %d input stall cycles and %d cycles of latency, reported only with "
                      "DEC_CORES = %d", case, stalls, latency, measured["cores"])
        return
    misses = []
    if stalls > targets.carrier_stall_cycles:
        misses.append(f"{stalls} input stall cycles, target {targets.carrier_stall_cycles}")
    if latency > targets.carrier_latency_cycles:
        misses.append(f"{latency} cycles from the last input beat to the record, "
                      f"target {targets.carrier_latency_cycles}")
    assert not misses, f"{case}: {'; '.join(misses)}"


@cocotb.test()
async def carrier_64qam_bit_exact(dut):
    """Sixteen CBs at rate 1/3, 64-QAM on four layers, one RE per 3.5 cycles."""
    await measure(dut, "64-QAM")


@cocotb.test()
async def carrier_64qam_target(dut):
    """No input stall and the record within 8,000 cycles, with two decoder cores."""
    judge(dut, "64-QAM")


@cocotb.test()
async def carrier_256qam_bit_exact(dut):
    """Sixteen CBs at rate 1/3, 256-QAM on four layers, one RE per 3.5 cycles."""
    await measure(dut, "256-QAM")


@cocotb.test()
async def carrier_256qam_target(dut):
    """No input stall and the record within 8,000 cycles, with two decoder cores."""
    judge(dut, "256-QAM")
