# =============================================================================
# test_top_throughput.py : decoded payload rate at Zc = 384
# =============================================================================

import os

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block

P = 384
CLOCK_MHZ = 320
TARGET_GBPS = {"high": 2.0, "low": 0.4}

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


async def measure(dut, rate):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(3_000_000)
    await block.configure()
    jobs = throughput_jobs(rate)
    for job in jobs:
        assert job.tb.c == 8
    await block.run(jobs, ahead=TB_COUNT)
    await block.check_idle()
    passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model: %d of %d CBs pass their CRC", sum(passes), len(passes))

    monitor = block.monitor
    last_record = jobs[-1].desc.record_addr & ~0xFF
    assert monitor.first_beat is not None and last_record in monitor.responses
    cycles = monitor.responses[last_record] - monitor.first_beat
    bits = TBS * len(jobs)
    per_cycle = bits / cycles
    gbps = per_cycle * CLOCK_MHZ / 1000
    measured[rate] = gbps
    dut._log.info("throughput (%s rate): %d TBs of %d bits in %d cycles, %.3f bits per cycle, "
                  "%.3f Gb/s at %d MHz, target %.1f Gb/s",
                  rate, len(jobs), TBS, cycles, per_cycle, gbps, CLOCK_MHZ, TARGET_GBPS[rate])


@cocotb.test()
async def rate_090_bit_exact(dut):
    """Four TBs of eight CBs at rate 0.90, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "high")


@cocotb.test()
async def rate_090_target(dut):
    """The rate-0.90 figure against 2.0 Gb/s."""
    assert "high" in measured, "no rate-0.90 measurement"
    assert measured["high"] >= TARGET_GBPS["high"], \
        f"{measured['high']:.3f} Gb/s at rate 0.90, target {TARGET_GBPS['high']} Gb/s"


@cocotb.test()
async def rate_one_third_bit_exact(dut):
    """Four TBs of eight CBs at rate 1/3, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "low")


@cocotb.test()
async def rate_one_third_target(dut):
    """The rate-1/3 figure against 0.4 Gb/s."""
    assert "low" in measured, "no rate-1/3 measurement"
    assert measured["low"] >= TARGET_GBPS["low"], \
        f"{measured['low']:.3f} Gb/s at rate 1/3, target {TARGET_GBPS['low']} Gb/s"
