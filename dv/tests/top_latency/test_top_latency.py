# =============================================================================
# test_top_latency.py : last input to last record at Zc = 384
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block

P = 384
TARGET_CYCLES = 8000

# One carrier of 3,276 subcarriers at 28,000 symbols per second, at 320 MHz
CARRIER_PACE = 3.5

# TBS of four CBs of 8,424 data bits each, on base graph 1 at Zc = 384
TBS = segmentable_tbs(4 * 8424 - 24)
CB_COUNT = 4
ITERATIONS = 8

# 16-QAM on two layers: E = 25,344 per CB, rate 1/3
N_RE = CB_COUNT * 25344 // (4 * 2)

# Near the decoding threshold, so the payload depends on all eight iterations
SNR_DB = 4.0

measured = {}


class LastBeat:
    """Cycle of the most recent input beat, on the port monitor's count."""

    def __init__(self, dut, monitor):
        self.dut = dut
        self.monitor = monitor
        self.cycle = None
        self.beats = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) and int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
                self.cycle = self.monitor.cycle
                self.beats += 1


async def measure(dut, case, pace, seed):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(1_000_000)
    await block.configure()
    block.stream.pace(pace)
    last_beat = LastBeat(dut, block.monitor)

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

    monitor = block.monitor
    record_addr = job.desc.record_addr & ~0xFF
    assert last_beat.beats == N_RE, f"{last_beat.beats} input beats, expected {N_RE}"
    assert record_addr in monitor.responses, "no write response seen for the record"
    input_cycles = last_beat.cycle - monitor.first_beat
    cycles = monitor.responses[record_addr] - last_beat.cycle
    measured[case] = cycles
    dut._log.info("latency (%s): input over %d cycles, last input beat to record response "
                  "%d cycles, target %d cycles at carrier pace",
                  case, input_cycles, cycles, TARGET_CYCLES)


@cocotb.test()
async def carrier_pace_bit_exact(dut):
    """One TB of four CBs at rate 1/3, input at one RE per 3.5 cycles."""
    await measure(dut, "carrier pace", CARRIER_PACE, 9100)


@cocotb.test()
async def carrier_pace_target(dut):
    """The carrier-pace figure against 8,000 cycles."""
    assert "carrier pace" in measured, "no carrier-pace measurement"
    assert measured["carrier pace"] <= TARGET_CYCLES, \
        f"{measured['carrier pace']} cycles at carrier pace, target {TARGET_CYCLES} cycles"


@cocotb.test()
async def full_rate_bit_exact(dut):
    """The same TB with input at one beat per cycle, reported only."""
    await measure(dut, "full rate", 1.0, 9100)
    dut._log.info("full-rate figure %d cycles beside the %d-cycle target, not checked against it",
                  measured["full rate"], TARGET_CYCLES)
