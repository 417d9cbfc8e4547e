# =============================================================================
# test_top_uci_soak.py : long random UCI traffic, one run per seed
# =============================================================================

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from alm_model import record
from tb import uci
from tb.driver import COMPLETED_COUNT, STATUS, Block
from tb.harq_capture import HarqCapture
from tb.seeds import rng
from top_uci_corners.test_top_uci_corners import corner_job, corners, full_checks, run
from top_uci_random.test_top_uci_random import random_plain_job, random_uci_job

P = 64
BATCHES = 6
BATCH_JOBS = 10

# A batch takes about 50 us; far longer means a hang, which the cycle watchdog
# would end only after hours of simulation
BATCH_LIMIT_US = 400


def soak_job(draw, number, specs):
    roll = draw.random()
    for _ in range(10 if roll < 0.2 else 0):
        spec = draw.choice([spec for spec in specs if not spec["once"]])
        try:
            job = corner_job(spec, number, draw.getrandbits(20), rate=draw.uniform(0.2, 0.7))
        except ValueError:
            # the drawn rate gives a TB that the block rejects, so draw again
            continue
        # a random LLR_CLIP and MS_OFFSET need not decode; the sign check stays
        job.noiseless = False
        return job
    while True:
        try:
            if roll < 0.8:
                return random_uci_job(draw, number)
            return random_plain_job(draw, number)
        except ValueError:
            # a TB that the block would reject, for example K' < 2 Zc
            continue


def stuck_report(capture, jobs):
    """Each placed job of a stuck batch with its section and UCI bursts."""
    lines = []
    for job in jobs:
        if job.result is None:
            continue
        section = job.extra.get("section")
        bursts = capture.of_job(job)
        lines.append(f"job {job.number} (index {job.index}): {job.name}, {len(job.beats)} beats, "
                     f"descriptor {job.desc.pack().hex()}")
        if section is not None:
            lines.append(f"  {section}")
        lines += [f"  UCI burst {burst.address:#x} x{burst.length} raised {burst.raised} taken "
                  f"{burst.taken} W beats {len(burst.beats)} answered {burst.answered}"
                  for burst in bursts]
    return "\n".join(lines)


@cocotb.test()
async def random_uci_soak(dut):
    """Batches of random UCI sections, corner sections and plain jobs, each batch under its
    own registers, ring depth, memory latency, backpressure and write-response order."""
    draw = rng(131)
    reorder = draw.random() < 0.6
    spread = draw.randint(0, 600)

    def delay(awid):
        return draw.randint(0, spread)

    block = Block(dut, P, ring_size=draw.randint(3, 16), read_latency=draw.randint(1, 150),
                  write_latency=draw.randint(1, 150), write_delay=delay if reorder else None)
    await block.start(4_000_000)
    capture = uci.UciCapture(dut).start()
    harq = HarqCapture(dut).start()
    await block.configure()
    specs = corners()
    jobs = []
    for batch in range(BATCHES):
        block.memory.backpressure(draw.choice((0.0, draw.uniform(0.0, 0.6))),
                                  salt=draw.getrandbits(16))
        block.stream.stall(draw.choice((0.0, draw.uniform(0.0, 0.5))), salt=draw.getrandbits(16))
        await block.set_llr(draw.randint(1, 127), draw.randint(0, 15))
        chunk = [soak_job(draw, len(jobs) + n, specs) for n in range(BATCH_JOBS)]
        try:
            await with_timeout(run(block, chunk, ahead=draw.randint(1, 8)), BATCH_LIMIT_US, "us")
        except SimTimeoutError:
            retired = await block.regs.read_ok(COMPLETED_COUNT)
            status = await block.regs.read_ok(STATUS)
            raise AssertionError(f"batch {batch} not retired within {BATCH_LIMIT_US} us: "
                                 f"COMPLETED_COUNT {retired}, STATUS {status:#x}, "
                                 f"{block.monitor.beats} stream beats taken of "
                                 f"{sum(len(job.beats) for job in block.jobs)} placed\n"
                                 f"{stuck_report(capture, chunk)}") from None
        jobs += chunk
        dut._log.info("batch %d: %d jobs retired", batch, len(jobs))
    failures = full_checks(block, jobs, capture, harq)
    flags = {}
    for job in jobs:
        for name in record.flag_names(job.result.status):
            flags[name] = flags.get(name, 0) + 1
    order = f"reordered up to {spread} cycles" if reorder else "in order"
    dut._log.info("%d jobs, %d UCI bursts, write responses %s, flags %s", len(jobs),
                  len(capture.bursts), order, flags)
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()
