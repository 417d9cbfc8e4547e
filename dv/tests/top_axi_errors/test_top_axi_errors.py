# =============================================================================
# test_top_axi_errors.py : AXI error responses on every access class at the top
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.ratematch import cb_address, writeback_length
from alm_model.params import DESC_BYTES
from alm_model.recovery import cut_payload_errors
from tb.driver import (COMPLETED_COUNT, IRQ_DESC_ERR, IRQ_DONE, IRQ_ENABLE, IRQ_RECORD_ERR,
                       IRQ_STATUS, PAYLOAD_GUARD, RECORD_GUARD, RING_HEAD, ring_address)
from tb.recovery import (BUSY, CTRL, DESC_ERR, ENABLE, HALTED, RECORD_ERR, RESUME, SKIP, STATUS,
                         Harness, again, transmission)

P = 64
RNTI_BASE = 0x5000
RESPONSES = (AxiResp.SLVERR, AxiResp.DECERR)

# tbs, bg2, zc, mod, layers, rate
SHAPES = [
    (600,  1, 64, 1, 1, 0.30),
    (1000, 0, 52, 2, 2, 0.45),
    (400,  1, 48, 2, 1, 0.30),
    (1368, 0, 64, 3, 2, 0.50),
    (256,  0, 13, 1, 1, 0.25),
]


def traffic(seed, contexts):
    """First transmissions on other contexts, to run beside the failing job."""
    return [transmission(SHAPES[(seed + n) % len(SHAPES)], ctx, seed + n, RNTI_BASE)
            for n, ctx in enumerate(contexts)]


async def start(dut, salt, **options):
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=50, **options)
    await harness.start(2_000_000, salt=salt)
    harness.memory.backpressure(0.25, salt=salt)
    harness.block.stream.stall(0.2, salt=salt + 3)
    return harness


async def run(harness, jobs, faults=None):
    block = harness.block
    base = block.retired
    await harness.submit(jobs, faults)
    await block.wait_completed(base + len(jobs))


# =============================================================================
# Descriptor read errors
# =============================================================================


async def halted_at(harness, job, response, before):
    """The ring halts at job's index with the flags and interrupt of a descriptor error."""
    regs = harness.regs
    block = harness.block
    await block.wait_completed(before)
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

    # nothing past the failed index is fetched while halted
    ring = block.layout.ring_base
    fetched = len(harness.log.reads_of(ring, ring_address(block.layout, block.ring_size), 0))
    await harness.wait_cycles(300)
    assert len(harness.log.reads_of(ring, ring_address(block.layout, block.ring_size), 0)) \
        == fetched, \
        "descriptor read while halted"
    assert await regs.read_ok(COMPLETED_COUNT) == before
    assert await regs.read_ok(RING_HEAD) == job.index
    failed = harness.error_hits("read", ring_address(block.layout, job.index),
                  ring_address(block.layout, job.index + 1))
    assert failed and failed[-1][4] == response

    # the flags clear only by a write of one
    await regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR)
    await harness.wait_cycles(2)
    assert not int(harness.dut.irq.value), "irq high after DESC_ERR was cleared"
    await regs.write_ok(IRQ_ENABLE, IRQ_DONE)
    assert not await regs.read_ok(IRQ_STATUS) & IRQ_DESC_ERR
    assert await regs.read_ok(STATUS) & (HALTED | DESC_ERR) == HALTED | DESC_ERR


@cocotb.test()
async def descriptor_read_error_then_resume(dut):
    """A failed descriptor read halts the ring; RESUME refetches it and every job decodes."""
    harness = await start(dut, 11)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 100 + 50 * round_
        before = traffic(seed, [1 + 10 * round_, 2 + 10 * round_])
        failing = transmission(SHAPES[3], 3 + 10 * round_, seed + 5, RNTI_BASE)
        after = traffic(seed + 10, [4 + 10 * round_, 5 + 10 * round_])
        jobs = before + [failing] + after
        for job in jobs:
            harness.place(job)
        # the second round fails the descriptor's last beat only
        ring = ring_address(block.layout, failing.index)
        first = ring + (DESC_BYTES - 32 if round_ else 0)
        harness.memory.fail_reads(first, ring + DESC_BYTES, response)
        await harness.post()
        for job in jobs:
            await block.send(job)
        done = block.retired
        await halted_at(harness, failing, response, done + len(before))

        harness.memory.clear_errors()
        await harness.regs.write_ok(CTRL, ENABLE | RESUME)
        await block.wait_completed(done + len(jobs))
        status = await harness.regs.read_ok(STATUS)
        assert status & (HALTED | DESC_ERR) == DESC_ERR, f"STATUS {status:#x} after RESUME"
        await harness.regs.write_ok(STATUS, DESC_ERR)
        await harness.check_jobs(jobs)


@cocotb.test()
async def descriptor_read_error_then_skip(dut):
    """SKIP writes the failed descriptor off: no record or payload, its packet dropped.

    The written-off job names the context of an earlier job, and the retransmission
    after it must still combine that earlier job's buffer.
    """
    harness = await start(dut, 21)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 300 + 50 * round_
        ctx = 20 + 10 * round_
        first = transmission(SHAPES[0], ctx, seed, RNTI_BASE)
        others = traffic(seed + 1, [ctx + 1, ctx + 2])
        written_off = transmission(SHAPES[2], ctx, seed + 7, RNTI_BASE)
        retx = again(first, rv=2)
        later = traffic(seed + 20, [ctx + 3])
        for job in [first] + others:
            harness.place(job)
        harness.place_written_off(written_off)
        for job in [retx] + later:
            harness.place(job)
        # the second round fails the descriptor's first beat only
        ring = ring_address(block.layout, written_off.index)
        harness.memory.fail_reads(ring, ring + (32 if round_ else DESC_BYTES), response)
        await harness.post()
        for job in [first] + others + [written_off, retx] + later:
            await block.send(job)
        done = block.retired
        await halted_at(harness, written_off, response, done + 3)

        harness.memory.clear_errors()
        await harness.regs.write_ok(IRQ_STATUS, IRQ_DONE)
        await harness.regs.write_ok(CTRL, ENABLE | SKIP)
        await block.wait_completed(done + 6)
        assert await harness.regs.read_ok(RING_HEAD) == block.tail
        address = written_off.desc.record_addr
        assert block.memory.read(address, 256) == bytes([RECORD_GUARD]) * 256, \
            "the written-off descriptor wrote a record"
        size = written_off.desc.tbs // 8 + 64
        assert block.memory.read(written_off.desc.out_addr, size) == bytes([PAYLOAD_GUARD]) * size, \
            "the written-off descriptor wrote payload"
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: the retransmission after a written-off descriptor did not combine"
        await harness.regs.write_ok(STATUS, DESC_ERR)
        await harness.check_jobs([first] + others + [retx] + later)


# =============================================================================
# HARQ prefetch and write-back errors
# =============================================================================


@cocotb.test()
async def prefetch_read_error(dut):
    """A failed prefetch combines its CB as new data; the context stays readable."""
    harness = await start(dut, 31)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 500 + 50 * round_
        ctx = 40 + 6 * round_
        first = transmission(SHAPES[round_], ctx, seed, RNTI_BASE)
        await run(harness, [first] + traffic(seed + 1, [ctx + 1]))

        retx = again(first, rv=2)
        harness.place(retx, {"read_errors": (0,)})
        jobs = [retx] + [harness.place(job) for job in traffic(seed + 2, [ctx + 2, ctx + 3])]
        # the second round fails one beat inside the CB's second burst, once
        params = retx.result.params
        low = cb_address(params, 0)
        if round_ == 0:
            harness.memory.fail_reads(low, low + params.cb_stride, response)
        else:
            harness.memory.fail_reads(low + 512 + 5 * 32, low + 512 + 6 * 32, response, count=1)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))
        harness.memory.clear_errors()
        assert harness.error_hits("read", low, low + params.cb_stride), "no prefetch read failed"
        assert retx.result.status & record.HARQ_RD_ERR
        third = again(first, rv=3)
        await run(harness, [third])
        assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            "model: a prefetch error made the context unreadable"
        await harness.check_jobs([first, retx, third] + jobs[1:])


@cocotb.test()
async def write_back_error(dut):
    """A failed write-back burst: HARQ_WR_ERR, the queued retransmission is HARQ_LOST.

    A later new-data job on a failing context keeps its data, so the
    retransmission of that job combines.
    """
    harness = await start(dut, 41)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 700 + 50 * round_
        ctx = 50 + 6 * round_
        failing = transmission(SHAPES[round_], ctx, seed, RNTI_BASE)
        queued = again(failing, rv=2)
        second = transmission(SHAPES[2 + round_], ctx + 1, seed + 3, RNTI_BASE)
        fresh = transmission(SHAPES[4], ctx + 1, seed + 4, RNTI_BASE)
        jobs = [failing] + traffic(seed + 1, [ctx + 2]) + [queued, second, fresh]
        harness.place(failing, {"write_errors": (0,)})
        for job in jobs[1:3]:
            harness.place(job)
        harness.place(second, {"write_errors": (0,)})
        harness.place(fresh)

        # the failing context loses its third burst, the other its first
        params = failing.result.params
        error_offset = 2 * 16 * 32
        low = cb_address(params, 0) + error_offset
        harness.memory.fail_writes(low, low + 16 * 32, response, count=1)
        other = cb_address(second.result.params, 0)
        harness.memory.fail_writes(other, other + 32, response, count=1)
        origin = cb_address(params, 0)
        harness.memory.watch_writes(origin, origin + params.cb_stride)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))

        # the failing job's bursts before the failed one carry the model's bytes
        image = failing.result.softbuf_cut[0][1]
        bursts = harness.memory.watched
        failed = next(n for n, (_, _, bad) in enumerate(bursts) if bad)
        assert [address - origin for address, _, _ in bursts[:failed + 1]] == \
            list(range(0, error_offset + 1, 512)), "write-back bursts out of address order"
        for address, data, _ in bursts[:failed]:
            offset = address - origin
            assert data == image[offset:offset + len(data)], \
                f"write-back burst at {offset:#x} differs from the model"
        assert harness.error_hits("write", low, low + 16 * 32) and harness.error_hits("write", other, other + 32)
        assert queued.result.status & record.HARQ_LOST and queued.result.status & record.NEW_DATA
        assert fresh.result.status & record.NEW_DATA and not fresh.result.status & record.HARQ_LOST

        third = again(queued, rv=3)
        after = again(fresh, rv=1)
        await run(harness, [third, after])
        assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST)
        assert not after.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await harness.check_jobs(jobs + [third, after])


# =============================================================================
# Payload and record write errors
# =============================================================================


@cocotb.test()
async def payload_write_error(dut):
    """A failed payload burst sets OUT_WR_ERR; HARQ and later jobs are untouched."""
    harness = await start(dut, 51)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 900 + 50 * round_
        ctx = 8 + 3 * round_
        failing = transmission(SHAPES[3], ctx, seed, RNTI_BASE)
        # the payload straddles a 4 KB boundary, so it takes two bursts
        failing.extra["out_addr"] = 0x0700_0000 + 0x2000 * round_ + 0x1000 - 64
        jobs = [failing] + traffic(seed + 1, [ctx + 1, ctx + 2])
        harness.place(failing, {"out_error": True})
        for job in jobs[1:]:
            harness.place(job)
        error_offset = 0 if round_ == 0 else 64
        low = failing.desc.out_addr + error_offset
        harness.memory.fail_writes(low, low + 32, response)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))
        harness.memory.clear_errors()
        assert harness.error_hits("write", low, low + 32)

        def exact(job):
            if job is not failing:
                return None
            desc = job.desc
            size = desc.tbs // 8
            errors = [e for e in harness.check_exact(job) if not e.startswith("payload")]
            errors += cut_payload_errors(block.memory.read(desc.out_addr, size), job.result.payload,
                                         PAYLOAD_GUARD, error_offset)
            return errors

        retx = again(failing, rv=2)
        await run(harness, [retx])
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await harness.check_jobs(jobs + [retx], exact)


@cocotb.test()
async def record_write_error(dut):
    """A failed record write sets RECORD_ERR; the job still retires and the next continues."""
    harness = await start(dut, 61)
    block = harness.block
    regs = harness.regs
    for round_, response in enumerate(RESPONSES):
        seed = 1100 + 50 * round_
        ctx = 14 + 3 * round_
        failing = transmission(SHAPES[round_ + 1], ctx, seed, RNTI_BASE)
        jobs = [failing] + traffic(seed + 1, [ctx + 1, ctx + 2])
        for job in jobs:
            harness.place(job)
        record_addr = failing.desc.record_addr
        harness.memory.fail_writes(record_addr, record_addr + 256, response)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))
        harness.memory.clear_errors()
        assert harness.error_hits("write", record_addr, record_addr + 256)

        status = await regs.read_ok(STATUS)
        assert status & RECORD_ERR and not status & (BUSY | HALTED), f"STATUS {status:#x}"
        assert await regs.read_ok(IRQ_STATUS) & IRQ_RECORD_ERR, "IRQ_STATUS.RECORD_ERR clear"
        await regs.write_ok(IRQ_ENABLE, IRQ_RECORD_ERR)
        await harness.wait_cycles(2)
        assert int(dut.irq.value), "irq low with RECORD_ERR pending and enabled"
        await regs.write_ok(IRQ_STATUS, IRQ_RECORD_ERR)
        await regs.write_ok(STATUS, RECORD_ERR)
        await harness.wait_cycles(2)
        assert not int(dut.irq.value)
        assert not await regs.read_ok(STATUS) & RECORD_ERR
        await regs.write_ok(IRQ_ENABLE, IRQ_DONE)

        def exact(job):
            if job is not failing:
                return None
            errors = [e for e in harness.check_exact(job) if not e.startswith("record")
                      and not e.startswith("bytes past the record")]
            if block.memory.read(record_addr, 256) != bytes([RECORD_GUARD]) * 256:
                errors.append("the failed record burst wrote memory")
            return errors

        retx = again(failing, rv=2)
        await run(harness, [retx])
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await harness.check_jobs(jobs + [retx], exact)


# =============================================================================
# Several error classes at once
# =============================================================================


@cocotb.test()
async def errors_of_every_class_together(dut):
    """One retransmission meets prefetch, write-back and payload errors, another job a
    record error, beside clean traffic; the queued retransmission behind it is HARQ_LOST."""
    harness = await start(dut, 71)
    block = harness.block
    regs = harness.regs
    ctx = 60
    first = transmission(SHAPES[3], ctx, 1300, RNTI_BASE)
    await run(harness, [first])

    failing = again(first, rv=1)
    queued = again(first, rv=2)
    recorded = transmission(SHAPES[0], ctx + 1, 1310, RNTI_BASE)
    others = traffic(1320, [ctx + 2, ctx + 3])
    # RV1 alone, as the prefetch error leaves it, need not decode
    failing.noiseless = False
    harness.place(failing, {"read_errors": (0,), "write_errors": (0,), "out_error": True})
    harness.place(others[0])
    harness.place(queued)
    harness.place(recorded)
    harness.place(others[1])
    jobs = [failing, others[0], queued, recorded, others[1]]
    params = failing.result.params
    low = cb_address(params, 0)
    harness.memory.fail_reads(low + 512, low + 544, AxiResp.DECERR, count=1)
    harness.memory.fail_writes(low + 1024, low + 1056, AxiResp.SLVERR, count=1)
    harness.memory.fail_writes(failing.desc.out_addr, failing.desc.out_addr + 32, AxiResp.DECERR)
    record_addr = recorded.desc.record_addr
    harness.memory.fail_writes(record_addr, record_addr + 256, AxiResp.SLVERR)
    base = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(base + len(jobs))
    harness.memory.clear_errors()
    flags = record.HARQ_RD_ERR | record.HARQ_WR_ERR | record.OUT_WR_ERR
    assert failing.result.status & flags == flags
    assert queued.result.status & record.HARQ_LOST

    status = await regs.read_ok(STATUS)
    assert status & (RECORD_ERR | DESC_ERR | HALTED) == RECORD_ERR, f"STATUS {status:#x}"
    assert await regs.read_ok(IRQ_STATUS) & (IRQ_RECORD_ERR | IRQ_DESC_ERR) == IRQ_RECORD_ERR
    await regs.write_ok(STATUS, RECORD_ERR)
    await regs.write_ok(IRQ_STATUS, IRQ_RECORD_ERR)

    def exact(job):
        if job is failing:
            size = job.desc.tbs // 8
            errors = [e for e in harness.check_exact(job) if not e.startswith("payload")]
            return errors + cut_payload_errors(block.memory.read(job.desc.out_addr, size),
                                               job.result.payload, PAYLOAD_GUARD, 0)
        if job is recorded:
            errors = [e for e in harness.check_exact(job) if not e.startswith("record")
                      and not e.startswith("bytes past the record")]
            if block.memory.read(record_addr, 256) != bytes([RECORD_GUARD]) * 256:
                errors.append("the failed record burst wrote memory")
            return errors
        return None

    third = again(first, rv=3)
    await run(harness, [third])
    assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST)
    await harness.check_jobs([first] + jobs + [third], exact)
