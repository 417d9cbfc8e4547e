# =============================================================================
# test_top_sb_errors.py : HARQ errors and abort with compressed soft buffers
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.ratematch import cb_address
from tb.multi_cb import judge
from tb.recovery import AwRaised, Harness, late_writebacks
from tb.sb_errors import (BEAT, BURST_BYTES, SB_4, SB_6, SB_8, SnapshotAtWriteback, again,
                          aborted_writeback, burst_plan, check_image_length, check_own_writeback,
                          is_error, old_region, own_bursts, prefetch_bursts, prefetch_length_of,
                          read_error_hits, split_line, stopped_image, transmission,
                          wait_for_writeback, writeback_length_of)
from tb.seeds import rng

P = 64
RNTI_BASE = 0x6100
RESPONSES = (AxiResp.SLVERR, AxiResp.DECERR)

# tbs, bg2, zc, mod, layers, rate; lines written back by RV 0 in the comments
SHAPES = {
    "bg1_z52":  (1000, 0, 52, 2, 2, 0.45),     # 92, 132 after RV 2
    "bg1_z64":  (1200, 0, 64, 2, 1, 0.40),     # 102
    "bg2_z64":  (600,  1, 64, 1, 1, 0.30),     # 66, 100 after RV 2
    "bg1_long": (1000, 0, 64, 2, 1, 0.33),     # 110
}
SIDE = [
    (256, 0, 13, 1, 1, 0.25),
    (400, 1, 48, 2, 1, 0.30),
]


# =============================================================================
# Set-up
# =============================================================================


async def start(dut, salt, write_latency=50):
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=write_latency)
    await harness.start(2_000_000, salt=salt)
    harness.aw_raised = AwRaised(dut, harness.log)
    harness.memory.backpressure(0.2, salt=salt)
    harness.block.stream.stall(0.2, salt=salt + 3)
    return harness


def job_of(shape, ctx, seed, sb):
    return transmission(SHAPES[shape] if isinstance(shape, str) else shape, ctx, seed, sb,
                        RNTI_BASE + ctx)


def side_job(number, ctx, seed, sb=(SB_8, 0)):
    return job_of(SIDE[number % len(SIDE)], ctx, seed, sb)


async def run(harness, jobs, faults=None):
    block = harness.block
    base = block.retired
    await harness.submit(jobs, faults)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True


async def run_placed(harness, jobs):
    block = harness.block
    base = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True


def place_failing(harness, job, faults):
    """Place a job whose CB 0 write-back fails; keep the model's bytes of that CB from before."""
    harness.place(job, faults)
    params = job.result.params
    address = cb_address(params, 0)
    job.extra["old"] = harness.block.model.memory.read(address, params.cb_stride)
    return job


def cut_image(job):
    (address, image), = job.result.softbuf_cut
    return address, image


def failed_burst(harness, job, offset, since=None):
    """Checks of CB 0's bursts against an error at offset; returns (errors, written bursts).

    Every burst before the failed one must answer OKAY, and a burst after it
    must have been raised within the stop bound of the interface
    specification, section 6.5.
    """
    bursts = own_bursts(harness, job, 0, since)
    plan = burst_plan(writeback_length_of(job))
    seen = [(start, beats) for _, start, beats, _, _ in bursts]
    errors = []
    if seen != plan[:len(seen)]:
        errors.append(f"CB 0 write-back bursts {seen}, not a leading run of {plan}")
    failing = [n for n, entry in enumerate(bursts) if is_error(entry[4])]
    if [bursts[n][1] for n in failing] != [offset]:
        errors.append(f"error responses at offsets {[bursts[n][1] for n in failing]}, "
                      f"injected at {offset}")
        return errors, []
    number = failing[0]
    answered = bursts[number][3]
    low = cb_address(job.result.params, 0)
    later = [(cycle, start) for cycle, start, _, _, _ in bursts[number + 1:]]
    late, waited = late_writebacks(harness, answered, low, later)
    if late:
        errors.append(f"bursts (AWVALID, handshake, offset) {late} raised past the stop bound "
                      f"after the error response at cycle {answered}")
    cocotb.log.info("job %d: write-back error at offset %d answered at cycle %d, %d of %d "
                    "bursts issued, later bursts %s, not judged %s", job.number, offset, answered,
                    len(bursts), len(plan), later, waited)
    written = [(start, beats) for _, start, beats, _, resp in bursts if not is_error(resp)]
    return errors, written


def half_line_errors(fmt, offset, seen, old, image):
    """The line that the failed burst's start cuts holds new bytes below it and old above."""
    line = split_line(fmt, offset)
    if line is None:
        return []
    start, end = line
    if image[start:offset] == old[start:offset] or image[offset:end] == old[offset:end]:
        cocotb.log.info("the cut line at %d holds the same bytes in the old and new images on one "
                        "side, so only the whole-CB compare judges it", start)
    errors = []
    if seen[start:offset] != image[start:offset]:
        errors.append(f"line at {start} below the failed burst is not the new code")
    if seen[offset:end] != old[offset:end]:
        errors.append(f"line at {start} from the failed burst on is not the old bytes")
    return errors


# =============================================================================
# A queued retransmission behind a failed write-back
# =============================================================================


@cocotb.test()
async def queued_retransmission_after_failed_second_burst(dut):
    """RV 2 and RV 3 set up on a 6-bit context, the RV 2 write-back fails on its second burst.

    The RV 3 job was classed a retransmission at set-up but must become new
    data with HARQ_LOST, read nothing, and the memory between the two jobs
    must hold the half-written line that the model predicts.
    """
    harness = await start(dut, 61)
    block = harness.block
    model = block.model
    for round_, shift in enumerate((1, 3)):
        seed = 6100 + 40 * round_
        ctx = 2 + 4 * round_
        first = job_of("bg1_z52", ctx, seed, (SB_6, shift))
        await run(harness, [first, side_job(round_, ctx + 1, seed + 1)])

        failing = again(first, rv=2)
        queued = again(first, rv=3)
        place_failing(harness, failing, {"write_errors": (0,)})
        side = harness.place(side_job(round_ + 1, ctx + 2, seed + 2, (SB_4, shift)))
        harness.place(queued)
        address, image = cut_image(failing)
        old = failing.extra["old"]
        params = failing.result.params
        offset = BURST_BYTES
        assert writeback_length_of(failing) > 2 * BURST_BYTES, "test: fewer than three bursts"
        harness.memory.fail_writes(address + offset, address + offset + BEAT,
                                   RESPONSES[round_], count=1)
        between = SnapshotAtWriteback(dut, harness.log, harness.memory, address, params.cb_stride, 2)
        await run_placed(harness, [failing, side, queued])
        harness.memory.clear_errors()

        errors = check_image_length(failing) + check_image_length(queued)
        status = queued.result.status
        assert status & record.HARQ_LOST and status & record.NEW_DATA, \
            f"model classes the queued RV 3 {record.flag_names(status)}"
        assert failing.result.status & record.HARQ_WR_ERR, "model sets no HARQ_WR_ERR"

        # the failing job's prefetch and write-back
        reads = [(start, beats) for _, start, beats in prefetch_bursts(harness, failing, 0)]
        started = own_bursts(harness, failing, 0)[0][0]
        own_reads = [(start, beats) for cycle, start, beats in prefetch_bursts(harness, failing, 0)
                     if cycle < started]
        if own_reads != burst_plan(prefetch_length_of(failing)):
            errors.append(f"RV 2 prefetch bursts {own_reads}, expected "
                          f"{burst_plan(prefetch_length_of(failing))}")
        found, written = failed_burst(harness, failing, offset)
        errors += found

        # nothing read for the queued job
        if reads != own_reads:
            errors.append(f"prefetch bursts {reads[len(own_reads):]} after the RV 2 write-back "
                          f"began")

        # memory between the two jobs
        assert between.data is not None, "the queued job wrote nothing back"
        expected = stopped_image(old, image, written)
        if between.data != expected:
            first_diff = next(n for n in range(len(expected)) if between.data[n] != expected[n])
            errors.append(f"CB after the failed write-back differs from the model from byte "
                          f"{first_diff} (line {first_diff // 24}): expected "
                          f"{expected[first_diff:first_diff + 8].hex()}, seen "
                          f"{between.data[first_diff:first_diff + 8].hex()}")
        errors += half_line_errors(SB_6, offset, between.data, old, image)
        errors += check_own_writeback(harness, queued, 0, since=between.cycle)
        assert not errors, "\n".join(errors)

        model.memory.write(address, expected)
        for line, data in queued.result.softbuf_writes:
            model.memory.write(line, data)
        await harness.check_jobs([first, failing, side, queued])


# =============================================================================
# A write-back error on a burst that cuts a line
# =============================================================================


@cocotb.test()
async def write_back_error_on_a_cut_line(dut):
    """A failed write-back burst whose start cuts a 6-bit line, and one 4-bit case.

    Write responses come back two cycles after WLAST, so the stop is seen at
    the port. The cut line keeps its first bytes new and the rest old, HARQ_WR_ERR
    is set, and a later retransmission is new data with HARQ_LOST.
    """
    harness = await start(dut, 62, write_latency=2)
    block = harness.block
    model = block.model
    cases = [
        ("bg1_z64", (SB_6, 2), BURST_BYTES),
        ("bg2_z64", (SB_6, 0), 2 * BURST_BYTES),
        ("bg1_z52", (SB_4, 1), BURST_BYTES),
        ("bg1_long", (SB_6, 3), 3 * BURST_BYTES),
    ]
    checked = []
    for round_, (shape, sb, offset) in enumerate(cases):
        seed = 6200 + 40 * round_
        ctx = 10 + 3 * round_
        failing = job_of(shape, ctx, seed, sb)
        place_failing(harness, failing, {"write_errors": (0,)})
        side = harness.place(side_job(round_, ctx + 1, seed + 1, (SB_6, round_ % 4)))
        address, image = cut_image(failing)
        old = failing.extra["old"]
        assert len(image) > offset, f"test: the image ends at {len(image)}, before {offset}"
        harness.memory.fail_writes(address + offset, address + offset + BEAT,
                                   RESPONSES[round_ % 2], count=1)
        await run_placed(harness, [failing, side])
        harness.memory.clear_errors()

        errors = check_image_length(failing)
        assert failing.result.status & record.HARQ_WR_ERR, "model sets no HARQ_WR_ERR"
        found, written = failed_burst(harness, failing, offset)
        errors += found
        seen = harness.memory.read(address, failing.result.params.cb_stride)
        expected = stopped_image(old, image, written)
        if seen != expected:
            first_diff = next(n for n in range(len(expected)) if seen[n] != expected[n])
            errors.append(f"CB after the failed write-back differs from the model from byte "
                          f"{first_diff}: expected {expected[first_diff:first_diff + 8].hex()}, "
                          f"seen {seen[first_diff:first_diff + 8].hex()}")
        errors += half_line_errors(sb[0], offset, seen, old, image)
        assert not errors, "\n".join(errors)

        model.memory.write(address, expected)
        retx = again(failing, rv=2)
        await run(harness, [retx])
        status = retx.result.status
        assert status & record.HARQ_LOST and status & record.NEW_DATA, \
            f"model classes the retransmission {record.flag_names(status)}"
        reads = prefetch_bursts(harness, retx, 0)
        assert not reads, f"the retransmission on an unreadable context read {reads}"
        checked += [failing, side, retx]
        await harness.check_jobs(checked)


# =============================================================================
# A prefetch error inside a compressed CB
# =============================================================================


@cocotb.test()
async def prefetch_error_inside_a_cb(dut):
    """Three retransmissions in 6 and 4 bits, two of them with a prefetch error mid-CB.

    A failing CB is combined as new data with HARQ_RD_ERR, the other job
    combines its stored buffer, every response is taken and the next
    transmissions on all three contexts combine and decode exactly.
    """
    harness = await start(dut, 63)
    block = harness.block
    seed = 6300
    formats = [(SB_6, 1), (SB_4, 2), (SB_6, 3)]
    shapes = ["bg1_z64", "bg1_z52", "bg2_z64"]
    firsts = [job_of(shape, 20 + n, seed + n, sb)
              for n, (shape, sb) in enumerate(zip(shapes, formats))]
    await run(harness, firsts)

    # a beat in the middle of the second burst, and the last beat of the first
    retx = [again(job, rv=2) for job in firsts]
    failures = {0: BURST_BYTES + 5 * BEAT, 1: BURST_BYTES - BEAT}
    for n, job in enumerate(retx):
        harness.place(job, {"read_errors": (0,)} if n in failures else None)
    side = harness.place(side_job(0, 30, seed + 9, (SB_4, 0)))
    for n, offset in failures.items():
        low = cb_address(retx[n].result.params, 0) + offset
        harness.memory.fail_reads(low, low + BEAT, RESPONSES[n], count=1)
    await run_placed(harness, retx + [side])
    harness.memory.clear_errors()

    errors = []
    for n, job in enumerate(retx):
        errors += check_image_length(job)
        plan = burst_plan(prefetch_length_of(job))
        seen = [(start, beats) for _, start, beats in prefetch_bursts(harness, job, 0)]
        status = job.result.status
        if n in failures:
            low = cb_address(job.result.params, 0)
            if not read_error_hits(harness, low + failures[n]):
                errors.append(f"job {job.number}: the prefetch error was never answered")
            if not status & record.HARQ_RD_ERR or status & record.NEW_DATA:
                errors.append(f"job {job.number}: model status {record.flag_names(status)}")
            reached = failures[n] - failures[n] % BURST_BYTES
            if seen != plan[:len(seen)] or reached not in [start for start, _ in seen]:
                errors.append(f"job {job.number}: prefetch bursts {seen}, expected a leading "
                              f"run of {plan} through offset {reached}")
        else:
            if status & (record.HARQ_RD_ERR | record.NEW_DATA | record.HARQ_LOST):
                errors.append(f"job {job.number}: model status {record.flag_names(status)}")
            if seen != plan:
                errors.append(f"job {job.number}: prefetch bursts {seen}, expected {plan}")
        errors += check_own_writeback(harness, job, 0)
    assert not errors, "\n".join(errors)

    thirds = [again(job, rv=3) for job in firsts]
    await run(harness, thirds)
    for job in thirds:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: a prefetch error made the context unreadable"
    await harness.check_jobs(firsts + retx + [side] + thirds)


# =============================================================================
# Abort during a compressed write-back
# =============================================================================


@cocotb.test()
async def abort_during_writeback(dut):
    """ABORT while a one-CB job writes back in 6 or 4 bits, or just after its last burst.

    The bursts issued are a leading run of the CB's and land as the model
    says. A retransmission queued behind the job, or sent after it, is new
    data with HARQ_LOST when the write-back was stopped and combines otherwise.
    """
    harness = await start(dut, 64)
    block = harness.block
    model = block.model
    draw = rng(6400)
    cases = [("bg1_long", (SB_6, 1), False, False), ("bg1_z64", (SB_4, 3), True, False),
             ("bg2_z64", (SB_6, 2), True, True), ("bg1_z52", (SB_4, 0), False, True)]
    checked = []
    for round_, (shape, sb, queue, after_last) in enumerate(cases):
        seed = 6400 + 40 * round_
        ctx = 40 + 3 * round_
        victim = job_of(shape, ctx, seed, sb)
        old_region(harness, victim)
        harness.place(victim)
        jobs = [victim, harness.place(side_job(round_, ctx + 1, seed + 1, (SB_6, 0)))]
        if queue:
            jobs.append(harness.place_followup(again(victim, rv=2), "either"))
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)

        # a burst with two more behind it, so one is left when the next is raised before the
        # mark, or the last burst
        plan = burst_plan(writeback_length_of(victim))
        burst = len(plan) - 1 if after_last else draw.randrange(len(plan) - 2)
        await wait_for_writeback(harness, victim, 0, plan[burst][0])
        await harness.wait_cycles(draw.randrange(0, 3 if after_last else 12))
        mark = await harness.abort(victim.index)
        await block.wait_completed(base + len(jobs))
        for job in jobs:
            job.extra["retired"] = True

        victim.extra["aborted"] = True
        errors = check_image_length(victim)
        verdict = judge(harness, victim, mark)
        if verdict == "unmarked":
            errors.append("the ABORT write came after the job retired")
        found, decoded = harness.check_aborted(victim)
        errors += found
        found, written, stopped = aborted_writeback(harness, victim, mark)
        errors += found
        assert not errors, "\n".join(errors)
        cocotb.log.info("abort at cycle %d after burst %d of %d: %s, %d CBs decoded, %d bursts "
                        "written", mark, burst, len(plan), verdict, decoded, len(written[0]))
        if after_last:
            assert not stopped, "the last burst was raised before the abort, yet one is missing"

        # the queued job's class follows the stop
        if queue:
            queued = jobs[2]
            other, result = queued.extra.pop("alternative")
            if result.lost == stopped:
                queued.result = result
                model.harq.entries[ctx] = other.harq.entries[ctx]
            assert queued.result.lost == stopped, "model: no prediction fits the context state"
            for line, data in queued.result.softbuf_writes:
                model.memory.write(line, data)

        followup = again(victim, rv=3)
        if stopped and not queue:
            harness.place_followup(followup, "lost")
        else:
            harness.place(followup)
        await run_placed(harness, [followup])
        lost = bool(followup.result.status & record.HARQ_LOST)
        assert lost == (stopped and not queue), \
            f"model classes the follow-up {record.flag_names(followup.result.status)}"

        def exact(job):
            if job.extra.get("aborted"):
                return harness.check_aborted(job)[0]
            return None

        checked += jobs + [followup]
        await harness.check_jobs(checked, exact)
