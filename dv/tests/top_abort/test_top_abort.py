# =============================================================================
# test_top_abort.py : ABORT of one job and of all jobs at the top level
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import DESC_BYTES, Descriptor
from alm_model.ratematch import cb_address
from alm_model.scenario import raw_job, tb_job
from tb.driver import IRQ_DESC_ERR, IRQ_STATUS, ring_address
from tb.recovery import ABORT_ALL, CTRL, DESC_ERR, ENABLE, HALTED, MARGIN, RESUME, STATUS, Harness
from tb.seeds import rng

P = 64

# tbs, bg2, zc, mod, layers, rate, snr_db
SHAPES = [
    (600,  1, 64, 1, 1, 0.25, None),
    (1000, 0, 52, 2, 2, 0.40, None),
    (256,  0, 13, 1, 1, 0.20, 6.0),
    (400,  1, 48, 2, 1, 0.25, None),
    (1368, 0, 64, 4, 2, 0.50, 24.0),
    (104,  0, 7,  2, 2, 0.30, None),
    (800,  0, 40, 1, 1, 0.30, None),
    (200,  1, 24, 3, 2, 0.20, None),
]

STAGES = ("fetched", "streaming", "combining", "decoding", "writing out")
TRIGGERS = ("random", "input end", "output", "random")


# =============================================================================
# Jobs
# =============================================================================


class Contexts:
    """Hands out each HARQ context once, so an aborted job is alone on its context."""

    def __init__(self, first=1):
        self.next = first

    def take(self):
        ctx = self.next
        self.next += 1
        assert ctx < 64, "the test ran out of HARQ contexts"
        return ctx


def first_transmission(shape, ctx, seed):
    tbs, bg2, zc, mod, layers, rate, snr = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr, iter_max=4,
                 et_en=seed % 2, ctx=ctx, seed=seed, rnti=0x3000 + seed % 4096, new_ctx=1, ndi=1)
    job.extra["shape"] = (shape, seed)
    return job


def retransmission(job):
    """RV2 of the same TB on the same context, NDI unchanged."""
    (tbs, bg2, zc, mod, layers, rate, snr), seed = job.extra["shape"]
    again = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=4,
                   ctx=job.desc.ctx, seed=seed, rnti=0x3000 + seed % 4096, rv=2, new_ctx=0,
                   ndi=1, n_re=job.desc.n_re, name=f"RV2 of A={tbs} on context {job.desc.ctx}")
    again.extra["shape"] = job.extra["shape"]
    return again


# =============================================================================
# One trial: a batch in flight, an abort, the checks and the follow-ups
# =============================================================================


def stage_at(events, cycle):
    """Stage of a job at a cycle, as far as the ports show it.

    Combining runs from the packet's last beat to the first write-back
    burst, and decoding from there to the first payload burst.
    """
    output = events.get("payload_aw", events.get("record_aw", cycle + 1))
    if cycle < events.get("start", cycle + 1):
        return "fetched"
    if cycle <= events.get("tlast", cycle):
        return "streaming"
    if cycle < min(events.get("writeback_aw", output), output):
        return "combining"
    if cycle < output:
        return "decoding"
    return "writing out"


def judge(harness, job, mark, targets):
    """'unmarked', 'marked' or 'either' for a job and an abort answered at cycle mark."""
    if job not in targets:
        return "unmarked"
    events = harness.events(job)
    retired = events.get("record_b")
    if retired is not None and retired < mark - MARGIN:
        return "unmarked"
    if "ar" not in events or events["ar"] > mark + MARGIN:
        return "unmarked"
    if events.get("r") is None or events["r"] >= mark - MARGIN:
        return "either"
    if retired is not None and retired <= mark + MARGIN:
        return "either"
    if events.get("record_aw") is not None and events["record_aw"] < mark + MARGIN:
        return "either"
    return "marked"


async def wait_for(harness, jobs, event, limit=20_000):
    """The first job of jobs that has reached a port event ("tlast", "payload_aw")."""
    log = harness.log
    for _ in range(limit):
        for job in jobs:
            if event == "tlast" and len(log.tlast) > job.extra["packet"]:
                return job
            if event != "tlast" and event in harness.events(job):
                return job
        await harness.wait_cycles(1)
    raise AssertionError(f"no job reached {event}")


def own_writeback_beats(harness, job):
    """Write-back beats of a job whose context has a queued job behind it.

    Both write the same lines, and the queued job's bursts start again from
    the first line with its own data, so the job's bursts are the leading run
    in address order that carries the job's image.
    """
    if not job.extra.get("shared"):
        return harness.writeback_beats(job)
    params = job.result.params
    images = dict(job.result.softbuf_writes)
    low = cb_address(params, 0)
    beats = 0
    last = -1
    for address, data, _ in harness.memory.watched:
        start = cb_address(params, (address - low) // params.cb_stride)
        image = images.get(start, b"")
        if address <= last or data != image[address - start:address - start + len(data)]:
            break
        last = address
        beats += len(data) // 32
    return beats


def check_batch(harness, jobs, mark, targets, stages):
    """Records and payloads of a batch against an abort answered at cycle mark.

    Returns the failures, the state each job left its context in ("readable"
    or "lost") and a note per job for the log. An aborted job leaves its
    context unreadable exactly when the mark stopped some of its write-back.
    """
    failures = []
    states = {}
    notes = []
    for job in jobs:
        verdict = judge(harness, job, mark, targets)
        notes.append(f"job {job.number} {verdict}")
        states[job.number] = "readable"
        if verdict == "unmarked":
            errors = harness.check_exact(job)
        else:
            errors = []
            aborted = verdict == "marked" or bool(harness.check_exact(job))
            cut = False
            if not job.result.params.param_err:
                cut = own_writeback_beats(harness, job) < harness.full_writeback_beats(job)
                states[job.number] = "lost" if cut else "readable"
                if cut and not aborted:
                    errors.append("write-back cut without ABORTED in the record")
            if aborted:
                job.extra["aborted"] = True
                errors, decoded = harness.check_aborted(job)
                if cut:
                    harness.uncertain_softbufs(job)
                stage = stage_at(harness.events(job), mark)
                notes[-1] += (f" while {stage}, {decoded} of {job.result.params.c} CBs decoded,"
                              f" context {states[job.number]}")
                if verdict == "marked":
                    stages.add(stage)
        failures += [f"job {job.number} ({job.name}, {verdict}): {e}" for e in errors]
    return failures, states, notes


async def trial(harness, contexts, draw, seed, mode, stages, rejected=False, trigger="random",
                carried=None, queue="retransmission"):
    """A batch of four or five jobs, one abort, then follow-ups on the aborted contexts.

    The abort comes at a random cycle, or a few random cycles after the last
    beat of the victim's packet ("input end") or after the first payload
    burst of the batch ("output"), so that jobs are also caught while they
    combine and while their results are written out. A job carried over from
    the last trial is retransmitted in the batch, so that some aborts meet a
    prefetch. With one index aborted, a retransmission of the victim or new
    data on its context is queued behind it (queue). Returns the fresh job
    of the follow-ups.
    """
    block = harness.block
    jobs = []
    for n in range(4):
        shape = SHAPES[draw.randrange(len(SHAPES))]
        jobs.append(first_transmission(shape, contexts.take(), seed + n))
    if carried is not None:
        jobs[1] = retransmission(carried)
    if rejected:
        jobs.insert(2, raw_job(Descriptor(tbs=404, n_re=60, bg2=1, mod=2, iter_max=4, zc=48,
                                          ctx=contexts.take()), name="rejected TBS"))
    accepted = [job for job in jobs if job.name != "rejected TBS"]
    victim = accepted[draw.randrange(len(accepted))]
    queued = None
    base = block.retired
    for job in jobs:
        harness.place(job)
    if mode == "one" and trigger != "output" and queue == "retransmission":
        queued = harness.place_followup(retransmission(victim), "either")
    elif mode == "one" and trigger != "output":
        shape = victim.extra["shape"][0]
        queued = harness.place(first_transmission(shape, victim.desc.ctx, seed + 9))
    harness.memory.watch = None
    if queued is not None:
        params = victim.result.params
        victim.extra["shared"] = True
        harness.memory.watch_writes(cb_address(params, 0), cb_address(params, params.c))
    await harness.post()
    for job in jobs + ([queued] if queued else []):
        await block.send(job)
    if trigger == "output":
        victim = await wait_for(harness, accepted, "payload_aw")
        await harness.wait_cycles(draw.randrange(0, 40))
    elif trigger == "input end":
        await wait_for(harness, [victim], "tlast")
        await harness.wait_cycles(draw.randrange(0, 8))
    else:
        await harness.wait_cycles(draw.randrange(20, 2600))

    if mode == "all":
        targets = list(jobs)
        mark = await harness.abort(ABORT_ALL)
    else:
        targets = [job for job in jobs if job.index == victim.index]
        mark = await harness.abort(victim.index)
        if draw.random() < 0.4:
            await harness.abort(victim.index)
    await block.wait_completed(base + len(jobs) + (1 if queued else 0))
    for job in jobs + ([queued] if queued else []):
        job.extra["retired"] = True

    failures, states, notes = check_batch(harness, jobs, mark, targets, stages)

    # a queued retransmission combines only a buffer written back in full,
    # and queued new data is never touched by the abort
    if queued is not None and queue != "retransmission":
        failures += [f"queued job {queued.number}: {e}" for e in harness.check_exact(queued)]
        notes.append(f"queued new data job {queued.number}")
    elif queued is not None:
        errors = harness.settle_followup(queued)
        lost = bool(queued.result.status & record.HARQ_LOST)
        if states[victim.number] == "lost" and not lost:
            errors.append("combined the buffer of an aborted job whose write-back was cut")
        if states[victim.number] == "readable" and lost:
            errors.append("HARQ_LOST after a job that wrote its buffer back in full")
        notes.append(f"queued job {queued.number} {'lost' if lost else 'combined'}")
        failures += [f"queued job {queued.number} ({queued.name}): {e}" for e in errors]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    cocotb.log.info("abort %s at cycle %d: %s", mode, mark, "; ".join(notes))
    assert not failures, f"abort at cycle {mark}:\n" + "\n".join(failures)

    # follow-ups: retransmissions on the aborted contexts and one fresh job
    followups = [(job, states[job.number]) for job in jobs
                 if job.extra.get("aborted") and not job.result.params.param_err
                 and not (queued and job is victim)]
    if queued is not None and queue != "retransmission":
        followups.append((queued, "readable"))
    after = [harness.place(retransmission(job)) if state == "readable"
             else harness.place_followup(retransmission(job), state) for job, state in followups]
    fresh = first_transmission(SHAPES[seed % len(SHAPES)], contexts.take(), seed + 50)
    after.append(harness.place(fresh))
    base = block.retired
    await harness.post()
    for job in after:
        await block.send(job)
    await block.wait_completed(base + len(after))
    for job in after:
        job.extra["retired"] = True
    failures = []
    for (_, state), job in zip(followups, after):
        errors = harness.settle_followup(job)
        if state == "lost" and not job.result.status & record.HARQ_LOST:
            errors.append("combined the buffer of an aborted job whose write-back was cut")
        if state == "readable" and job.result.status & (record.HARQ_LOST | record.NEW_DATA):
            errors.append("did not combine the buffer of a context left readable")
        failures += [f"follow-up job {job.number} ({job.name}, {state}): {e}" for e in errors]
    failures += [f"job {fresh.number}: {e}" for e in harness.check_exact(fresh)]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, "after the abort:\n" + "\n".join(failures)
    return fresh


async def start(dut, salt):
    harness = Harness(dut, P, ring_size=6, read_latency=40, write_latency=60)
    await harness.start(3_000_000)
    harness.memory.backpressure(0.3, salt=salt)
    harness.block.stream.stall(0.45, salt=salt + 7)
    return harness


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def abort_one_job_at_random_cycles(dut):
    """ABORT of one descriptor index at random cycles; other jobs and contexts unharmed."""
    harness = await start(dut, 31)
    draw = rng(41)
    contexts = Contexts()
    stages = set()
    carried = None
    for number, trigger in enumerate(TRIGGERS):
        carried = await trial(harness, contexts, draw, 7000 + 100 * number, "one", stages,
                              trigger=trigger, carried=carried,
                              queue="new data" if number % 2 else "retransmission")
    cocotb.log.info("marked jobs were aborted while %s", sorted(stages))


@cocotb.test()
async def abort_all_at_random_cycles(dut):
    """ABORT with ALL at random cycles with jobs in every stage, a rejected job among them."""
    harness = await start(dut, 51)
    draw = rng(61)
    contexts = Contexts()
    stages = set()
    carried = None
    for number, trigger in enumerate(TRIGGERS):
        carried = await trial(harness, contexts, draw, 8000 + 100 * number, "all", stages,
                              rejected=number % 3 == 1, trigger=trigger, carried=carried)
    missing = [stage for stage in STAGES if stage not in stages]
    assert not missing, f"no job was aborted while {missing}"


@cocotb.test()
async def abort_of_retired_and_unfetched_jobs(dut):
    """ABORT of an index whose job retired or is not fetched yet has no effect."""
    harness = await start(dut, 71)
    block = harness.block
    contexts = Contexts()
    first = [first_transmission(SHAPES[n], contexts.take(), 9000 + n) for n in range(3)]
    await harness.submit(first)
    await block.wait_completed(len(first))

    # the retired job's index, and the index the next job will take
    await harness.abort(first[0].index)
    await harness.abort(block.tail)
    await harness.abort(block.tail)
    later = [first_transmission(SHAPES[3 + n], contexts.take(), 9100 + n) for n in range(3)]
    await harness.submit(later)
    await block.wait_completed(len(first) + len(later))
    failures = []
    for job in first + later:
        job.extra["retired"] = True
        failures += [f"job {job.number}: {e}" for e in harness.check_exact(job)]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, "\n".join(failures)


@cocotb.test()
async def abort_all_while_halted(dut):
    """ABORT with ALL while a descriptor read error holds the ring; RESUME then runs on.

    The jobs in slots are marked, the failed index is not fetched yet and must
    decode in full after RESUME, as must every later job.
    """
    harness = await start(dut, 91)
    block = harness.block
    regs = harness.regs
    contexts = Contexts()
    jobs = [first_transmission(SHAPES[n], contexts.take(), 9500 + n) for n in (0, 3, 6)]
    held = first_transmission(SHAPES[1], contexts.take(), 9510)
    later = [first_transmission(SHAPES[2], contexts.take(), 9520)]
    for job in jobs + [held] + later:
        harness.place(job)
    ring = ring_address(block.layout, held.index)
    harness.memory.fail_reads(ring, ring + DESC_BYTES)
    await harness.post()
    for job in jobs + [held] + later:
        await block.send(job)
    for _ in range(400):
        if await regs.read_ok(STATUS) & HALTED:
            break
        await harness.wait_cycles(10)
    else:
        raise AssertionError("the ring did not halt at the failed descriptor")
    mark = await harness.abort(ABORT_ALL)
    harness.memory.clear_errors()
    await regs.write_ok(CTRL, ENABLE | RESUME)
    await block.wait_completed(len(jobs) + 1 + len(later))
    await regs.write_ok(STATUS, DESC_ERR)
    await regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR)

    failures, _, notes = check_batch(harness, jobs, mark, jobs, set())
    for job in [held] + later:
        failures += [f"job {job.number}: {e}" for e in harness.check_exact(job)]
    for job in jobs + [held] + later:
        job.extra["retired"] = True
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, f"abort at cycle {mark}:\n" + "\n".join(failures)
    cocotb.log.info("abort all while halted at cycle %d: %s", mark, "; ".join(notes))
