# =============================================================================
# test_top_four_layer_perf.py : throughput and latency on three and four layers
# =============================================================================

import os

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block
from tb.perf import (CARRIER_RE_PACE, CLOCK_MHZ, TARGETS, InputTiming, decoder_cores, gbps,
                     record_cycles)

P = 384

# Throughput: TBS of eight CBs of 8,424 data bits each, on base graph 1
TBS = segmentable_tbs(8 * 8424 - 24)
TB_COUNT = int(os.environ.get("ALM_PERF_TBS", "4"))

# 256-QAM near rate 0.9 with E a multiple of NL Qm: 9,384 on three layers
# (391 REs, 782 beats) and 9,408 on four (294 REs, 588 beats)
E_PER_LAYERS = {3: 9384, 4: 9408}
SNR_DB = (24.2, 24.6, 25.0, 25.4)

# Latency: four CBs of 25,344 LLRs, 64-QAM on four layers (1,056 REs per CB)
LATENCY_TBS = segmentable_tbs(4 * 8424 - 24)
LATENCY_CBS = 4
LATENCY_N_RE = LATENCY_CBS * 25344 // (6 * 4)
LATENCY_SNR_DB = 9.0

# An RE of four layers is two beats
CARRIER_BEAT_PACE = CARRIER_RE_PACE / 2

measured = {}


# =============================================================================
# Throughput
# =============================================================================

def throughput_jobs(layers):
    n_re = 8 * (E_PER_LAYERS[layers] // (8 * layers))
    return [tb_job(TBS, bg2=0, zc=384, mod=4, layers=layers, n_re=n_re, iter_max=8, et_en=0,
                   snr_db=SNR_DB[number % len(SNR_DB)], ctx=number, seed=7900 + 10 * layers + number,
                   rnti=0x3400 + number, n_id=number * 13)
            for number in range(TB_COUNT)]


def target(cores, layers):
    targets = TARGETS[cores]
    return targets.rate_090_gbps if layers == 4 else targets.rate_090_three_layers_gbps


async def measure_throughput(dut, layers):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(3_000_000)
    await block.configure()
    cores = await decoder_cores(block)
    measured["cores"] = cores
    timing = InputTiming(dut, block.monitor)
    jobs = throughput_jobs(layers)
    for job in jobs:
        assert job.tb.c == 8
    await block.run(jobs, ahead=TB_COUNT)
    await block.check_idle()
    for job in jobs:
        params = job.result.params
        assert params.e0 == params.e1 == E_PER_LAYERS[layers], f"E {params.e0}, {params.e1}"
    passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model: %d of %d CBs pass their CRC", sum(passes), len(passes))

    monitor = block.monitor
    assert monitor.first_beat is not None
    records = record_cycles(block, jobs)
    cycles = records[-1] - monitor.first_beat
    measured[layers] = gbps(TBS * len(jobs), cycles)
    beside = f", reported beside {TARGETS[cores].rate_090_gbps:.1f} Gb/s" \
        if target(cores, layers) != TARGETS[cores].rate_090_gbps else ""
    dut._log.info("throughput (%d layers, 256-QAM, E = %d, DEC_CORES = %d): %d TBs of %d bits "
                  "in %d cycles, %.3f bits per cycle, %.3f Gb/s at %d MHz, target %.1f Gb/s%s",
                  layers, E_PER_LAYERS[layers], cores, len(jobs), TBS, cycles,
                  TBS * len(jobs) / cycles, measured[layers], CLOCK_MHZ, target(cores, layers),
                  beside)
    dut._log.info("input: %d beats from cycle %d to %d, %.3f beats per cycle, %d stall cycles "
                  "after the first beat; records at %s cycles from the first beat",
                  timing.beats, timing.first, timing.last, timing.busy(), len(timing.stalls),
                  [cycle - monitor.first_beat for cycle in records])


def judge(layers):
    assert layers in measured, f"no {layers}-layer measurement"
    cores = measured["cores"]
    wanted = target(cores, layers)
    assert measured[layers] >= wanted, \
        f"{measured[layers]:.3f} Gb/s with DEC_CORES = {cores}, target {wanted} Gb/s"


@cocotb.test()
async def four_layers_rate_090_bit_exact(dut):
    """Four TBs of eight CBs, 256-QAM on four layers, E = 9,408, 200-cycle memory."""
    await measure_throughput(dut, 4)


@cocotb.test()
async def four_layers_rate_090_target(dut):
    """The four-layer figure against the target of the build's decoder cores."""
    judge(4)


# =============================================================================
# Latency
# =============================================================================


@cocotb.test()
async def four_layers_64qam_latency_at_carrier_pace(dut):
    """Four CBs at rate 1/3, 64-QAM on four layers, one RE per 3.5 cycles, reported only."""
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(1_000_000)
    await block.configure()
    cores = await decoder_cores(block)
    block.stream.pace(CARRIER_BEAT_PACE)
    timing = InputTiming(dut, block.monitor)

    job = tb_job(LATENCY_TBS, bg2=0, zc=384, mod=3, layers=4, n_re=LATENCY_N_RE, iter_max=8,
                 et_en=0, snr_db=LATENCY_SNR_DB, ctx=1, seed=9200, rnti=0x3500, n_id=31)
    assert job.tb.c == LATENCY_CBS
    await block.run([job], ahead=1)
    await block.check_idle()
    result = job.result
    assert result.params.e0 == result.params.e1 == 25344, \
        f"E {result.params.e0} and {result.params.e1}, expected 25,344"
    assert result.iterations == [8] * LATENCY_CBS, f"model iterations {result.iterations}"
    dut._log.info("model: %d of %d CBs pass their CRC", sum(cb.crc_ok for cb in result.cbs),
                  LATENCY_CBS)

    assert timing.beats == 2 * LATENCY_N_RE, \
        f"{timing.beats} input beats, expected {2 * LATENCY_N_RE}"
    input_cycles = timing.last - timing.first
    cycles = record_cycles(block, [job])[0] - timing.last
    dut._log.info("latency (four layers, 64-QAM, rate 1/3, carrier pace, DEC_CORES = %d): "
                  "input over %d cycles, %d stall cycles before the first beat and %d after it, "
                  "last input beat to record response %d cycles, beside the %d-cycle target of "
                  "the two-layer 16-QAM case, not checked against it", cores, input_cycles,
                  timing.lead, len(timing.stalls), cycles, TARGETS[cores].latency_cycles)


# =============================================================================
# Throughput on three layers
# =============================================================================

@cocotb.test()
async def three_layers_rate_090_bit_exact(dut):
    """Four TBs of eight CBs, 256-QAM on three layers, E = 9,384, 200-cycle memory."""
    await measure_throughput(dut, 3)


@cocotb.test()
async def three_layers_rate_090_target(dut):
    """The three-layer figure against 2.0 Gb/s, the target of both builds."""
    judge(3)
