# =============================================================================
# test_top_abort_same_index.py : abort by index with a short ring
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from alm_model import record
from alm_model.ratematch import cb_address
from alm_model.scenario import tb_job
from tb.driver import ABORT, PAYLOAD_GUARD, RECORD_GUARD, RING_HEAD, SOFTBUF_STALE, STATUS, Block

P = 64
RING = 4
SLOTS = 8
TARGET = 1

# tbs, bg2, zc, mod, layers
SHAPES = [
    (200, 1, 24, 2, 1),
    (400, 1, 48, 1, 2),
    (600, 1, 64, 2, 1),
    (104, 0, 7,  4, 1),
    (256, 0, 13, 2, 2),
    (512, 0, 26, 3, 2),
]


def make_jobs(count, seed):
    jobs = []
    for number in range(count):
        tbs, bg2, zc, mod, layers = SHAPES[number % len(SHAPES)]
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=0.3, iter_max=4,
                           et_en=0, ctx=number, seed=seed + 13 * number,
                           rnti=0x200 + number, n_id=(17 * number) % 1024))
    return jobs


def aborted_errors(block, job):
    """Every CB skipped, nothing written but the record, when no LLR came before the mark."""
    errors = []
    desc = job.desc
    params = job.result.params
    seen = record.parse(block.memory.read(desc.record_addr & ~0xFF, 64))
    if not seen.status & record.ABORTED:
        errors.append(f"ABORTED missing, flags {record.flag_names(seen.status)}")
    if seen.status & record.TB_CRC_OK:
        errors.append("TB_CRC_OK set on an aborted job with skipped CBs")
    if seen.desc_index != job.index or seen.user_tag != desc.user_tag or seen.tbs != desc.tbs:
        errors.append(f"record header {seen}")
    if seen.c != params.c or not all(cb.skipped for cb in seen.cbs):
        errors.append(f"CBs {seen.cbs}, expected {params.c} skipped")
    if block.memory.read(desc.out_addr, desc.tbs // 8) != bytes([PAYLOAD_GUARD]) * (desc.tbs // 8):
        errors.append("payload written after the mark")
    for cb in range(params.c):
        if block.memory.read(cb_address(params, cb), params.cb_stride) != \
                bytes([SOFTBUF_STALE]) * params.cb_stride:
            errors.append(f"soft buffer of CB {cb} written after the mark")
    return errors


async def post_when_room(block, job):
    """Post one job once the ring holds fewer than RING - 1 descriptors."""
    for _ in range(5000):
        head = await block.regs.read_ok(RING_HEAD)
        if (block.tail - head) % RING < RING - 1:
            block.place(job, stale=True)
            await block.post()
            await block.send(job)
            return
        for _ in range(20):
            await RisingEdge(block.dut.clk)
    raise AssertionError("the ring never had room")


@cocotb.test()
async def abort_marks_every_job_in_a_slot_with_the_index(dut):
    """Eight jobs in slots on a four-entry ring hold each index twice; ABORT of one index
    marks both, and the same index waiting in the ring is fetched later unmarked."""
    block = Block(dut, P, ring_size=RING)
    await block.start(400_000)
    await block.configure()
    jobs = make_jobs(SLOTS + RING, 7000)
    pending = list(jobs)

    # fill every slot and the ring, without packets
    for _ in range(2000):
        head = await block.regs.read_ok(RING_HEAD)
        in_slots = (await block.regs.read_ok(STATUS)) >> 8 & 0xF
        queued = (block.tail - head) % RING
        if in_slots == SLOTS and queued == RING - 1:
            break
        if queued < RING - 1 and pending:
            block.place(pending.pop(0), stale=True)
            await block.post()
        else:
            for _ in range(20):
                await RisingEdge(dut.clk)
    else:
        raise AssertionError("slots and ring never filled")
    placed = jobs[:len(jobs) - len(pending)]
    assert [job.index for job in placed] == [n % RING for n in range(SLOTS + RING - 1)]

    await block.regs.write_ok(ABORT, TARGET)
    marked = [job for job in placed[:SLOTS] if job.index == TARGET]
    assert len(marked) == 2

    for job in placed:
        await block.send(job)
    while pending:
        await post_when_room(block, pending.pop(0))
    await block.wait_completed(len(jobs))

    failures = []
    for job in jobs:
        if job in marked:
            errors = aborted_errors(block, job)
        else:
            errors = block.check(job)
        failures += [f"job {job.number} index {job.index}: {e}" for e in errors]
    assert not failures, "\n".join(failures)
    await block.check_idle()
