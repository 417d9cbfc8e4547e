# =============================================================================
# test_top_axi_resp.py : every AXI response code on every memory requester
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.params import DESC_BYTES
from alm_model.ratematch import cb_address, writeback_length
from alm_model.recovery import burst_error, cut_payload_errors, response_error
from tb.driver import (COMPLETED_COUNT, IRQ_DESC_ERR, IRQ_DONE, IRQ_ENABLE, IRQ_RECORD_ERR,
                       IRQ_STATUS, PAYLOAD_GUARD, RECORD_GUARD, RING_HEAD)
from tb.multi_cb import Contexts, again, finish, hits, run, transmission
from tb.recovery import (CTRL, DESC_ERR, DESC_ID, ENABLE, HALTED, RECORD_ERR, RESUME, STATUS,
                         Harness)

P = 64
BEAT = 32
BURST = 16 * BEAT
OKAY, EXOKAY, SLVERR, DECERR = AxiResp.OKAY, AxiResp.EXOKAY, AxiResp.SLVERR, AxiResp.DECERR

# tbs, bg2, zc, mod, layers, rate; one CB each, written back in four or more bursts
SHAPES = [
    (1368, 0, 64, 3, 2, 0.50),
    (1000, 0, 52, 2, 2, 0.45),
    (400,  1, 48, 2, 1, 0.30),
    (880,  0, 48, 2, 1, 0.40),
]

# Read answers as (first byte, end byte, response) from the start of the
# burst's data. An earlier entry wins where two hold one beat.
DESCRIPTOR_READS = [
    [(0, DESC_BYTES, OKAY)],
    [(32, DESC_BYTES, EXOKAY)],
    [(DESC_BYTES - 32, DESC_BYTES, SLVERR)],
    [(0, 32, DECERR), (32, DESC_BYTES, EXOKAY)],
]
PREFETCH_READS = [
    [(0, None, OKAY)],
    [(0, None, EXOKAY)],
    [(BURST + 5 * BEAT, BURST + 6 * BEAT, SLVERR)],
    [(15 * BEAT, BURST, DECERR), (0, None, EXOKAY)],
]

# Write answers: the same for every burst of the CB, or for one burst only
WRITE_BACKS = [
    (0, None, OKAY),
    (0, None, EXOKAY),
    (BURST, 2 * BURST, SLVERR),
    (0, BURST, DECERR),
]

# The payload starts one line below 4 KB, so it takes two bursts
PAYLOADS = [
    (0, None, OKAY),
    (0, None, EXOKAY),
    (0, BEAT, SLVERR),
    (BEAT, 2 * BEAT, DECERR),
]
PAYLOAD_AREA = 0x0780_0000

RECORDS = [OKAY, EXOKAY, SLVERR, DECERR]


async def start(dut, salt):
    harness = Harness(dut, P, ring_size=16, read_latency=40, write_latency=50)
    await harness.start(400_000, salt=salt)
    harness.memory.backpressure(0.25, salt=salt)
    harness.block.stream.stall(0.2, salt=salt + 3)
    return harness


def answer_reads(harness, base, answers, end, count=None):
    for low, high, resp in answers:
        harness.memory.fail_reads(base + low, base + (end if high is None else high), resp, count)


def read_error(answers):
    return burst_error([resp for _, _, resp in answers])


async def send(harness, jobs):
    await harness.post()
    for job in jobs:
        await harness.block.send(job)


# =============================================================================
# Descriptor reads
# =============================================================================


async def wait_halted(harness, job):
    regs = harness.regs
    for _ in range(400):
        status = await regs.read_ok(STATUS)
        if status & HALTED:
            break
        await harness.wait_cycles(20)
    assert status & (HALTED | DESC_ERR) == HALTED | DESC_ERR, f"STATUS {status:#x}, no halt"
    assert await regs.read_ok(IRQ_STATUS) & IRQ_DESC_ERR, "IRQ_STATUS.DESC_ERR clear"
    assert await regs.read_ok(RING_HEAD) == job.index, "RING_HEAD moved past the failed index"
    await regs.write_ok(IRQ_ENABLE, IRQ_DESC_ERR)
    await harness.wait_cycles(2)
    assert int(harness.dut.irq.value), "irq low with DESC_ERR pending and enabled"
    await regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR)
    await regs.write_ok(IRQ_ENABLE, IRQ_DONE)


@cocotb.test()
async def descriptor_read_responses(dut):
    """Each code on one or both beats of a descriptor; only an error halts the ring."""
    harness = await start(dut, 11)
    block = harness.block
    regs = harness.regs
    contexts = Contexts()
    jobs = []
    for n, answers in enumerate(DESCRIPTOR_READS):
        error = read_error(answers)
        before = transmission(SHAPES[n], contexts.take(), 100 + 10 * n)
        target = transmission(SHAPES[(n + 1) % len(SHAPES)], contexts.take(), 105 + 10 * n)
        for job in (before, target):
            harness.place(job)
        jobs += [before, target]
        entry = block.layout.ring_base + DESC_BYTES * target.index
        answer_reads(harness, entry, answers, DESC_BYTES, count=1)
        done = block.retired
        await send(harness, [before, target])

        if error:
            await block.wait_completed(done + 1)
            await wait_halted(harness, target)
            assert await regs.read_ok(COMPLETED_COUNT) == done + 1
            await regs.write_ok(CTRL, ENABLE | RESUME)
        await block.wait_completed(done + 2)
        harness.memory.clear_errors()

        fetches = len(harness.log.reads_of(entry, entry + DESC_BYTES, DESC_ID))
        assert fetches == 1 + error, f"round {n}: descriptor fetched {fetches} times"
        assert hits(harness, "read", entry, entry + DESC_BYTES), f"round {n}: no answer was given"
        assert await regs.read_ok(RING_HEAD) == block.tail
        status = await regs.read_ok(STATUS)
        assert status & (HALTED | DESC_ERR) == (DESC_ERR if error else 0), \
            f"round {n}: STATUS {status:#x}"
        assert not await regs.read_ok(IRQ_STATUS) & IRQ_DESC_ERR
        await regs.write_ok(STATUS, DESC_ERR)
    await finish(harness, jobs)


# =============================================================================
# HARQ prefetch and write-back
# =============================================================================


@cocotb.test()
async def prefetch_responses(dut):
    """Each code on the prefetch of a retransmission; only an error combines it as new data."""
    harness = await start(dut, 21)
    contexts = Contexts(10)
    firsts = [transmission(shape, contexts.take(), 300 + n) for n, shape in enumerate(SHAPES)]
    await run(harness, firsts)

    retx = []
    for first, answers in zip(firsts, PREFETCH_READS):
        job = again(first, rv=2)
        harness.place(job, {"read_errors": (0,)} if read_error(answers) else None)
        params = first.result.params
        low = cb_address(params, 0)
        length = writeback_length(params, params.hw_new)
        assert all(high is None or high <= length for _, high, _ in answers)
        answer_reads(harness, low, answers, length)
        job.extra["prefetch"] = (low, length)
        retx.append(job)
    await send(harness, retx)
    await harness.block.wait_completed(harness.block.retired + len(retx))
    harness.memory.clear_errors()

    for job, answers in zip(retx, PREFETCH_READS):
        low, length = job.extra["prefetch"]
        assert hits(harness, "read", low, low + length), f"job {job.number}: no prefetch answered"
        flags = job.result.status & (record.HARQ_RD_ERR | record.NEW_DATA)
        assert flags == (record.HARQ_RD_ERR if read_error(answers) else 0), \
            f"model: job {job.number} status {record.flag_names(job.result.status)}"
    await finish(harness, firsts + retx)


@cocotb.test()
async def write_back_responses(dut):
    """Each code on a write-back; only an error leaves a queued retransmission HARQ_LOST."""
    harness = await start(dut, 31)
    contexts = Contexts(20)
    firsts = []
    for n, (shape, (low, high, resp)) in enumerate(zip(SHAPES, WRITE_BACKS)):
        job = transmission(shape, contexts.take(), 500 + n)
        harness.place(job, {"write_errors": (0,)} if response_error(resp) else None)
        params = job.result.params
        base = cb_address(params, 0)
        end = base + (params.cb_stride if high is None else high)
        assert high is None or high <= writeback_length(params, params.hw_new)
        harness.memory.fail_writes(base + low, end, resp, count=None if high is None else 1)
        job.extra["answered"] = (base + low, end)
        firsts.append(job)
    queued = [harness.place(again(job, rv=2)) for job in firsts]
    await send(harness, firsts + queued)
    await harness.block.wait_completed(harness.block.retired + len(firsts) + len(queued))
    harness.memory.clear_errors()

    for first, later, (_, _, resp) in zip(firsts, queued, WRITE_BACKS):
        low, end = first.extra["answered"]
        assert hits(harness, "write", low, end), f"job {first.number}: no write-back answered"
        lost = bool(later.result.status & record.HARQ_LOST)
        assert bool(first.result.status & record.HARQ_WR_ERR) == response_error(resp) == lost, \
            f"model: jobs {first.number} and {later.number} disagree with the response rule"
    await finish(harness, firsts + queued)


# =============================================================================
# Payload and record writes
# =============================================================================


@cocotb.test()
async def payload_responses(dut):
    """Each code on a payload burst; only an error sets OUT_WR_ERR and stops the payload."""
    harness = await start(dut, 41)
    block = harness.block
    contexts = Contexts(30)
    jobs = []
    for n, (shape, (low, high, resp)) in enumerate(zip(SHAPES, PAYLOADS)):
        job = transmission(shape, contexts.take(), 700 + n)
        job.extra["out_addr"] = PAYLOAD_AREA + 0x2000 * n + 0x1000 - BEAT
        harness.place(job, {"out_error": True} if response_error(resp) else None)
        out = job.desc.out_addr
        size = job.desc.tbs // 8
        assert high is None or high < size
        harness.memory.fail_writes(out + low, out + (size if high is None else high), resp)
        job.extra["error_offset"] = low if response_error(resp) else None
        jobs.append(job)
    await send(harness, jobs)
    await block.wait_completed(block.retired + len(jobs))
    harness.memory.clear_errors()
    for job in jobs:
        out = job.desc.out_addr
        assert hits(harness, "write", out, out + job.desc.tbs // 8), \
            f"job {job.number}: no payload burst answered"

    def exact(job):
        offset = job.extra["error_offset"]
        if offset is None:
            return None
        desc = job.desc
        errors = [e for e in harness.check_exact(job) if not e.startswith("payload")]
        return errors + cut_payload_errors(block.memory.read(desc.out_addr, desc.tbs // 8),
                                           job.result.payload, PAYLOAD_GUARD, offset)

    await finish(harness, jobs, exact)


@cocotb.test()
async def record_responses(dut):
    """Each code on a record write; only an error sets RECORD_ERR, and the next job continues."""
    harness = await start(dut, 51)
    block = harness.block
    regs = harness.regs
    contexts = Contexts(40)
    jobs = []
    failed = []
    for n, resp in enumerate(RECORDS):
        target = transmission(SHAPES[n], contexts.take(), 900 + n)
        after = transmission(SHAPES[(n + 2) % len(SHAPES)], contexts.take(), 905 + n)
        for job in (target, after):
            harness.place(job)
        jobs += [target, after]
        address = target.desc.record_addr
        harness.memory.fail_writes(address, address + 256, resp)
        await send(harness, [target, after])
        await block.wait_completed(block.retired + 2)
        harness.memory.clear_errors()
        assert hits(harness, "write", address, address + 256), f"round {n}: no record answered"

        error = response_error(resp)
        status = await regs.read_ok(STATUS)
        assert bool(status & RECORD_ERR) == error and not status & HALTED, \
            f"round {n}: STATUS {status:#x}"
        assert bool(await regs.read_ok(IRQ_STATUS) & IRQ_RECORD_ERR) == error
        if error:
            failed.append(target.number)
            await regs.write_ok(IRQ_ENABLE, IRQ_RECORD_ERR)
            await harness.wait_cycles(2)
            assert int(dut.irq.value), "irq low with RECORD_ERR pending and enabled"
            await regs.write_ok(IRQ_STATUS, IRQ_RECORD_ERR)
            await regs.write_ok(STATUS, RECORD_ERR)
            await regs.write_ok(IRQ_ENABLE, IRQ_DONE)

    def exact(job):
        if job.number not in failed:
            return None
        errors = [e for e in harness.check_exact(job) if not e.startswith("record")
                  and not e.startswith("bytes past the record")]
        if block.memory.read(job.desc.record_addr, 256) != bytes([RECORD_GUARD]) * 256:
            errors.append("the failed record burst wrote memory")
        return errors

    await finish(harness, jobs, exact)
