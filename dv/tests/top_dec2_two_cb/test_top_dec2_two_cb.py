# =============================================================================
# test_top_dec2_two_cb.py : two-CB jobs whose CBs sit on both decoder cores
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from tb.cores import CoreMonitor
from tb.recovery import ABORT_ALL, Harness
from tb.seeds import rng
from top_abort.test_top_abort import Contexts, check_batch

# Segmentation depends on Kcb only, so two CBs need a lifting size of 208 or more
P = 288

# tbs, bg2, zc, mod, layers, snr_db; two CBs at rate 1/3, 7 to 12 iterations each
TWO_CB = [
    (8456, 0, 208, 2, 2, 4.0),
    (3904, 1, 208, 2, 2, 4.0),
]

# one CB each, behind the job under test
FAST = [
    (1200, 0, 64, 4, 2),
    (560,  1, 64, 4, 2),
]

# Soft-buffer bytes seeded per context: two graph-1 CBs of Zc = 208 take 29,696
SEEDED = 32 * 1024

TRIALS = 3

# tbs, bg2, snr_db, seed: the model takes 16 and 10, 15 and 11, and 14 and 11
# iterations on the two CBs
FIRST_SLOWER = [
    (8456, 0, 3.8, 9203),
    (3904, 1, 4.0, 9111),
    (3904, 1, 4.0, 9108),
]


def two_cb_job(shape, ctx, seed):
    tbs, bg2, zc, mod, layers, snr = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=1 / 3, snr_db=snr,
                 iter_max=16, et_en=1, ctx=ctx, seed=seed, rnti=0x6100 + ctx, new_ctx=1, ndi=1,
                 name=f"two CBs A={tbs} BG{2 if bg2 else 1} on context {ctx}")
    job.noiseless = False
    return job


def fast_job(shape, ctx, seed):
    tbs, bg2, zc, mod, layers = shape
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=0.9, iter_max=8, et_en=1,
                  ctx=ctx, seed=seed, rnti=0x6200 + ctx, new_ctx=1, ndi=1,
                  name=f"fast A={tbs} on context {ctx}")


async def first_writeback(harness, job, limit=60_000):
    """Cycle of the job's first write-back burst, when its first CB is in DRAIN."""
    for _ in range(limit):
        found = harness.events(job).get("writeback_aw")
        if found is not None:
            return found
        await harness.wait_cycles(1)
    raise AssertionError(f"job {job.number} wrote nothing back")


async def trial(harness, monitor, contexts, draw, seed, everything):
    """A two-CB job aborted after its first CB went to a core and before its second did."""
    block = harness.block
    victim = two_cb_job(TWO_CB[seed % len(TWO_CB)], contexts.take(), seed)
    jobs = [victim]
    if everything:
        jobs.append(two_cb_job(TWO_CB[(seed + 1) % len(TWO_CB)], contexts.take(), seed + 1))
    jobs += [fast_job(FAST[n], contexts.take(), seed + 2 + n) for n in range(2)]
    base = block.retired
    for job in jobs:
        harness.place(job)
    await harness.post()
    for job in jobs:
        await block.send(job)

    await first_writeback(harness, victim)
    stream = victim.result.params.c and len(victim.beats) // victim.result.params.c
    await harness.wait_cycles(draw.randrange(40, max(41, stream // 2)))
    if everything:
        targets = list(jobs)
        mark = await harness.abort(ABORT_ALL)
    else:
        targets = [victim]
        mark = await harness.abort(victim.index)
    await block.wait_completed(base + len(jobs))

    failures, _, notes = check_batch(harness, jobs, mark, targets, set())
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    for job in jobs:
        job.extra["retired"] = True
    cocotb.log.info("abort %s at cycle %d, cores holding CBs %s: %s",
                    "all" if everything else "one", mark, monitor.held_at(mark), "; ".join(notes))
    assert not failures, f"abort at cycle {mark}:\n" + "\n".join(failures)

    fresh = fast_job(FAST[seed % len(FAST)], contexts.take(), seed + 20)
    await harness.submit([fresh])
    await block.wait_completed(base + len(jobs) + 1)
    fresh.extra["retired"] = True
    failures = harness.check_exact(fresh) + harness.check_softbufs()
    assert not failures, "job after the abort:\n" + "\n".join(failures)


@cocotb.test()
async def skipped_cb_beside_older_cb_of_its_job(dut):
    """Design review finding 21: a job aborted while its first CB decodes on one core, so
    its next CB goes skipped to the other core; the record must still be written, with
    the outcomes the abort rules allow, and later jobs decode exactly."""
    harness = Harness(dut, P, seeded=SEEDED, ring_size=8, read_latency=40, write_latency=50)
    await harness.start(3_000_000, salt=29)
    harness.memory.backpressure(0.15, salt=29)
    monitor = CoreMonitor(dut, harness.log).start()
    draw = rng(37)
    contexts = Contexts()
    for number in range(TRIALS):
        await trial(harness, monitor, contexts, draw, 8000 + 30 * number, number % 3 == 2)
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        found = monitor.skipped_beside_older(same_job=True)
        dut._log.info("skipped tokens beside an older CB of their job: %s", found)
        assert found, "no skipped CB ended while an older CB of its job was on the other core"


@cocotb.test()
async def later_cb_of_a_job_ends_first(dut):
    """Two-CB jobs whose first CB needs more iterations than its second, so the second ends
    on the other core first and the unpacker waits; payloads, records and soft buffers
    exact."""
    harness = Harness(dut, P, seeded=SEEDED, ring_size=8, read_latency=40, write_latency=50)
    await harness.start(2_000_000, salt=43)
    monitor = CoreMonitor(dut, harness.log).start()
    block = harness.block
    jobs = []
    for number, (tbs, bg2, snr, seed) in enumerate(FIRST_SLOWER):
        jobs.append(tb_job(tbs, bg2=bg2, zc=208, mod=2, layers=2, rate=1 / 3, snr_db=snr,
                           iter_max=16, et_en=1, ctx=40 + number, seed=seed,
                           name=f"two CBs A={tbs} BG{2 if bg2 else 1}, first CB slower"))
    jobs.append(fast_job(FAST[0], 50, 9300))
    await harness.submit(jobs)
    await block.wait_completed(len(jobs))
    failures = []
    for job in jobs:
        job.extra["retired"] = True
        failures += [f"job {job.number} ({job.name}): {e}" for e in harness.check_exact(job)]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, "\n".join(failures)
    iterations = [job.result.iterations for job in jobs[:-1]]
    dut._log.info("model iterations %s; %s", iterations, monitor.summary())
    assert all(first > second for first, second in iterations), \
        f"model: a first CB is not the slower one ({iterations})"
    if monitor.scenarios():
        within = [pair for pair in monitor.out_of_order() if pair[0][2] == pair[1][2]]
        assert len(within) >= 2, f"the second CB ended first in only {len(within)} jobs"
