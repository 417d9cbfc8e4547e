# =============================================================================
# multi_cb.py : abort and AXI error trials on TBs of four or more CBs
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.params import DESC_BYTES, derive
from alm_model.ratematch import cb_address, writeback_beats, writeback_length
from alm_model.recovery import cut_payload_errors
from alm_model.scenario import tb_job

from .driver import (IRQ_DESC_ERR, IRQ_DONE, IRQ_RECORD_ERR, IRQ_STATUS, PAYLOAD_GUARD,
                     RECORD_GUARD, RING_HEAD, ring_address)
from .recovery import (ABORT_ALL, CTRL, DESC_ERR, ENABLE, HALTED, MARGIN, RECORD_ERR, RESUME,
                       SKIP, STATUS, AwRaised, Harness, late_writebacks)

# Segmentation depends on Kcb only, so four CBs need K' above 2,886 on graph
# 2 and above 6,342 on graph 1, which no lifting size below 320 holds.
P = 320
WRITEBACK_ID = 2
BURST_BYTES = 16 * 32
RESPONSES = (AxiResp.SLVERR, AxiResp.DECERR)

# Five graph-2 CBs of Zc = 320 fill 81,920 bytes of a region, four graph-1
# CBs 86,016
SEEDED = 88 * 1024

# tbs, bg2, zc, mod, layers, rate
BG1_FOUR = [
    (26000, 0, 320, 4, 2, 0.88),
    (25600, 0, 320, 3, 2, 0.90),
    (27400, 0, 320, 4, 2, 0.90),
]
BG2_FOUR = [
    (12000, 1, 320, 3, 2, 0.85),
    (11520, 1, 320, 2, 2, 0.88),
    (12600, 1, 320, 4, 2, 0.80),
]
BG2_FIVE = (15616, 1, 320, 4, 2, 0.85)

# one CB each, beside the jobs under test
SIDE = [
    (1000, 0, 52,  2, 2, 0.45),
    (600,  1, 64,  1, 1, 0.30),
    (2000, 1, 224, 3, 1, 0.50),
]


# =============================================================================
# Jobs
# =============================================================================


class Contexts:
    """Hands out each HARQ context once, so a failing job is alone on its context."""

    def __init__(self, first=1):
        self.next = first

    def take(self):
        ctx = self.next
        self.next += 1
        assert ctx < 64, "the test ran out of HARQ contexts"
        return ctx


def transmission(shape, ctx, seed, rv=0, new_ctx=1, n_re=None, iter_max=3):
    tbs, bg2, zc, mod, layers, rate = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=iter_max,
                 ctx=ctx, seed=seed, rnti=0x7000 + ctx, rv=rv, new_ctx=new_ctx, ndi=1, n_re=n_re,
                 et_en=1 - seed % 2)
    job.extra["shape"] = (shape, seed)
    return job


def again(job, rv):
    """A retransmission of job's TB on its context; RV alone need not decode."""
    shape, seed = job.extra["shape"]
    retx = transmission(shape, job.desc.ctx, seed, rv=rv, new_ctx=0, n_re=job.desc.n_re)
    retx.noiseless = False
    return retx


def positions(c):
    """The first, a middle and the last CB."""
    return (0, c // 2, c - 1)


async def start(dut, salt, watchdog=400_000):
    harness = Harness(dut, P, seeded=SEEDED, ring_size=8, read_latency=40, write_latency=60)
    await harness.start(watchdog, salt=salt)
    harness.aw_raised = AwRaised(dut, harness.log)
    harness.memory.backpressure(0.3, salt=salt)
    harness.block.stream.stall(0.3, salt=salt + 7)
    return harness


async def run(harness, jobs, faults=None):
    block = harness.block
    base = block.retired
    await harness.submit(jobs, faults)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True


def hits(harness, kind, start, end):
    return [hit for hit in harness.memory.errors.hits
            if hit[0] == kind and start <= hit[1] < end]


async def finish(harness, jobs, exact=None):
    """Records, payloads, every context's whole region and the idle state."""
    failures = []
    for job in jobs:
        job.extra["retired"] = True
        check = exact(job) if exact else None
        errors = harness.check_exact(job) if check is None else check
        failures += [f"job {job.number} ({job.name}): {e}" for e in errors]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, "\n".join(failures)


# =============================================================================
# Abort
# =============================================================================


def judge(harness, job, mark):
    """'unmarked', 'marked' or 'either' for a job whose index an abort at mark named."""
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


def writeback_rules(harness, job):
    """Errors of the job's write-back against the per-CB rules, and the CBs written.

    Each CB is written back in full in address order or not at all, and the
    written CBs form a leading run.
    """
    params = job.result.params
    length = writeback_length(params, params.hw_new)
    whole = list(range(0, length, BURST_BYTES))
    errors = []
    written = []
    for cb, bursts in harness.writeback_bursts(job).items():
        if not bursts:
            continue
        offsets = [offset for _, offset, _ in bursts]
        issued = sum(beats for _, _, beats in bursts)
        if offsets != whole or issued != writeback_beats(params, params.hw_new):
            errors.append(f"CB {cb} write-back bursts at {offsets}, expected all of {whole}")
        written.append(cb)
    if written != list(range(len(written))):
        errors.append(f"CBs {written} written back, not a leading run")
    return errors, written


def prefetch_rules(harness, job):
    """A combined retransmission reads each CB in full or not at all, leading CBs first."""
    params = job.result.params
    if job.result.as_new or params.param_err:
        return []
    length = writeback_length(params, params.hw_old)
    errors = []
    read = []
    for cb in range(params.c):
        low = cb_address(params, cb)
        beats = sum(entry[3] for entry in harness.log.reads_of(low, low + params.cb_stride, 1)
                    if entry[0] >= job.extra["posted"])
        if beats and beats != writeback_beats(params, params.hw_old):
            errors.append(f"CB {cb} prefetched {beats} beats for {length} bytes")
        if beats:
            read.append(cb)
    if read != list(range(len(read))):
        errors.append(f"CBs {read} prefetched, not a leading run")
    return errors


async def abort_trial(harness, contexts, draw, seed, victims, everything=False, retransmit=False):
    """Jobs of four or five CBs aborted at a random cycle beside a one-CB job, then follow-ups.

    victims are shapes. With everything set the abort names every slot,
    otherwise the first victim's index. With retransmit set the first
    victim is an RV2 retransmission, so the abort may meet its prefetch.
    Returns (C, decoded, written) of every job the abort reached.
    """
    block = harness.block
    jobs = [transmission(shape, contexts.take(), seed + n) for n, shape in enumerate(victims)]
    earlier = []
    if retransmit:
        earlier = [jobs[0]]
        await run(harness, earlier)
        jobs[0] = again(jobs[0], rv=2)
    victim = jobs[0]
    side = transmission(SIDE[draw.randrange(len(SIDE))], contexts.take(), seed + 9)
    jobs.insert(draw.randrange(len(jobs) + 1), side)
    base = block.retired
    await harness.submit(jobs)

    # a random cycle from the victim's first beat to about its record
    params = victim.result.params
    span = len(victim.beats) + params.c * 300
    log = harness.log
    for _ in range(100_000):
        if len(log.starts) > victim.extra["packet"]:
            break
        await harness.wait_cycles(1)
    else:
        raise AssertionError(f"job {victim.number} never started its packet")
    await harness.wait_cycles(draw.randrange(0, span))
    targets = {job.number for job in jobs} if everything else {victim.number}
    mark = await harness.abort(ABORT_ALL if everything else victim.index)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True

    failures = [f"job {job.number} before the abort: {e}" for job in earlier
                for e in harness.check_exact(job)]
    notes = []
    states = {}
    reached = []
    for job in jobs:
        verdict = judge(harness, job, mark) if job.number in targets else "unmarked"
        c = job.result.params.c
        if verdict == "unmarked":
            errors = harness.check_exact(job)
            written = list(range(c))
            aborted = False
        else:
            errors, written = writeback_rules(harness, job)
            errors += prefetch_rules(harness, job)
            aborted = verdict == "marked" or bool(harness.check_exact(job))
            if aborted:
                found, decoded = harness.check_aborted(job)
                errors += found
                reached.append((c, decoded, len(written)))
                notes.append(f"job {job.number} ({verdict}) {decoded} of {c} CBs decoded, "
                             f"{len(written)} written back")
            elif len(written) < c:
                errors.append("write-back cut without ABORTED in the record")
            harness.settle_writeback(job, set(written))
        states[job.number] = "readable" if len(written) == c else "lost"
        failures += [f"job {job.number} ({job.name}, {verdict}): {e}" for e in errors]
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    kind = "all" if everything else "one"
    assert not failures, f"abort {kind} at cycle {mark}:\n" + "\n".join(failures)
    events = harness.events(victim)
    cocotb.log.info("abort %s at cycle %d, job %d from cycle %d to %s: %s", kind, mark,
                    victim.number, events.get("start", -1), events.get("record_b"),
                    "; ".join(notes) or "no job aborted")

    # a retransmission on every context the abort reached, and a fresh job
    followups = []
    for job in jobs:
        if job.number in targets:
            followup = again(job, rv=3)
            if states[job.number] == "lost":
                harness.place_followup(followup, "lost")
            else:
                harness.place(followup)
            followups.append((followup, states[job.number]))
    fresh = harness.place(transmission(victims[0], contexts.take(), seed + 50))
    base = block.retired
    await harness.post()
    for job, _ in followups:
        await block.send(job)
    await block.send(fresh)
    await block.wait_completed(base + len(followups) + 1)
    for job, state in followups:
        lost = bool(job.result.status & record.HARQ_LOST)
        assert lost == (state == "lost"), "model: follow-up class differs from the context state"
    await finish(harness, [job for job, _ in followups] + [fresh])
    return reached


# =============================================================================
# HARQ errors
# =============================================================================


async def prefetch_errors(harness, contexts, seed, shapes):
    """A prefetch error in the first, a middle and the last CB of three retransmissions.

    Each failing CB alone is combined as new data, every other CB is read in
    full, HARQ_RD_ERR is set and the context stays readable.
    """
    block = harness.block
    firsts = [transmission(shape, contexts.take(), seed + n) for n, shape in enumerate(shapes)]
    await run(harness, firsts)

    retx = [again(job, rv=2 + n % 2) for n, job in enumerate(firsts)]
    failing = []
    for n, job in enumerate(retx):
        params = firsts[n].result.params
        cb = positions(params.c)[n]
        failing.append((job, cb))
        harness.place(job, {"read_errors": (cb,)})
        low = cb_address(params, cb)
        # one beat inside the CB's second burst fails once
        harness.memory.fail_reads(low + BURST_BYTES + 32 * n, low + BURST_BYTES + 32 * n + 32,
                                  RESPONSES[n % 2], count=1)
    side = harness.place(transmission(SIDE[0], contexts.take(), seed + 9))
    base = block.retired
    await harness.post()
    for job in retx + [side]:
        await block.send(job)
    await block.wait_completed(base + len(retx) + 1)
    harness.memory.clear_errors()

    errors = []
    for job, cb in failing:
        params = job.result.params
        low = cb_address(params, cb)
        if not hits(harness, "read", low, low + params.cb_stride):
            errors.append(f"job {job.number}: no prefetch read of CB {cb} failed")
        if not job.result.status & record.HARQ_RD_ERR:
            errors.append(f"job {job.number}: model sets no HARQ_RD_ERR")
        flags = [entry.read_error for entry in job.result.cbs]
        if flags != [r == cb for r in range(params.c)]:
            errors.append(f"job {job.number}: model read errors {flags}")
        length = writeback_length(params, params.hw_old)
        for other in range(params.c):
            if other == cb:
                continue
            start = cb_address(params, other)
            reads = harness.log.reads_of(start, start + params.cb_stride, 1)
            beats = sum(entry[3] for entry in reads if entry[0] >= job.extra["posted"])
            if beats * 32 != length:
                errors.append(f"job {job.number}: CB {other} prefetched {beats * 32} of "
                              f"{length} bytes")
    assert not errors, "\n".join(errors)
    cocotb.log.info("prefetch errors in CBs %s", [(job.result.params.c, cb) for job, cb in failing])

    thirds = [again(job, rv=3 - n % 2) for n, job in enumerate(firsts)]
    await run(harness, thirds)
    for job in thirds:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: a prefetch error made the context unreadable"
    await finish(harness, firsts + retx + [side] + thirds)


async def write_back_errors(harness, contexts, seed, shapes):
    """A write-back error in the first, a middle and the last CB of three jobs.

    The failing CB's later bursts are not issued after the response, every
    other CB is written back in full, HARQ_WR_ERR is set, and the
    retransmission queued behind each becomes new data with HARQ_LOST.
    """
    block = harness.block
    failing = [transmission(shape, contexts.take(), seed + n) for n, shape in enumerate(shapes)]
    queued = [again(job, rv=2) for job in failing]
    cut = []
    for n, job in enumerate(failing):
        params = derive(job.desc, p=P)
        cb = positions(params.c)[n]
        cut.append((job, cb))
        harness.place(job, {"write_errors": (cb,)})
        params = job.result.params
        low = cb_address(params, cb) + BURST_BYTES * (n % 2)
        harness.memory.fail_writes(low, low + 32, RESPONSES[n % 2], count=1)
    side = harness.place(transmission(SIDE[1], contexts.take(), seed + 9))
    for job in queued:
        harness.place(job)
    jobs = failing + [side] + queued
    base = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(base + len(jobs))
    harness.memory.clear_errors()

    errors = []
    log = harness.log
    aws = [entry for entry in log.aw if entry[1] == WRITEBACK_ID]
    bs = [entry for entry in log.b if entry[1] == WRITEBACK_ID]
    for job, cb in cut:
        params = job.result.params
        length = writeback_length(params, params.hw_new)
        whole = list(range(0, length, BURST_BYTES))
        low = cb_address(params, cb)
        failed = hits(harness, "write", low, low + params.cb_stride)
        if not failed:
            errors.append(f"job {job.number}: no write-back burst of CB {cb} failed")
            continue

        # write responses of one ID return in AW order
        number = next(n for n, entry in enumerate(aws)
                      if entry[2] == failed[0][1] and entry[0] >= job.extra["posted"])
        answered = bs[number][0]
        failed_offset = failed[0][1] - low

        # the queued job writes the same lines again from CB 0, after every
        # response of this job, so this job's bursts lead in each CB
        issued = harness.writeback_bursts(job)
        for other in range(params.c):
            offsets = [offset for _, offset, _ in issued[other]]
            if other != cb and offsets[:len(whole)] != whole:
                errors.append(f"job {job.number}: CB {other} bursts at {offsets}, expected "
                              f"{whole} first")
        own = issued[cb]
        restart = next((n for n in range(1, len(own)) if own[n][1] == 0), len(own))
        own = own[:restart]
        offsets = [offset for _, offset, _ in own]
        if offsets != whole[:len(offsets)] or failed_offset not in offsets:
            errors.append(f"job {job.number}: CB {cb} bursts at {offsets}, expected a leading "
                          f"run of {whole} through {failed_offset}")
        later = [(cycle, offset) for cycle, offset, _ in own if offset > failed_offset]
        late, waited = late_writebacks(harness, answered, low, later)
        cocotb.log.info("job %d CB %d: error response at cycle %d, later bursts %s, "
                        "not judged after an output AW %s", job.number, cb, answered,
                        later, waited)
        if late:
            errors.append(f"job {job.number}: CB {cb} bursts (AWVALID, handshake, offset) "
                          f"{late} raised more than the stop bound after the error response "
                          f"at cycle {answered}")
        if not job.result.status & record.HARQ_WR_ERR:
            errors.append(f"job {job.number}: model sets no HARQ_WR_ERR")
    for job in queued:
        if not job.result.status & record.HARQ_LOST or not job.result.status & record.NEW_DATA:
            errors.append(f"queued job {job.number}: model does not class it HARQ_LOST")
    assert not errors, "\n".join(errors)
    cocotb.log.info("write-back errors in CBs %s", [(job.result.params.c, cb) for job, cb in cut])

    thirds = [again(job, rv=3) for job in queued]
    await run(harness, thirds)
    for job in thirds:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST)
    await finish(harness, jobs + thirds)


# =============================================================================
# Payload, record and descriptor errors
# =============================================================================


def payload_line(job, cb):
    """Offset of the 32-byte payload line that holds the middle of CB cb's data bits."""
    params = job.result.params
    bits = params.k_prime - 24
    middle = min(cb * bits + bits // 2, job.desc.tbs - 1)
    return middle // 8 // 32 * 32


async def payload_errors(harness, contexts, seed, shapes):
    """A payload error on a line of the first, a middle and the last CB's bytes.

    Bytes before the failed burst match the model, every later line is the
    model's or unwritten, OUT_WR_ERR is set and HARQ is not touched, so the
    retransmission combines.
    """
    block = harness.block
    failing = [transmission(shape, contexts.take(), seed + n) for n, shape in enumerate(shapes)]
    offsets = []
    for n, job in enumerate(failing):
        harness.place(job, {"out_error": True})
        cb = positions(job.result.params.c)[n]
        line = payload_line(job, cb)
        offsets.append((job, cb, line))
        out = job.desc.out_addr
        harness.memory.fail_writes(out + line, out + line + 32, RESPONSES[n % 2])
    side = harness.place(transmission(SIDE[2], contexts.take(), seed + 9))
    jobs = failing + [side]
    base = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(base + len(jobs))
    harness.memory.clear_errors()

    errors = {}
    for job, cb, line in offsets:
        out = job.desc.out_addr
        failed = hits(harness, "write", out, out + job.desc.tbs // 8)
        assert failed, f"job {job.number}: no payload burst failed"
        errors[job.number] = failed[0][1] - out
    cocotb.log.info("payload errors at CB, line and burst offset %s",
                    [(cb, line, errors[job.number]) for job, cb, line in offsets])

    def exact(job):
        if job.number not in errors:
            return None
        desc = job.desc
        found = [e for e in harness.check_exact(job) if not e.startswith("payload")]
        return found + cut_payload_errors(block.memory.read(desc.out_addr, desc.tbs // 8),
                                          job.result.payload, PAYLOAD_GUARD, errors[job.number])

    retx = [again(job, rv=2) for job in failing]
    await run(harness, retx)
    for job in retx:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST)
    await finish(harness, jobs + retx, exact)


async def record_error(harness, contexts, seed, shape):
    """A record write error on a job of four or more CBs, whose record takes two beats."""
    block = harness.block
    regs = harness.regs
    failing = transmission(shape, contexts.take(), seed)
    side = transmission(SIDE[0], contexts.take(), seed + 1)
    for job in (failing, side):
        harness.place(job)
    record_addr = failing.desc.record_addr
    harness.memory.fail_writes(record_addr, record_addr + 256, RESPONSES[seed % 2])
    base = block.retired
    await harness.post()
    for job in (failing, side):
        await block.send(job)
    await block.wait_completed(base + 2)
    harness.memory.clear_errors()
    assert hits(harness, "write", record_addr, record_addr + 256), "no record write failed"
    assert failing.result.record.beats() == 2, "model: the record is not two beats"
    status = await regs.read_ok(STATUS)
    assert status & (RECORD_ERR | HALTED) == RECORD_ERR, f"STATUS {status:#x}"
    assert await regs.read_ok(IRQ_STATUS) & IRQ_RECORD_ERR, "IRQ_STATUS.RECORD_ERR clear"
    await regs.write_ok(IRQ_STATUS, IRQ_RECORD_ERR)
    await regs.write_ok(STATUS, RECORD_ERR)

    def exact(job):
        if job is not failing:
            return None
        found = [e for e in harness.check_exact(job) if not e.startswith("record")
                 and not e.startswith("bytes past the record")]
        if block.memory.read(record_addr, 256) != bytes([RECORD_GUARD]) * 256:
            found.append("the failed record burst wrote memory")
        return found

    retx = again(failing, rv=2)
    await run(harness, [retx])
    assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
    await finish(harness, [failing, side, retx], exact)
    cocotb.log.info("record error on job %d of %d CBs", failing.number, failing.result.params.c)


async def descriptor_error(harness, contexts, seed, shapes, command):
    """A failed descriptor read of a four-CB job while four-CB jobs run; RESUME or SKIP.

    With RESUME the failed job is fetched again and decodes in full. With
    SKIP it is written off: no record or payload, its packet is dropped, and
    the retransmission behind it combines the earlier job's buffer.
    """
    block = harness.block
    regs = harness.regs
    before = [transmission(shape, contexts.take(), seed + n) for n, shape in enumerate(shapes)]
    ctx = before[0].desc.ctx
    failing = transmission(shapes[-1], ctx if command == SKIP else contexts.take(), seed + 5)
    retx = again(before[0], rv=2)
    after = [retx, transmission(SIDE[1], contexts.take(), seed + 7)]
    for job in before:
        harness.place(job)
    if command == SKIP:
        harness.place_written_off(failing)
    else:
        harness.place(failing)
    for job in after:
        harness.place(job)
    ring = ring_address(block.layout, failing.index)
    response = RESPONSES[seed % 2]
    harness.memory.fail_reads(ring, ring + DESC_BYTES, response)
    await harness.post()
    for job in before + [failing] + after:
        await block.send(job)

    # halted at the failed index while the earlier jobs run
    done = block.retired
    for _ in range(2000):
        status = await regs.read_ok(STATUS)
        if status & HALTED:
            break
        await harness.wait_cycles(20)
    assert status & (HALTED | DESC_ERR) == HALTED | DESC_ERR, f"STATUS {status:#x}, no halt"
    assert await regs.read_ok(RING_HEAD) == failing.index, "RING_HEAD moved past the failed index"
    cocotb.log.info("ring halted at index %d at cycle %d", failing.index, harness.log.cycle)
    await block.wait_completed(done + len(before))
    assert await regs.read_ok(RING_HEAD) == failing.index
    assert await regs.read_ok(IRQ_STATUS) & IRQ_DESC_ERR

    harness.memory.clear_errors()
    await regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR | IRQ_DONE)
    await regs.write_ok(CTRL, ENABLE | command)
    await block.wait_completed(done + len(before) + 1 + len(after))
    assert await regs.read_ok(RING_HEAD) == block.tail
    await regs.write_ok(STATUS, DESC_ERR)
    checked = before + after
    if command == SKIP:
        desc = failing.desc
        assert block.memory.read(desc.record_addr, 256) == bytes([RECORD_GUARD]) * 256, \
            "the written-off descriptor wrote a record"
        size = desc.tbs // 8 + 64
        assert block.memory.read(desc.out_addr, size) == bytes([PAYLOAD_GUARD]) * size, \
            "the written-off descriptor wrote payload"
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: the retransmission after a written-off descriptor did not combine"
    else:
        checked.append(failing)
    await finish(harness, checked)


__all__ = ["P", "BG1_FOUR", "BG2_FOUR", "BG2_FIVE", "SIDE", "Contexts", "start", "abort_trial",
           "prefetch_errors", "write_back_errors", "payload_errors", "record_error",
           "descriptor_error", "RESUME", "SKIP"]
