# =============================================================================
# test_top_dec2_reset.py : reset with both decoder cores busy and queues full
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from alm_model import record
from alm_model.scenario import tb_job
from tb.cores import CoreMonitor, build_cores
from tb.driver import COMPLETED_COUNT, CONFIG, ID, ID_VALUE, LLR_CLIP, Block

P = 64

# tbs, bg2, zc, mod, layers, rate, snr_db; the model takes 9 to 15 iterations
LONG = [
    (1000, 0, 64, 2, 2, 1 / 3, 4.0),
    (600,  1, 64, 2, 1, 1 / 3, 4.0),
]

# tbs, bg2, zc, mod, layers
FAST = [
    (1200, 0, 64, 4, 2),
    (560,  1, 64, 4, 2),
    (1000, 0, 56, 3, 2),
]

# Cycles to wait for the scenario before the reset
SCENARIO_LIMIT = 40_000


def long_job(number, seed):
    tbs, bg2, zc, mod, layers, rate, snr = LONG[number]
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                  iter_max=16, et_en=1, ctx=number, seed=seed + number, rnti=0x5100 + number)


def traffic(seed):
    """A long CB ahead of six fast ones and another long one, so one core holds a long CB
    while the other fills its queue entries."""
    jobs = [long_job(0, seed)]
    for n in range(6):
        tbs, bg2, zc, mod, layers = FAST[n % len(FAST)]
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=0.9, iter_max=8,
                           et_en=1, ctx=8 + n, seed=seed + 10 + n, rnti=0x5200 + n))
    return jobs + [long_job(1, seed)]


async def wait_for_scenario(dut, block, monitor):
    """Both cores hold CBs and a readout waits on col_ready.

    On a one-core build the reset comes once some input has been taken and
    the first long CB has been decoding for a while.
    """
    if monitor.scenarios():
        for _ in range(SCENARIO_LIMIT):
            await RisingEdge(dut.clk)
            waiting = any(monitor.waits)
            busy = monitor.held_at(monitor.cycle)
            if waiting and len(busy) > 1:
                return f"readout waits {monitor.waits}, cores holding CBs {busy}"
        raise AssertionError(f"no readout waited with both cores busy within {SCENARIO_LIMIT} "
                             f"cycles: {monitor.summary()}")
    for _ in range(SCENARIO_LIMIT):
        await RisingEdge(dut.clk)
        if block.monitor.beats > 600:
            break
    for _ in range(1500):
        await RisingEdge(dut.clk)
    return f"{block.monitor.beats} beats taken"


async def reset_in_traffic(dut, seed, first_read):
    block = Block(dut, P, ring_size=16, read_latency=40, write_latency=40)
    await block.start(1_500_000)
    block.memory.backpressure(0.15, salt=seed)
    await block.configure()
    monitor = CoreMonitor(dut).start()
    busy = traffic(seed)
    await block.submit(busy)
    state = await wait_for_scenario(dut, block, monitor)
    dut._log.info("reset with %s", state)

    # a read offered in the cycle reset ends, taken at the second edge
    value = await block.reset(first_read=first_read)
    writes_before = len(block.memory.writes)
    assert block.monitor.beats > 0, "no input was taken before the reset"
    return block, monitor, busy, value, writes_before


async def after_reset(dut, block, busy, writes_before, seed):
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"
    await block.configure()
    after = traffic(seed)[:3] + traffic(seed + 50)[-1:]
    for number, job in enumerate(after):
        job.desc.ctx = 20 + number
        job.desc.new_ctx = 0
    await block.run(after, ahead=4)
    for job in after:
        assert job.result.status & record.NEW_DATA, f"{job.name}: context valid after reset"

    # the discarded jobs write neither a record nor payload after the reset
    areas = [(job.desc.record_addr & ~0xFF, 256) for job in busy]
    areas += [(job.desc.out_addr, job.desc.tbs // 8) for job in busy]
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            assert not (address < start + size and start < address + 32 * length), \
                f"write to {address:#x} after the reset lands in a discarded job's output"
    await block.check_idle()


@cocotb.test()
async def reset_with_cores_busy_then_read(dut):
    """Reset while one core holds a long CB and the other's queue is full; ID read in the
    first cycle after reset, then jobs that decode exactly."""
    block, monitor, busy, value, before = await reset_in_traffic(dut, 7000, ID)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    config = await block.regs.read_ok(CONFIG)
    assert config >> 24 & 0xF == build_cores()
    await after_reset(dut, block, busy, before, 7100)
    dut._log.info(monitor.summary())


@cocotb.test()
async def reset_with_cores_busy_then_clip_read(dut):
    """The same with LLR_CLIP read in the first cycle, which must give its reset value."""
    block, monitor, busy, value, before = await reset_in_traffic(dut, 7200, LLR_CLIP)
    assert value == 127, f"LLR_CLIP read {value} in the first cycle after reset"
    await after_reset(dut, block, busy, before, 7300)
    dut._log.info(monitor.summary())
