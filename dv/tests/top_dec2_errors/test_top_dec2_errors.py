# =============================================================================
# test_top_dec2_errors.py : HARQ and payload errors with both decoder cores busy
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.ratematch import cb_address
from alm_model.recovery import cut_payload_errors
from alm_model.scenario import tb_job
from tb.cores import CoreMonitor
from tb.driver import PAYLOAD_GUARD
from tb.recovery import Harness, again, transmission

P = 64
RNTI_BASE = 0x4500
RESPONSES = (AxiResp.SLVERR, AxiResp.DECERR)
BURST_BYTES = 16 * 32

# tbs, bg2, zc, mod, layers, rate, snr_db; the model takes 7 to 12 iterations
LONG = [
    (1000, 0, 64, 2, 2, 1 / 3, 4.5),
    (600,  1, 64, 2, 1, 1 / 3, 4.0),
]

# tbs, bg2, zc, mod, layers, rate
SHAPES = [
    (1000, 0, 52, 2, 2, 0.40),
    (600,  1, 64, 1, 1, 0.30),
    (1368, 0, 64, 3, 2, 0.50),
    (1200, 0, 64, 4, 2, 0.90),
]


def long_job(shape, ctx, seed):
    tbs, bg2, zc, mod, layers, rate, snr = shape
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                 iter_max=16, et_en=1, ctx=ctx, seed=seed, rnti=0x4400 + ctx,
                 name=f"long A={tbs} on context {ctx}")
    job.noiseless = False
    return job


async def start(dut, salt):
    harness = Harness(dut, P, ring_size=12, read_latency=40, write_latency=50)
    await harness.start(3_000_000, salt=salt)
    harness.memory.backpressure(0.2, salt=salt)
    harness.block.stream.stall(0.1, salt=salt + 3)
    monitor = CoreMonitor(dut, harness.log).start()
    return harness, monitor


async def send(harness, jobs, faults=None):
    block = harness.block
    base = block.retired
    await harness.submit(jobs, faults)
    await block.wait_completed(base + len(jobs))
    for job in jobs:
        job.extra["retired"] = True


def scenario_reached(monitor, harness, cycles, what):
    """On a two-core build, both cores must hold CBs at one of the given port cycles."""
    if not monitor.scenarios():
        return
    harness.dut._log.info("%s at cycles %s, cores holding CBs %s", what, cycles,
                          [monitor.held_at(cycle) for cycle in cycles])
    assert any(len(monitor.held_at(cycle)) > 1 for cycle in cycles), \
        f"both cores were never busy at the {what}"


@cocotb.test()
async def prefetch_error_with_both_cores_busy(dut):
    """A failed prefetch four CBs behind a long one, so that it takes the CB buffer of the
    second long CB as that one goes to the other core, combines as new data; other
    contexts keep their buffers, and the context stays readable."""
    harness, monitor = await start(dut, 31)
    for round_, response in enumerate(RESPONSES):
        seed = 500 + 50 * round_
        ctx = 10 + 8 * round_
        first = transmission(SHAPES[round_], ctx, seed, RNTI_BASE)
        side = transmission(SHAPES[2], ctx + 1, seed + 1, RNTI_BASE)
        await send(harness, [first, side])

        jobs = [long_job(LONG[0], ctx + 2, seed + 2), long_job(LONG[1], ctx + 3, seed + 3)]
        retx = again(first, rv=2)
        side_retx = again(side, rv=1)
        tail = [transmission(SHAPES[3], ctx + 4 + n, seed + 4 + n, RNTI_BASE) for n in range(2)]
        for job in jobs + [side_retx, tail[0]]:
            harness.place(job)
        harness.place(retx, {"read_errors": (0,)})
        harness.place(tail[1])
        jobs += [side_retx, tail[0], retx, tail[1]]
        params = retx.result.params
        low = cb_address(params, 0)
        harness.memory.fail_reads(low, low + params.cb_stride, response)
        base = harness.block.retired
        await harness.post()
        for job in jobs:
            await harness.block.send(job)
        await harness.block.wait_completed(base + len(jobs))
        harness.memory.clear_errors()
        failed = harness.error_hits("read", low, low + params.cb_stride)
        assert failed, "no prefetch read failed"
        assert retx.result.status & record.HARQ_RD_ERR
        scenario_reached(monitor, harness, [entry[0] for entry in harness.log.ar
                                            if entry[2] == low], "failed prefetch")

        third = again(first, rv=3)
        await send(harness, [third])
        assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST)
        for job in jobs + [first, side, third]:
            job.extra["retired"] = True
        await harness.check_jobs([first, side, third] + jobs)
    dut._log.info(monitor.summary())


@cocotb.test()
async def write_back_error_with_both_cores_busy(dut):
    """A failed write-back burst while both cores decode long CBs: HARQ_WR_ERR, the queued
    retransmission becomes HARQ_LOST, and every other context keeps the model's buffer."""
    harness, monitor = await start(dut, 41)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 700 + 50 * round_
        ctx = 30 + 8 * round_
        busy = [long_job(LONG[round_], ctx, seed), long_job(LONG[1 - round_], ctx + 1, seed + 1)]
        failing = transmission(SHAPES[round_], ctx + 2, seed + 2, RNTI_BASE)
        queued = again(failing, rv=2)
        side = transmission(SHAPES[2], ctx + 3, seed + 3, RNTI_BASE)
        tail = transmission(SHAPES[3], ctx + 4, seed + 4, RNTI_BASE)
        for job in busy:
            harness.place(job)
        harness.place(failing, {"write_errors": (0,)})
        for job in (side, queued, tail):
            harness.place(job)
        jobs = busy + [failing, side, queued, tail]

        params = failing.result.params
        origin = cb_address(params, 0)
        error_offset = BURST_BYTES if round_ else 0
        harness.memory.fail_writes(origin + error_offset, origin + error_offset + BURST_BYTES,
                                   response, count=1)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))
        for job in jobs:
            job.extra["retired"] = True
        failed = harness.error_hits("write", origin + error_offset, origin + error_offset + BURST_BYTES)
        assert failed, "no write-back burst failed"
        assert failing.result.status & record.HARQ_WR_ERR
        assert queued.result.status & record.HARQ_LOST and queued.result.status & record.NEW_DATA
        scenario_reached(monitor, harness, [entry[0] for entry in harness.log.aw
                                            if entry[2] == origin + error_offset],
                         "failed write-back burst")

        third = again(queued, rv=3)
        side_retx = again(side, rv=2)
        await send(harness, [third, side_retx])
        assert not third.result.status & (record.NEW_DATA | record.HARQ_LOST)
        assert not side_retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await harness.check_jobs(jobs + [third, side_retx])
    dut._log.info(monitor.summary())


@cocotb.test()
async def payload_error_with_both_cores_busy(dut):
    """A failed payload burst written while two long CBs behind it decode: OUT_WR_ERR on that
    job only, its HARQ buffer and every later job exact."""
    harness, monitor = await start(dut, 51)
    block = harness.block
    for round_, response in enumerate(RESPONSES):
        seed = 900 + 50 * round_
        ctx = 50 + 6 * round_
        failing = transmission(SHAPES[2], ctx, seed, RNTI_BASE)
        failing.extra["out_addr"] = 0x0700_0000 + 0x2000 * round_ + 0x1000 - 64
        harness.place(failing, {"out_error": True})
        busy = [harness.place(long_job(LONG[n], ctx + 1 + n, seed + 1 + n)) for n in range(2)]
        tail = harness.place(transmission(SHAPES[3], ctx + 3, seed + 3, RNTI_BASE))
        jobs = [failing] + busy + [tail]
        error_offset = 64 * round_
        low = failing.desc.out_addr + error_offset
        harness.memory.fail_writes(low, low + 32, response)
        base = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(base + len(jobs))
        harness.memory.clear_errors()
        for job in jobs:
            job.extra["retired"] = True
        assert harness.error_hits("write", low, low + 32), "no payload write failed"
        scenario_reached(monitor, harness, [entry[0] for entry in harness.log.aw
                                            if entry[2] == low - low % 32], "failed payload burst")

        def exact(job, failing=failing, error_offset=error_offset):
            if job is not failing:
                return None
            desc = job.desc
            size = desc.tbs // 8
            errors = [e for e in harness.check_exact(job) if not e.startswith("payload")]
            errors += cut_payload_errors(block.memory.read(desc.out_addr, size),
                                         job.result.payload, PAYLOAD_GUARD, error_offset)
            return errors

        retx = again(failing, rv=2)
        await send(harness, [retx])
        assert not retx.result.status & (record.NEW_DATA | record.HARQ_LOST)
        await harness.check_jobs(jobs + [retx], exact)
    dut._log.info(monitor.summary())
