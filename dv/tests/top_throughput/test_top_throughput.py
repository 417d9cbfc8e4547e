# =============================================================================
# test_top_throughput.py : decoded payload rate at Zc = 384
# =============================================================================

import os

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block
from tb.perf import CLOCK_MHZ, TARGETS, InputTiming, decoder_cores, gbps, record_cycles

P = 384

# TBS of eight CBs of 8,424 data bits each, on base graph 1 at Zc = 384
TBS = segmentable_tbs(8 * 8424 - 24)
TB_COUNT = int(os.environ.get("ALM_PERF_TBS", "4"))

# 256-QAM on two layers: E = 9,392 (rate 0.90) and 25,344 (rate 1/3) per CB
N_RE = {"high": 9392 * 8 // 16, "low": 25344 * 8 // 16}

# The SNRs lie across the decoding threshold. A CB that does not converge
# leaves a payload that depends on every row of all eight iterations, which a
# noiseless TB would not show.
SNR_DB = {"high": (24.2, 24.6, 25.0, 25.4), "low": (10.8, 11.1, 11.4, 11.7)}

measured = {}


def throughput_jobs(rate):
    snrs = SNR_DB[rate]
    return [tb_job(TBS, bg2=0, zc=384, mod=4, layers=2, n_re=N_RE[rate], iter_max=8, et_en=0,
                   snr_db=snrs[number % len(snrs)], ctx=number, seed=7000 + number,
                   rnti=0x3000 + number, n_id=number * 11)
            for number in range(TB_COUNT)]


def target(cores, rate):
    targets = TARGETS[cores]
    return targets.rate_090_gbps if rate == "high" else targets.rate_one_third_gbps


async def measure(dut, rate):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(3_000_000)
    await block.configure()
    cores = await decoder_cores(block)
    measured["cores"] = cores
    timing = InputTiming(dut, block.monitor)
    jobs = throughput_jobs(rate)
    for job in jobs:
        assert job.tb.c == 8
    await block.run(jobs, ahead=TB_COUNT)
    await block.check_idle()
    passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model: %d of %d CBs pass their CRC", sum(passes), len(passes))

    monitor = block.monitor
    assert monitor.first_beat is not None
    records = record_cycles(block, jobs)
    cycles = records[-1] - monitor.first_beat
    bits = TBS * len(jobs)
    measured[rate] = gbps(bits, cycles)
    dut._log.info("throughput (%s rate, DEC_CORES = %d): %d TBs of %d bits in %d cycles, "
                  "%.3f bits per cycle, %.3f Gb/s at %d MHz, target %.1f Gb/s",
                  rate, cores, len(jobs), TBS, cycles, bits / cycles, measured[rate], CLOCK_MHZ,
                  target(cores, rate))
    dut._log.info("input: %d beats from cycle %d to %d, %.3f beats per cycle, %d stall cycles "
                  "after the first beat; records at %s cycles from the first beat",
                  timing.beats, timing.first, timing.last, timing.busy(), len(timing.stalls),
                  [cycle - monitor.first_beat for cycle in records])


def judge(rate):
    assert rate in measured, f"no {rate}-rate measurement"
    cores = measured["cores"]
    wanted = target(cores, rate)
    assert measured[rate] >= wanted, \
        f"{measured[rate]:.3f} Gb/s with DEC_CORES = {cores}, target {wanted} Gb/s"


@cocotb.test()
async def rate_090_bit_exact(dut):
    """Four TBs of eight CBs at rate 0.90, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "high")


@cocotb.test()
async def rate_090_target(dut):
    """The rate-0.90 figure against the target of the build's decoder cores."""
    judge("high")


@cocotb.test()
async def rate_one_third_bit_exact(dut):
    """Four TBs of eight CBs at rate 1/3, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "low")


@cocotb.test()
async def rate_one_third_target(dut):
    """The rate-1/3 figure against the target of the build's decoder cores."""
    judge("low")
