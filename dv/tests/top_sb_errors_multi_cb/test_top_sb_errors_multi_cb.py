# =============================================================================
# test_top_sb_errors_multi_cb.py : compressed soft buffers of four CBs under errors
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.ratematch import cb_address
from tb.multi_cb import BG1_FOUR, BG2_FOUR, SIDE, Contexts, finish, judge, start
from tb.sb_errors import (BEAT, BURST_BYTES, SB_4, SB_6, SB_8, aborted_writeback, again,
                          burst_plan, check_image_length, old_region, prefetch_bursts,
                          prefetch_length_of, transmission, wait_for_writeback,
                          writeback_length_of)
from tb.seeds import rng

RNTI_BASE = 0x6700
RESPONSES = (AxiResp.SLVERR, AxiResp.DECERR)


def job_of(shape, ctx, seed, sb):
    return transmission(shape, ctx, seed, sb, RNTI_BASE + ctx, iter_max=3)


async def run(harness, jobs, faults=None):
    block = harness.block
    base = block.retired
    await harness.submit(jobs, faults)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True


# =============================================================================
# Prefetch errors
# =============================================================================


@cocotb.test()
async def prefetch_error_inside_one_cb(dut):
    """A prefetch error inside the middle CB of a 6-bit job and the first CB of a 4-bit one.

    The failing CB alone is combined as new data with HARQ_RD_ERR, every other
    CB reads its whole plan, and the next transmissions combine exactly.
    """
    harness = await start(dut, 671)
    contexts = Contexts()
    seed = 6710
    cases = [(BG2_FOUR[0], (SB_6, 2), "middle"), (BG1_FOUR[1], (SB_4, 1), "first")]
    firsts = [job_of(shape, contexts.take(), seed + n, sb) for n, (shape, sb, _) in enumerate(cases)]
    await run(harness, firsts)

    retx = [again(job, rv=2) for job in firsts]
    failing = []
    for n, job in enumerate(retx):
        c = firsts[n].result.params.c
        cb = c // 2 if cases[n][2] == "middle" else 0
        failing.append(cb)
        harness.place(job, {"read_errors": (cb,)})
        low = cb_address(job.result.params, cb) + BURST_BYTES + 7 * BEAT
        harness.memory.fail_reads(low, low + BEAT, RESPONSES[n], count=1)
    side = harness.place(job_of(SIDE[0], contexts.take(), seed + 9, (SB_6, 0)))
    base = harness.block.retired
    await harness.post()
    for job in retx + [side]:
        await harness.block.send(job)
    await harness.block.wait_completed(base + len(retx) + 1)
    harness.memory.clear_errors()

    errors = []
    for job, cb in zip(retx, failing):
        params = job.result.params
        errors += check_image_length(job)
        status = job.result.status
        if not status & record.HARQ_RD_ERR or status & (record.NEW_DATA | record.HARQ_LOST):
            errors.append(f"job {job.number}: model status {record.flag_names(status)}")
        if [entry.read_error for entry in job.result.cbs] != [r == cb for r in range(params.c)]:
            errors.append(f"job {job.number}: model read errors not in CB {cb} alone")
        plan = burst_plan(prefetch_length_of(job))
        for other in range(params.c):
            seen = [(offset, beats) for _, offset, beats in prefetch_bursts(harness, job, other)]
            if other != cb and seen != plan:
                errors.append(f"job {job.number}: CB {other} prefetch bursts {seen}, "
                              f"expected {plan}")
            if other == cb and (seen != plan[:len(seen)] or len(seen) < 2):
                errors.append(f"job {job.number}: failing CB {cb} prefetch bursts {seen}, "
                              f"expected a leading run of {plan} through the second")
        cocotb.log.info("job %d: prefetch error in CB %d of %d", job.number, cb, params.c)
    assert not errors, "\n".join(errors)

    thirds = [again(job, rv=3) for job in firsts]
    await run(harness, thirds)
    for job in thirds:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: a prefetch error made the context unreadable"
    await finish(harness, firsts + retx + [side] + thirds)


# =============================================================================
# Abort during write-back
# =============================================================================


async def abort_in_writeback(harness, contexts, draw, seed, shape, sb, cb, last_burst):
    """ABORT during the write-back of CB cb, or just after its last burst; True if it stopped.

    The CB after the next one cannot have begun its write-back before the
    mark, so it and every later CB must write nothing. The retransmission
    after the job is new data with HARQ_LOST exactly when some burst of the
    job's write-back was never issued.
    """
    block = harness.block
    victim = job_of(shape, contexts.take(), seed, sb)
    old_region(harness, victim)
    harness.place(victim)
    side = harness.place(job_of(SIDE[1], contexts.take(), seed + 1, (SB_8, 0)))
    jobs = [victim, side]
    base = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    c = victim.result.params.c
    cb = c - 1 if cb < 0 else cb
    plan = burst_plan(writeback_length_of(victim))
    burst = len(plan) - 1 if last_burst else draw.randrange(min(2, len(plan) - 1))
    await wait_for_writeback(harness, victim, cb, plan[burst][0])
    await harness.wait_cycles(draw.randrange(0, 3 if last_burst else 10))
    mark = await harness.abort(victim.index)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True

    victim.extra["aborted"] = True
    errors = check_image_length(victim)
    if judge(harness, victim, mark) == "unmarked":
        errors.append("the ABORT write came after the job retired")
    found, decoded = harness.check_aborted(victim)
    errors += found
    found, written, stopped = aborted_writeback(harness, victim, mark, skipped_from=cb + 2)
    errors += found
    assert not errors, "\n".join(f"job {victim.number} ({victim.name}): {e}" for e in errors)
    cocotb.log.info("abort at cycle %d after burst %d of CB %d of %d: %d CBs decoded, bursts "
                    "per CB %s", mark, burst, cb, c, decoded,
                    [len(bursts) for bursts in written.values()])

    followup = again(victim, rv=3)
    if stopped:
        harness.place_followup(followup, "lost")
    else:
        harness.place(followup)
    base = block.retired
    await harness.post()
    await block.send(followup)
    await block.wait_completed(base + 1)
    followup.extra["retired"] = True
    assert bool(followup.result.status & record.HARQ_LOST) == stopped, \
        "model: the follow-up's class differs from the context state"

    def exact(job):
        return harness.check_aborted(job)[0] if job.extra.get("aborted") else None

    await finish(harness, [victim, side, followup], exact)
    return stopped


@cocotb.test()
async def abort_during_writeback(dut):
    """ABORT in CB 0's write-back at 6 and 4 bits, and after the last burst of the last CB."""
    harness = await start(dut, 672)
    contexts = Contexts()
    draw = rng(6720)
    outcomes = []
    cases = [(BG2_FOUR[1], (SB_6, 1), 0, False), (BG2_FOUR[2], (SB_4, 3), 0, False),
             (BG2_FOUR[0], (SB_6, 3), -1, True)]
    for n, (shape, sb, cb, last_burst) in enumerate(cases):
        outcomes.append(await abort_in_writeback(harness, contexts, draw, 6720 + 20 * n, shape,
                                                 sb, cb, last_burst))
    assert outcomes == [True, True, False], \
        f"write-back stopped per trial {outcomes}, expected in the first two trials only"
