# =============================================================================
# test_top_tp_mixed.py : transform-precoded and other jobs in one stream
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from alm_model import record
from alm_model.scenario import resize_packet
from tb.driver import COMPLETED_COUNT, ID, ID_VALUE, Block
from tb.recovery import Harness
from tb.seeds import rng
from tb.tp import plain_job, tp_job

P = 64


def mixed_jobs(draw, count, first_ctx=0):
    """TP jobs of random sizes and modulations, and one- to four-layer jobs
    without transform precoding, in random order with both orders present."""
    jobs = []
    for number in range(count):
        ctx = first_ctx + number
        seed = draw.randint(0, 1 << 20)
        if number % 3 == 1 or (number % 3 == 2 and draw.random() < 0.5):
            jobs.append(plain_job(draw.choice((400, 600, 1000)), mod=draw.randint(1, 4),
                                  layers=draw.randint(1, 4), bg2=0, zc=64,
                                  rate=draw.uniform(0.3, 0.6), iter_max=2, ctx=ctx, seed=seed))
        else:
            m_rb = draw.choice((1, 3, 8, 20, 45, 100, 160))
            jobs.append(tp_job(draw.choice((200, 400, 600)), m_rb, mod=draw.randint(0, 4),
                               bg2=1, zc=64, rate=draw.uniform(0.2, 0.5), iter_max=2, ctx=ctx,
                               seed=seed, scr_offset=draw.choice((0, 1, 77))))
    return jobs


@cocotb.test()
async def both_orders_with_backpressure(dut):
    """TP jobs ahead of and behind jobs without transform precoding, with
    memory backpressure and input gaps: records and payloads bit-exact."""
    draw = rng(60)
    block = Block(dut, P, read_latency=70, write_latency=50)
    await block.start(3_000_000)
    block.memory.backpressure(0.3, salt=61)
    block.stream.stall(0.3, salt=62)
    await block.configure()
    jobs = mixed_jobs(draw, 12)
    order = "".join("T" if job.desc.tp_en else "P" for job in jobs)
    assert "TP" in order and "PT" in order, order
    dut._log.info("job order %s", order)
    await block.run(jobs, ahead=7)
    await block.check_idle()


@cocotb.test()
async def short_and_long_packets(dut):
    """TP packets that end inside a symbol, on a symbol boundary and past
    N_RE, among full ones: INPUT_SHORT and INPUT_LONG, zero LLRs from the
    cut symbol on, and the next job unaffected."""
    draw = rng(63)
    block = Block(dut, P)
    await block.start(3_000_000)
    await block.configure()
    jobs = []
    for number, (m_rb, cut) in enumerate(((4, 0.5), (4, 1.0), (12, 1.7), (1, 3.2), (25, -1.0),
                                          (3, 2.0))):
        job = tp_job(400, m_rb, mod=number % 5, bg2=1, zc=48, symbols=4, iter_max=3,
                     ctx=2 * number, seed=6300 + number)
        m_sc = 12 * m_rb
        count = job.desc.n_re + 5 if cut < 0 else int(cut * m_sc)
        resize_packet(job, count, seed=number)
        job.name += f", packet of {count} REs"
        jobs += [job, plain_job(400, mod=2, layers=2, bg2=1, zc=48, rate=0.4, iter_max=3,
                                ctx=2 * number + 1, seed=6400 + number)]
    await block.run(jobs, ahead=6)
    for job in jobs[0::2]:
        want = record.INPUT_LONG if len(job.beats) > job.desc.n_re else record.INPUT_SHORT
        assert job.result.status & want, f"{job.name}: model status {job.result.status:#x}"
    await block.check_idle()


@cocotb.test()
async def abort_during_tp_job(dut):
    """ABORT of a TP job while its packet streams, with jobs on both sides:
    the victim's record carries ABORTED, the others are exact, and every
    soft buffer matches the model."""
    draw = rng(66)
    harness = Harness(dut, P)
    await harness.start(3_000_000)
    block = harness.block
    for trial in range(3):
        jobs = [plain_job(600, mod=2, layers=2, bg2=0, zc=64, rate=0.5, iter_max=4,
                          ctx=10 * trial, seed=6600 + trial),
                tp_job(600, 100, mod=1 + trial, bg2=1, zc=64, symbols=3, iter_max=4,
                       ctx=10 * trial + 1, seed=6610 + trial, name=f"victim {trial}"),
                tp_job(400, 5, mod=0, bg2=1, zc=48, rate=0.3, iter_max=4, ctx=10 * trial + 2,
                       seed=6620 + trial)]
        base = block.retired
        await harness.submit(jobs)
        victim = jobs[1]
        packet = victim.extra["packet"]
        while len(harness.log.starts) <= packet:
            await RisingEdge(dut.clk)
        await harness.wait_cycles(draw.randrange(100, 2 * 1200))
        assert len(harness.log.tlast) <= packet, "the victim's packet ended before the abort"
        await harness.abort(victim.index)
        await block.wait_completed(base + len(jobs))
        failures = []
        for job in jobs:
            job.extra["retired"] = True
            if job is victim:
                errors, decoded = harness.check_aborted(job)
                if harness.writeback_beats(job) < harness.full_writeback_beats(job):
                    harness.uncertain_softbufs(job)
                dut._log.info("trial %d: victim aborted with %d of %d CBs decoded", trial,
                              decoded, job.result.params.c)
            else:
                errors = harness.check_exact(job)
            failures += [f"job {job.number} ({job.name}): {e}" for e in errors]
        failures += harness.check_softbufs()
        assert not failures, "\n".join(failures)
    errors = await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not errors, "\n".join(errors)


@cocotb.test()
async def reset_mid_transform(dut):
    """Reset while a 270-PRB symbol is in the transform and jobs are queued,
    ID read in the first cycle after reset, then jobs of both kinds that
    decode exactly, and no write of a discarded job after the reset."""
    block = Block(dut, P)
    await block.start(3_000_000)
    await block.configure()
    busy = [tp_job(600, 270, mod=1, bg2=1, zc=64, symbols=2, iter_max=4, ctx=1, seed=6700),
            plain_job(400, mod=2, layers=2, bg2=1, zc=48, rate=0.4, iter_max=4, ctx=2,
                      seed=6701),
            tp_job(400, 3, mod=0, bg2=1, zc=48, rate=0.3, iter_max=4, ctx=3, seed=6702)]
    await block.submit(busy)
    while block.monitor.beats < 3240 + 300:
        await RisingEdge(dut.clk)
    value = await block.reset(first_read=ID)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    writes_before = len(block.memory.writes)
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"

    await block.configure()
    after = [tp_job(400, 6, mod=2, bg2=1, zc=48, rate=0.4, iter_max=4, ctx=20, seed=6710),
             plain_job(600, mod=1, layers=1, bg2=1, zc=64, rate=0.4, iter_max=4, ctx=21,
                       seed=6711),
             tp_job(600, 270, mod=1, bg2=1, zc=64, symbols=1, iter_max=4, ctx=22, seed=6712)]
    await block.run(after, ahead=3)
    areas = [(job.desc.record_addr & ~0xFF, 256) for job in busy]
    areas += [(job.desc.out_addr, job.desc.tbs // 8) for job in busy]
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            assert not (address < start + size and start < address + 32 * length), \
                f"write to {address:#x} after the reset lands in a discarded job's output"
    await block.check_idle()
