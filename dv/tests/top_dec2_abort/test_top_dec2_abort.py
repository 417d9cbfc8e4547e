# =============================================================================
# test_top_dec2_abort.py : ABORT while both decoder cores hold CBs
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from tb.cores import CoreMonitor
from tb.recovery import ABORT_ALL, Harness
from tb.seeds import rng
from top_abort.test_top_abort import Contexts, check_batch

P = 64

# tbs, bg2, zc, mod, layers, rate, snr_db; the model takes 7 to 12 iterations
LONG = [
    (1000, 0, 64, 2, 2, 1 / 3, 4.5),
    (600,  1, 64, 2, 1, 1 / 3, 4.0),
]

# tbs, bg2, zc, mod, layers, rate
FAST = [
    (1200, 0, 64, 4, 2, 0.90),
    (560,  1, 64, 4, 2, 0.90),
    (1000, 0, 56, 3, 2, 0.85),
]

# Abort target and the port event it follows: the victim is the job behind the
# long one. "older" aborts the long job while the victim decodes beside it,
# and "skipped" marks the victim while its packet streams, so its skipped
# token goes to the idle core while the other decodes the long CB. On a
# two-core build the other aborts wait until both cores hold CBs.
MODES = ("victim", "older", "skipped", "all", "victim", "older", "skipped", "all")


def long_job(shape, ctx, seed):
    tbs, bg2, zc, mod, layers, rate, snr = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                 iter_max=16, et_en=1, ctx=ctx, seed=seed, rnti=0x3300 + ctx, new_ctx=1, ndi=1,
                 name=f"long A={tbs} BG{2 if bg2 else 1} on context {ctx}")
    job.noiseless = False
    return job


def fast_job(shape, ctx, seed):
    tbs, bg2, zc, mod, layers, rate = shape
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=8, et_en=1,
                  ctx=ctx, seed=seed, rnti=0x3400 + ctx, new_ctx=1, ndi=1,
                  name=f"fast A={tbs} BG{2 if bg2 else 1} on context {ctx}")


async def wait_event(harness, job, event, limit=40_000):
    for _ in range(limit):
        if event == "start" and len(harness.log.starts) > job.extra["packet"]:
            return
        if event == "tlast" and len(harness.log.tlast) > job.extra["packet"]:
            return
        await harness.wait_cycles(1)
    raise AssertionError(f"job {job.number} never reached {event}")


async def trial(harness, monitor, contexts, draw, seed, mode):
    """Long CB, the victim and fast jobs behind them; one abort; exact checks of the rest."""
    block = harness.block
    shape = LONG[seed % len(LONG)]
    first = long_job(shape, contexts.take(), seed)
    victim = long_job(LONG[(seed + 1) % len(LONG)], contexts.take(), seed + 1)
    jobs = [first, victim] + [fast_job(FAST[n], contexts.take(), seed + 2 + n) for n in range(3)]
    base = block.retired
    for job in jobs:
        harness.place(job)
    await harness.post()
    for job in jobs:
        await block.send(job)

    if mode == "skipped":
        await wait_event(harness, victim, "start")
        await harness.wait_cycles(draw.randrange(0, len(victim.beats) // 2))
    elif monitor.tokens:
        await wait_event(harness, victim, "tlast")
        assert await monitor.both_busy(), "the two cores never held CBs at once"
        await harness.wait_cycles(draw.randrange(0, 200))
    else:
        await wait_event(harness, victim, "tlast")
        await harness.wait_cycles(draw.randrange(30, 400))
    if mode == "all":
        targets = list(jobs)
        mark = await harness.abort(ABORT_ALL)
    else:
        target = first if mode == "older" else victim
        targets = [target]
        mark = await harness.abort(target.index)
    await block.wait_completed(base + len(jobs))

    held = monitor.held_at(mark)
    failures, _, notes = check_batch(harness, jobs, mark, targets, set())
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    for job in jobs:
        job.extra["retired"] = True
    cocotb.log.info("abort %s at cycle %d, cores holding CBs %s: %s", mode, mark, held,
                    "; ".join(notes))
    assert not failures, f"abort {mode} at cycle {mark}:\n" + "\n".join(failures)

    # a fresh job on a new context decodes exactly
    fresh = fast_job(FAST[seed % len(FAST)], contexts.take(), seed + 20)
    await harness.submit([fresh])
    await block.wait_completed(base + len(jobs) + 1)
    fresh.extra["retired"] = True
    failures = harness.check_exact(fresh) + harness.check_softbufs()
    assert not failures, f"job after the abort {mode}:\n" + "\n".join(failures)
    return held


@cocotb.test()
async def abort_with_both_cores_busy(dut):
    """ABORT of the job behind a long CB, of the long CB's own job, of a job whose token is
    skipped while the other core decodes, and of all jobs, each judged by the abort rules."""
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=50)
    await harness.start(3_000_000, salt=17)
    harness.memory.backpressure(0.2, salt=17)
    monitor = CoreMonitor(dut, harness.log).start()
    draw = rng(23)
    contexts = Contexts()
    both = 0
    for number, mode in enumerate(MODES):
        held = await trial(harness, monitor, contexts, draw, 6000 + 40 * number, mode)
        both += held is not None and len(held) > 1
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        skipped = monitor.skipped_beside_older(same_job=False)
        assert skipped, "no skipped token ended while the other core held an older token"
        assert both >= 6, f"both cores held CBs at only {both} of {len(MODES)} aborts"


async def entries_full(harness, monitor, jobs, limit=40_000):
    """Wait until a readout waits on full queue entries, or, on a one-core build, until
    the fourth job's packet has been taken."""
    if monitor.scenarios():
        start = list(monitor.waits)
        for _ in range(limit):
            if monitor.waits != start:
                return True
            await harness.wait_cycles(1)
        raise AssertionError(f"no readout waited on full entries: {monitor.summary()}")
    await wait_event(harness, jobs[3], "tlast")
    await harness.wait_cycles(300)
    return False


@cocotb.test()
async def abort_with_queue_entries_full(dut):
    """ABORT while one core decodes a long CB and the other's two queue entries are full and
    its next readout waits, so the skipped dones behind it need entries too: one index,
    then all jobs."""
    harness = Harness(dut, P, ring_size=10, read_latency=40, write_latency=50)
    await harness.start(3_000_000, salt=19)
    monitor = CoreMonitor(dut, harness.log).start()
    contexts = Contexts()
    block = harness.block
    for number, everything in enumerate((False, True, False)):
        seed = 6800 + 40 * number
        first = long_job(LONG[number % len(LONG)], contexts.take(), seed)
        jobs = [first] + [fast_job(FAST[n % len(FAST)], contexts.take(), seed + 1 + n)
                          for n in range(7)]
        base = block.retired
        for job in jobs:
            harness.place(job)
        await harness.post()
        for job in jobs:
            await block.send(job)
        full = await entries_full(harness, monitor, jobs)
        if everything:
            targets = list(jobs)
            mark = await harness.abort(ABORT_ALL)
        else:
            targets = [jobs[5]]
            mark = await harness.abort(jobs[5].index)
        await block.wait_completed(base + len(jobs))
        failures, _, notes = check_batch(harness, jobs, mark, targets, set())
        failures += harness.check_softbufs()
        failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
        for job in jobs:
            job.extra["retired"] = True
        cocotb.log.info("abort %s at cycle %d with entries full %s: %s",
                        "all" if everything else "one", mark, full, "; ".join(notes))
        assert not failures, f"abort at cycle {mark}:\n" + "\n".join(failures)
    dut._log.info(monitor.summary())
