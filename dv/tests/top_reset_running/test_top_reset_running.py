# =============================================================================
# test_top_reset_running.py : resets of four to eight cycles in a running block
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from alm_model import record
from alm_model.scenario import tb_job
from tb import uci
from tb.driver import COMPLETED_COUNT, ID, LLR_CLIP, MS_OFFSET, STATUS, Block
from tb.resets import discarded_writes, reset_and_read, wait_beats
from tb.seeds import rng
from tb.tp import tp_job

P = 64

READS = (ID, LLR_CLIP, STATUS, MS_OFFSET, COMPLETED_COUNT)

# =============================================================================
# Jobs
# =============================================================================


def plain(number, seed, ctx, layers=2):
    shapes = [(1000, 0, 64, 2, 0.5), (600, 1, 64, 1, 0.4), (1200, 0, 64, 4, 0.8)]
    tbs, bg2, zc, mod, rate = shapes[number % len(shapes)]
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=8, et_en=1,
                  ctx=ctx, seed=seed, rnti=0x7700 + ctx)


def precoded(seed, ctx, m_rb=50, symbols=3, mod=2):
    return tp_job(600, m_rb, mod=mod, bg2=1, zc=64, symbols=symbols, iter_max=8, et_en=1,
                  ctx=ctx, seed=seed, scr_offset=ctx % 3, rnti=0x7800 + ctx)


def with_uci(seed, ctx, mod=2, layers=2):
    section = uci.sized(14, (2, 11), 48, 0, 1, uci.ACK_FULL, (0, 0, 0), ack=0.3, csi1=0.3,
                        csi2=0.3)
    qm = 1 if mod == 0 else 2 * mod
    tbs = uci.tbs_for(section, layers, qm, 0.4, 0)
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=seed, ctx=ctx, iter_max=8,
                       et_en=1, rnti=0x7900 + ctx, n_id=ctx, p=P)


# =============================================================================
# Steps
# =============================================================================


async def start(dut, seed):
    block = Block(dut, P, read_latency=40, write_latency=40)
    await block.start(2_000_000)
    block.memory.backpressure(0.1, salt=seed)
    return block


async def check_after(block, jobs):
    """Jobs on a fresh block, every record, payload, soft buffer and UCI region
    checked against the model."""
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"
    await block.configure()
    await uci.run(block, jobs, ahead=4)
    failures = uci.check_jobs(block, jobs)
    for job in jobs:
        if not job.result.status & record.NEW_DATA:
            failures.append(f"{job.name}: context valid after reset")
    assert not failures, "\n".join(failures)
    await block.check_idle()


async def reset_in_packet(dut, block, busy, victim, cycles, first_read, draw):
    """Post busy and reset at a drawn delay after a drawn beat of the victim's
    packet, so that the reset falls on its input, transform or output."""
    await block.configure()
    block.monitor.restart()
    for job in busy:
        uci.place(block, job)
    await block.post()
    for job in busy:
        await block.send(job)
    before = sum(len(job.beats) for job in busy[:busy.index(victim)])
    offset = draw.randrange(1, len(victim.beats) - 1)
    await wait_beats(block, before + offset)
    later = draw.randrange(0, 400)
    await ClockCycles(dut.clk, later)
    dut._log.info("%d-cycle reset %d cycles after beat %d of the packet of %s", cycles, later,
                  offset, victim.name)
    writes_before = len(block.memory.writes)
    await reset_and_read(block, cycles, first_read)
    return writes_before


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def reset_while_idle(dut):
    """A reset, 20 to 100 idle cycles, a reset of four to eight cycles with a
    read in its first cycle after, then a job checked in full."""
    draw = rng(7700)
    block = await start(dut, 7700)
    for trial, cycles in enumerate(range(4, 9)):
        await reset_and_read(block, draw.randint(4, 8), ID)
        idle = draw.randint(20, 100)
        await ClockCycles(dut.clk, idle)
        dut._log.info("%d-cycle reset %d idle cycles after the last one", cycles, idle)
        await reset_and_read(block, cycles, READS[trial % len(READS)])
        await check_after(block, [plain(trial, 7710 + trial, 20 + trial)])


@cocotb.test()
async def reset_soon_after_reset_in_traffic(dut):
    """Jobs posted right after a reset, and a reset of four to eight cycles
    20 to 100 cycles after the first input beat, then jobs checked in full."""
    draw = rng(7720)
    block = await start(dut, 7720)
    for trial, cycles in enumerate(range(4, 9)):
        await reset_and_read(block, draw.randint(4, 8), ID)
        await block.configure()
        block.monitor.restart()
        busy = [plain(n, 7730 + 10 * trial + n, n) for n in range(3)]
        await block.submit(busy)
        await wait_beats(block, 1)
        running = draw.randint(20, 100)
        await ClockCycles(dut.clk, running)
        dut._log.info("%d-cycle reset %d cycles after the first beat, %d beats taken", cycles,
                      running, block.monitor.beats)
        writes_before = len(block.memory.writes)
        await reset_and_read(block, cycles, READS[trial % len(READS)])
        await check_after(block, [plain(trial + 1, 7735 + 10 * trial, 20 + trial)])
        errors = discarded_writes(block, busy, writes_before)
        assert not errors, "\n".join(errors)


@cocotb.test()
async def reset_during_transform_precoded_job(dut):
    """Resets of four to eight cycles inside a TP packet, between plain jobs,
    then a TP job and a plain job checked in full."""
    draw = rng(7740)
    block = await start(dut, 7740)
    for trial, cycles in enumerate((4, 6, 8, 5, 7, 6, 4, 8)):
        victim = precoded(7750 + 10 * trial, 1, m_rb=(50, 8, 25)[trial % 3])
        busy = [plain(trial, 7751 + 10 * trial, 0), victim,
                plain(trial + 1, 7752 + 10 * trial, 2)]
        before = await reset_in_packet(dut, block, busy, victim, cycles,
                                       READS[trial % len(READS)], draw)
        await check_after(block, [precoded(7755 + 10 * trial, 20, m_rb=8, symbols=4),
                                  plain(trial + 2, 7756 + 10 * trial, 21, layers=1)])
        errors = discarded_writes(block, busy, before)
        assert not errors, "\n".join(errors)


@cocotb.test()
async def reset_during_uci_job(dut):
    """Resets of four to eight cycles inside the packet of a job with UCI,
    then a job with UCI checked in full, its regions byte for byte."""
    draw = rng(7760)
    block = await start(dut, 7760)
    for trial, cycles in enumerate((5, 8, 4, 7, 6, 4, 8, 5)):
        victim = with_uci(7770 + 10 * trial, 1)
        busy = [plain(trial, 7771 + 10 * trial, 0), victim,
                plain(trial + 1, 7772 + 10 * trial, 2)]
        before = await reset_in_packet(dut, block, busy, victim, cycles,
                                       READS[trial % len(READS)], draw)
        await check_after(block, [with_uci(7775 + 10 * trial, 20, mod=1, layers=1),
                                  plain(trial + 2, 7776 + 10 * trial, 21)])
        errors = discarded_writes(block, busy, before)
        assert not errors, "\n".join(errors)
