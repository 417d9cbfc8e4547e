# =============================================================================
# test_top_reset_short.py : one- to three-cycle resets in mid-traffic
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from alm_model import record
from alm_model.scenario import tb_job
from tb.driver import COMPLETED_COUNT, ID, LLR_CLIP, MS_OFFSET, STATUS, Block
from tb.resets import discarded_writes, reset_and_read, wait_streaming_and_writing
from tb.seeds import rng

P = 64

# tbs, bg2, zc, mod, layers, rate
BUSY = [
    (600,  1, 64, 2, 1, 0.6),
    (1000, 0, 64, 2, 2, 0.5),
    (1200, 0, 64, 4, 2, 0.8),
    (560,  1, 64, 1, 1, 0.4),
    (1000, 0, 56, 2, 3, 0.4),
    (1200, 0, 64, 2, 2, 0.5),
]

# tbs, bg2, zc, mod, layers, rate
AFTER = [
    (1000, 0, 64, 2, 2, 0.45),
    (600,  1, 64, 2, 3, 0.4),
]


def jobs(shapes, seed, first_ctx, rnti):
    return [tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=8,
                   et_en=1, ctx=first_ctx + number, seed=seed + number, rnti=rnti + number)
            for number, (tbs, bg2, zc, mod, layers, rate) in enumerate(shapes)]


async def reset_in_traffic(dut, cycles, reads, seed, trials=8):
    """Traffic, then a reset of cycles edges at a drawn delay after a cycle in
    which a packet streams and a payload is written, a read in the first cycle
    after it, then jobs checked in full. The reads are taken in turn."""
    draw = rng(seed)
    block = Block(dut, P, read_latency=40, write_latency=40)
    await block.start(2_000_000)
    block.memory.backpressure(0.1, salt=seed)
    for trial in range(trials):
        first_read = reads[trial % len(reads)]
        await block.configure()
        block.monitor.restart()
        busy = jobs(BUSY, seed + 10 * trial, 0, 0x7200)
        await block.submit(busy)
        waited = await wait_streaming_and_writing(block)
        delay = draw.randrange(0, 600)
        await ClockCycles(dut.clk, delay)
        dut._log.info("trial %d: %d-cycle reset %d cycles into the traffic, %d of %d input "
                      "beats and %d records taken", trial, cycles, waited + delay,
                      block.monitor.beats, sum(len(job.beats) for job in busy),
                      len(block.monitor.responses))
        writes_before = len(block.memory.writes)
        await reset_and_read(block, cycles, first_read)
        assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"

        await block.configure()
        after = jobs(AFTER, seed + 10 * trial + 5, 8, 0x7300)
        await block.run(after, ahead=2)
        for job in after:
            assert job.result.status & record.NEW_DATA, f"{job.name}: context valid after reset"
        errors = discarded_writes(block, busy, writes_before)
        assert not errors, "\n".join(errors)
        await block.check_idle()


@cocotb.test()
async def one_cycle_resets_in_traffic(dut):
    """One-cycle resets in traffic, each with a read in its first cycle after."""
    await reset_in_traffic(dut, 1, (ID, LLR_CLIP, STATUS), 7400)


@cocotb.test()
async def two_cycle_resets_in_traffic(dut):
    """Two-cycle resets in traffic, each with a read in its first cycle after."""
    await reset_in_traffic(dut, 2, (MS_OFFSET, ID, COMPLETED_COUNT), 7500)


@cocotb.test()
async def three_cycle_resets_in_traffic(dut):
    """Three-cycle resets in traffic, each with a read in its first cycle after."""
    await reset_in_traffic(dut, 3, (LLR_CLIP, STATUS, ID), 7600)
