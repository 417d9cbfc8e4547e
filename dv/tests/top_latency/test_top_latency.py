# =============================================================================
# test_top_latency.py : last input to last record at Zc = 384
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block
from tb.perf import CARRIER_RE_PACE, TARGETS, InputTiming, decoder_cores, record_cycles

P = 384

# TBS of four CBs of 8,424 data bits each, on base graph 1 at Zc = 384
TBS = segmentable_tbs(4 * 8424 - 24)
CB_COUNT = 4
ITERATIONS = 8

# 16-QAM on two layers: E = 25,344 per CB, rate 1/3
N_RE = CB_COUNT * 25344 // (4 * 2)

# Near the decoding threshold, so the payload depends on all eight iterations
SNR_DB = 4.0

measured = {}


async def measure(dut, case, pace, seed):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(1_000_000)
    await block.configure()
    cores = await decoder_cores(block)
    measured["cores"] = cores
    block.stream.pace(pace)
    timing = InputTiming(dut, block.monitor)

    job = tb_job(TBS, bg2=0, zc=384, mod=2, layers=2, n_re=N_RE, iter_max=ITERATIONS, et_en=0,
                 snr_db=SNR_DB, ctx=1, seed=seed, rnti=0x3100, n_id=29)
    assert job.tb.c == CB_COUNT
    await block.run([job], ahead=1)
    await block.check_idle()

    # eight iterations in the model, and the records' counts match it bit-exact
    result = job.result
    assert result.params.e0 == result.params.e1 == 25344, \
        f"E {result.params.e0} and {result.params.e1}, expected 25,344"
    assert result.iterations == [ITERATIONS] * CB_COUNT, f"model iterations {result.iterations}"
    passes = sum(cb.crc_ok for cb in result.cbs)
    dut._log.info("model: %d of %d CBs pass their CRC", passes, CB_COUNT)

    assert timing.beats == N_RE, f"{timing.beats} input beats, expected {N_RE}"
    input_cycles = timing.last - timing.first
    cycles = record_cycles(block, [job])[0] - timing.last
    measured[case] = cycles
    dut._log.info("latency (%s, DEC_CORES = %d): input over %d cycles, %d stall cycles before "
                  "the first beat and %d after it, last input beat to record response %d cycles, "
                  "target %d cycles at carrier pace", case, cores, input_cycles, timing.lead,
                  len(timing.stalls), cycles, TARGETS[cores].latency_cycles)


@cocotb.test()
async def carrier_pace_bit_exact(dut):
    """One TB of four CBs at rate 1/3, input at one RE per 3.5 cycles."""
    await measure(dut, "carrier pace", CARRIER_RE_PACE, 9100)


@cocotb.test()
async def carrier_pace_target(dut):
    """The carrier-pace figure against the target of the build's decoder cores."""
    assert "carrier pace" in measured, "no carrier-pace measurement"
    wanted = TARGETS[measured["cores"]].latency_cycles
    assert measured["carrier pace"] <= wanted, \
        f"{measured['carrier pace']} cycles at carrier pace, target {wanted} cycles"


@cocotb.test()
async def full_rate_bit_exact(dut):
    """The same TB with input at one beat per cycle, reported only."""
    await measure(dut, "full rate", 1.0, 9100)
    dut._log.info("full-rate figure %d cycles beside the %d-cycle target, not checked against it",
                  measured["full rate"], TARGETS[measured["cores"]].latency_cycles)
