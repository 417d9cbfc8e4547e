# =============================================================================
# test_top_rejected_ahead.py : rejected jobs retiring ahead of late packets
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from alm_model import record
from alm_model.params import Descriptor
from alm_model.scenario import raw_job, tb_job
from tb.driver import COMPLETED_COUNT, Block

P = 64


def rejected(number):
    return raw_job(Descriptor(tbs=400, n_re=20 + number, bg2=1, mod=0, iter_max=4, zc=48,
                              ctx=number), name=f"rejected {number}")


async def settle(block, count, beats, retired_early=None, cycles=40_000):
    """Wait for count retirements, and name what is missing when they stop."""
    for _ in range(cycles // 100):
        done = await block.regs.read_ok(COMPLETED_COUNT)
        if done == count:
            block.retired = done
            return
        await ClockCycles(block.dut.clk, 100)
    early = "" if retired_early is None else f" ({retired_early} before the packets came)"
    raise AssertionError(f"{done} of {count} jobs retired{early}, "
                         f"{block.monitor.beats} of {beats} beats taken")


async def late_packets(dut, count):
    """Post count rejected jobs and a good job, and send their packets 5,000 cycles later."""
    block = Block(dut, P)
    await block.start(200_000)
    await block.configure()
    jobs = [rejected(number) for number in range(count)]
    jobs.append(tb_job(400, bg2=1, zc=48, mod=2, rate=0.4, iter_max=4, ctx=20, seed=90))
    for job in jobs:
        block.place(job)
    await block.post()

    # packets come late, as a source that is not yet running would send them
    await ClockCycles(dut.clk, 5000)
    retired_early = await block.regs.read_ok(COMPLETED_COUNT)
    for job in jobs:
        await block.send(job)
    beats = sum(len(job.beats) for job in jobs)
    await settle(block, len(jobs), beats, retired_early)
    for job in jobs[:-1]:
        assert job.result.status == record.PARAM_ERR, f"model: {job.name} not rejected"
    assert jobs[-1].result.status & record.TB_CRC_OK, "model: the good job fails its TB CRC"
    for job in jobs:
        job.extra["retired"] = True
    block.check_all(jobs)
    await block.check_idle()


@cocotb.test()
async def ten_rejected_jobs_before_their_packets(dut):
    """Ten rejected jobs whose packets arrive late, then a job that must decode.

    A rejected job can retire before its packet is taken. With ten of them
    posted at once, more jobs wait for their packets than there are slots, and
    every packet must still be dropped in order.
    """
    await late_packets(dut, 10)


@cocotb.test()
async def seven_rejected_jobs_before_their_packets(dut):
    """Seven rejected jobs whose packets arrive late, then a job that must decode.

    The same sequence with fewer rejected jobs than slots.
    """
    await late_packets(dut, 7)


@cocotb.test()
async def long_rejected_packet_then_nine_rejected(dut):
    """A rejected job of 8,000 REs, nine more rejected jobs and a good job, sent at once.

    The packets are queued straight after the descriptors. Dropping the first
    packet takes longer than the next nine rejected jobs take to retire, so the
    slot of the first is taken again while its packet is still being dropped.
    """
    block = Block(dut, P)
    await block.start(200_000)
    await block.configure()
    first = raw_job(Descriptor(tbs=400, n_re=8000, bg2=1, mod=0, iter_max=4, zc=48, ctx=0),
                    name="rejected 0 of 8,000 REs")
    jobs = [first] + [rejected(number) for number in range(1, 10)]
    jobs.append(tb_job(400, bg2=1, zc=48, mod=2, rate=0.4, iter_max=4, ctx=20, seed=90))
    for job in jobs:
        block.place(job)
    await block.post()
    for job in jobs:
        await block.send(job)
    await settle(block, len(jobs), sum(len(job.beats) for job in jobs), cycles=60_000)
    for job in jobs:
        job.extra["retired"] = True
    block.check_all(jobs)
    await block.check_idle()
