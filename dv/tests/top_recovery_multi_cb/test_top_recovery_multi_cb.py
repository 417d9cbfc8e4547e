# =============================================================================
# test_top_recovery_multi_cb.py : abort and AXI errors on jobs of three CBs
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.ratematch import cb_address, writeback_length
from alm_model.recovery import cut_payload_errors
from alm_model.scenario import tb_job
from tb.driver import PAYLOAD_GUARD
from tb.multi_cb import Contexts, finish, hits, judge, run, writeback_rules
from tb.recovery import AwRaised, Harness, late_writebacks
from tb.seeds import rng

P = 288
WRITEBACK_ID, OUTPUT_ID = 2, 3
BURST_BYTES = 16 * 32

# Three CBs of Zc = 288 on graph 2 fill 44544 bytes of a context's region
SEEDED = 48 * 1024

# tbs, bg2, zc, mod, layers, rate; each gives C = 3
MULTI = [
    (7680, 1, 288, 2, 2, 0.70),
    (7800, 1, 288, 4, 1, 0.75),
    (7704, 1, 288, 3, 2, 0.70),
]

# one CB each, beside the jobs under test
SIDE = [
    (1000, 0, 52,  2, 2, 0.45),
    (600,  1, 64,  1, 1, 0.30),
    (2000, 1, 224, 3, 1, 0.50),
]


# =============================================================================
# Jobs
# =============================================================================


def transmission(shape, ctx, seed, rv=0, new_ctx=1, n_re=None):
    tbs, bg2, zc, mod, layers, rate = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=3, ctx=ctx,
                 seed=seed, rnti=0x6000 + ctx, rv=rv, new_ctx=new_ctx, ndi=1, n_re=n_re,
                 et_en=seed % 2)
    job.extra["shape"] = (shape, seed)
    return job


def again(job, rv):
    """A retransmission of job's TB on its context."""
    shape, seed = job.extra["shape"]
    return transmission(shape, job.desc.ctx, seed, rv=rv, new_ctx=0, n_re=job.desc.n_re)


async def start(dut, salt):
    harness = Harness(dut, P, seeded=SEEDED, ring_size=6, read_latency=40, write_latency=60)
    await harness.start(3_000_000, salt=salt)
    harness.aw_raised = AwRaised(dut, harness.log)
    harness.memory.backpressure(0.3, salt=salt)
    harness.block.stream.stall(0.3, salt=salt + 7)
    return harness


# =============================================================================
# Abort
# =============================================================================


async def reach(harness, job, trigger, draw, limit=40_000):
    """Wait until the job reaches the trigger's point, then a few random cycles."""
    log = harness.log
    for _ in range(limit):
        if trigger == "streaming" and len(log.starts) > job.extra["packet"]:
            return await harness.wait_cycles(draw.randrange(0, 500))
        if trigger.startswith("cb") and harness.writeback_bursts(job)[int(trigger[2:])]:
            return await harness.wait_cycles(draw.randrange(0, 30))
        if trigger == "payload" and "payload_aw" in harness.events(job):
            return await harness.wait_cycles(draw.randrange(0, 20))
        await harness.wait_cycles(1)
    raise AssertionError(f"job {job.number} never reached {trigger}")


async def abort_trial(harness, contexts, draw, seed, trigger, retransmit=False):
    """One three-CB job aborted at the trigger beside a one-CB job, then follow-ups.

    Returns (decoded, written) of the aborted job, or None when the abort
    missed it.
    """
    block = harness.block
    shape = MULTI[draw.randrange(len(MULTI))]
    ctx = contexts.take()
    victim = transmission(shape, ctx, seed)
    earlier = []
    if retransmit:
        earlier = [victim]
        await run(harness, earlier)
        victim = again(victim, rv=2)
        victim.noiseless = False
    side = transmission(SIDE[draw.randrange(len(SIDE))], contexts.take(), seed + 1)
    jobs = [victim, side] if draw.random() < 0.5 else [side, victim]
    base = block.retired
    await harness.submit(jobs)
    await reach(harness, victim, trigger, draw)
    mark = await harness.abort(victim.index)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True

    failures = [f"job {job.number} beside the abort: {e}" for job in earlier + [side]
                for e in harness.check_exact(job)]
    verdict = judge(harness, victim, mark)
    errors, written = writeback_rules(harness, victim)
    c = victim.result.params.c
    aborted = verdict == "marked" or bool(harness.check_exact(victim))
    decoded = c
    if aborted:
        found, decoded = harness.check_aborted(victim)
        errors += found
    elif len(written) < c:
        errors.append("write-back cut without ABORTED in the record")
    failures += [f"job {victim.number} ({victim.name}, {verdict}): {e}" for e in errors]
    harness.settle_writeback(victim, set(written))
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    assert not failures, f"abort at cycle {mark} ({trigger}):\n" + "\n".join(failures)
    state = "readable" if len(written) == c else "lost"
    cocotb.log.info("abort %s at cycle %d: job %d %s, %s, %d of %d CBs decoded, %d written back, "
                    "context %s", trigger, mark, victim.number, verdict,
                    "aborted" if aborted else "not aborted", decoded, c, len(written), state)

    # a retransmission on the context and a fresh job
    followup = again(victim, rv=3)
    followup.noiseless = False
    if state == "lost":
        harness.place_followup(followup, "lost")
    else:
        harness.place(followup)
    fresh = harness.place(transmission(SIDE[seed % len(SIDE)], contexts.take(), seed + 50))
    base = block.retired
    await harness.post()
    for job in (followup, fresh):
        await block.send(job)
    await block.wait_completed(base + 2)
    lost = bool(followup.result.status & record.HARQ_LOST)
    assert lost == (state == "lost"), "model: follow-up class differs from the context state"
    await finish(harness, [followup, fresh])
    return (decoded, len(written)) if aborted else None


@cocotb.test()
async def abort_of_three_cb_jobs(dut):
    """ABORT of a three-CB job while its CBs are at different stages.

    The record keeps the model's status for a leading run of decoded CBs,
    every CB is written back in full or not at all, unwritten CBs keep their
    old bytes, and the context stays readable only when all three were written.
    """
    harness = await start(dut, 131)
    draw = rng(141)
    contexts = Contexts()
    trials = [("streaming", False), ("cb0", False), ("cb1", False), ("cb1", True),
              ("cb2", False), ("payload", False)]
    outcomes = []
    for number, (trigger, retransmit) in enumerate(trials):
        outcome = await abort_trial(harness, contexts, draw, 12000 + 100 * number, trigger,
                                    retransmit)
        if outcome is not None:
            outcomes.append(outcome)
    cocotb.log.info("aborted jobs (decoded, written back): %s", outcomes)
    assert any(0 < decoded < 3 for decoded, _ in outcomes), "no abort left a CB half done"
    assert any(0 < written < 3 for _, written in outcomes), "no abort stopped a later CB's write-back"


# =============================================================================
# HARQ errors
# =============================================================================


@cocotb.test()
async def write_back_error_on_middle_cb(dut):
    """SLVERR on the second write-back burst of CB 1 of three.

    The rest of CB 1 is not issued after the response, CBs 0 and 2 are
    written back in full, HARQ_WR_ERR is set, and the retransmission queued
    behind it becomes new data with HARQ_LOST.
    """
    harness = await start(dut, 151)
    block = harness.block
    contexts = Contexts(10)
    ctx = contexts.take()
    failing = transmission(MULTI[0], ctx, 14000)
    side = transmission(SIDE[0], contexts.take(), 14001)
    queued = again(failing, rv=2)
    queued.noiseless = False
    harness.place(failing, {"write_errors": (1,)})
    harness.place(side)
    harness.place(queued)
    params = failing.result.params
    low = cb_address(params, 0)
    middle = cb_address(params, 1)
    harness.memory.fail_writes(middle + BURST_BYTES, middle + BURST_BYTES + 32, AxiResp.SLVERR,
                               count=1)
    harness.memory.watch_writes(low, cb_address(params, params.c))
    base = block.retired
    await harness.post()
    for job in (failing, side, queued):
        await block.send(job)
    await block.wait_completed(base + 3)
    harness.memory.clear_errors()
    assert hits(harness, "write", middle + BURST_BYTES, middle + BURST_BYTES + 32)
    assert failing.result.status & record.HARQ_WR_ERR
    assert queued.result.status & record.HARQ_LOST and queued.result.status & record.NEW_DATA

    # the failing job's bursts end where the queued job starts again from CB 0
    watched = harness.memory.watched
    first = [watched[0]]
    for burst in watched[1:]:
        if burst[0] <= first[-1][0]:
            break
        first.append(burst)
    images = dict(failing.result.softbuf_writes + failing.result.softbuf_cut)
    length = writeback_length(params, params.hw_new)
    failed_b = next(cycle for cycle, ident, resp in harness.log.b
                    if ident == WRITEBACK_ID and resp == int(AxiResp.SLVERR))
    issued = harness.writeback_bursts(failing)
    errors = []
    for cb in range(params.c):
        address = cb_address(params, cb)
        mine = [(a - address, data, bad) for a, data, bad in first
                if address <= a < address + params.cb_stride]
        offsets = [offset for offset, _, _ in mine]
        whole = list(range(0, length, BURST_BYTES))
        if cb == 1:
            if offsets[:2] != whole[:2] or offsets != whole[:len(offsets)] or not mine[1][2]:
                errors.append(f"CB 1 bursts at {offsets}, the second must fail")
            later = [(cycle, offset) for cycle, offset, _ in issued[1][:len(mine)]
                     if offset > BURST_BYTES]
            late, waited = late_writebacks(harness, failed_b, address, later)
            cocotb.log.info("CB 1: error response at cycle %d, later bursts %s, not judged "
                            "after an output AW %s", failed_b, later, waited)
            if late:
                errors.append(f"CB 1 bursts (AWVALID, handshake, offset) {late} raised more "
                              f"than the stop bound after the error response at {failed_b}")
        elif offsets != whole:
            errors.append(f"CB {cb} bursts at {offsets}, expected all of {whole}")
        for offset, data, bad in mine:
            if not bad and data != images[address][offset:offset + len(data)]:
                errors.append(f"CB {cb} burst at {offset:#x} differs from the model")
    assert not errors, "\n".join(errors)

    third = again(failing, rv=3)
    third.noiseless = False
    fresh = transmission(SIDE[1], contexts.take(), 14002)
    await run(harness, [third, fresh])
    assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST)
    await finish(harness, [failing, side, queued, third, fresh])


@cocotb.test()
async def prefetch_error_on_one_cb(dut):
    """DECERR on a prefetch burst of CB 1 of a three-CB retransmission.

    Only CB 1 is combined as new data, CBs 0 and 2 combine their stored
    bytes, HARQ_RD_ERR is set and the context stays readable.
    """
    harness = await start(dut, 161)
    contexts = Contexts(20)
    ctx = contexts.take()
    first = transmission(MULTI[1], ctx, 15000)
    await run(harness, [first, transmission(SIDE[2], contexts.take(), 15001)])

    retx = again(first, rv=2)
    retx.noiseless = False
    harness.place(retx, {"read_errors": (1,)})
    others = [harness.place(transmission(SIDE[n], contexts.take(), 15002 + n)) for n in (0, 1)]
    params = retx.result.params
    middle = cb_address(params, 1)
    harness.memory.fail_reads(middle + BURST_BYTES, middle + BURST_BYTES + 32, AxiResp.DECERR,
                              count=1)
    block = harness.block
    base = block.retired
    await harness.post()
    for job in [retx] + others:
        await block.send(job)
    await block.wait_completed(base + 3)
    harness.memory.clear_errors()
    assert hits(harness, "read", middle, middle + params.cb_stride), "no prefetch read failed"
    assert retx.result.status & record.HARQ_RD_ERR
    assert [cb.read_error for cb in retx.result.cbs] == [False, True, False]

    # CBs 0 and 2 are prefetched in full
    length = writeback_length(params, params.hw_old)
    for cb in (0, 2):
        low = cb_address(params, cb)
        beats = sum(entry[3] for entry in harness.log.reads_of(low, low + params.cb_stride, 1)
                    if entry[0] >= retx.extra["posted"])
        assert beats * 32 == length, f"CB {cb} prefetched {beats * 32} of {length} bytes"

    third = again(first, rv=3)
    third.noiseless = False
    await run(harness, [third])
    assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST), \
        "model: a prefetch error made the context unreadable"
    await finish(harness, [first, retx, third] + others)


# =============================================================================
# Payload error
# =============================================================================


@cocotb.test()
async def payload_error_on_multi_burst_payload(dut):
    """DECERR on a payload burst of a three-CB job whose payload takes several bursts.

    The payload is placed 64 bytes short of a 4 KB boundary. The first round
    fails a line past the first burst, the second the payload's last line.
    """
    harness = await start(dut, 171)
    block = harness.block
    contexts = Contexts(30)
    counts = []
    for round_ in range(2):
        seed = 16000 + 100 * round_
        failing = transmission(MULTI[2], contexts.take(), seed)
        failing.extra["out_addr"] = 0x0780_0000 + 0x4000 * round_ + 0x1000 - 64
        side = transmission(SIDE[round_], contexts.take(), seed + 1)
        harness.place(failing, {"out_error": True})
        harness.place(side)
        size = failing.desc.tbs // 8
        out = failing.desc.out_addr
        line = 320 if round_ == 0 else size - size % 32 - (32 if size % 32 == 0 else 0)
        harness.memory.fail_writes(out + line, out + line + 32, AxiResp.DECERR)
        base = block.retired
        await harness.post()
        for job in (failing, side):
            await block.send(job)
        await block.wait_completed(base + 2)
        harness.memory.clear_errors()
        failed = hits(harness, "write", out, out + size)
        assert failed, "no payload burst failed"
        error_offset = failed[0][1] - out
        bursts = [entry for entry in harness.log.writes_to(out, out + size, OUTPUT_ID)
                  if entry[0] >= failing.extra["posted"]]
        counts.append(len(bursts))
        cocotb.log.info("payload bursts at %s, the one at byte %d failed",
                        [(a - out, n) for _, _, a, n in bursts], error_offset)

        def exact(job, failing=failing, error_offset=error_offset):
            if job is not failing:
                return None
            desc = job.desc
            errors = [e for e in harness.check_exact(job) if not e.startswith("payload")]
            errors += cut_payload_errors(block.memory.read(desc.out_addr, desc.tbs // 8),
                                         job.result.payload, PAYLOAD_GUARD, error_offset)
            return errors

        retx = again(failing, rv=2)
        retx.noiseless = False
        await run(harness, [retx])
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await finish(harness, [failing, side, retx], exact)
    assert counts[1] > 2, f"the payload took {counts[1]} bursts, not more than two"
