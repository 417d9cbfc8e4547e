# =============================================================================
# test_top_harq_multi_cb.py : HARQ combining of TBs of four and five CBs
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model import record, vectors
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture

# Four CBs first fit at Zc = 320 on either graph
P = 320


# =============================================================================
# Cases
# =============================================================================

@dataclass
class Combine:
    """One TB of several CBs sent as (RV, MOD) steps on one context at one SNR.

    The seed and SNR were chosen with the model so that the TB CRC fails at
    RV0 and passes after the last step, and the test asserts that it still
    does.
    """
    name: str
    bg2: int
    tbs: int
    rate: float
    steps: tuple
    snr_db: float
    seed: int
    ctx: int
    tbs_lbrm: int = 0
    layers: int = 2
    zc: int = 320

    def jobs(self):
        tb = vectors.encode_tb(self.tbs, self.bg2, self.zc, seed=self.seed)
        n_re = vectors.n_re_for_rate(tb, self.rate, self.steps[0][1], self.layers)
        out = []
        for step, (rv, mod) in enumerate(self.steps):
            tx = vectors.transmit(tb, n_re, mod, self.layers, rv, rnti=0x3100 + self.ctx,
                                  n_id=17 * self.ctx, snr_db=self.snr_db,
                                  seed=self.seed * 10 + step, tbs_lbrm=self.tbs_lbrm,
                                  new_ctx=int(step == 0), ndi=self.ctx & 1, iter_max=6,
                                  et_en=1, ctx=self.ctx)
            out.append(Job(tx.desc, tx.beats, f"{self.name} step {step} RV{rv} Qm={2 * mod}",
                           tb=tb))
        return out


CASES = [
    Combine("BG1 C=4 256-QAM", 0, 26000, 0.85, ((0, 4), (2, 4), (3, 4), (1, 4)), 14.0, 1,
            ctx=5),
    Combine("BG2 C=4 16-QAM", 1, 12000, 0.85, ((0, 2), (3, 2), (1, 2), (2, 2)), 4.0, 1,
            ctx=18),
    Combine("BG2 C=5 64-QAM limited buffer", 1, 15616, 0.85, ((0, 3), (2, 3), (3, 2)), 10.0, 1,
            ctx=43, tbs_lbrm=15616),
]


# =============================================================================
# Checks
# =============================================================================

def combine_errors(case, jobs, block):
    """The model's and the block's TB CRC outcome over the steps, and the classes."""
    errors = []
    outcome = [bool(job.result.tb_crc_ok) for job in jobs]
    if outcome[0]:
        errors.append(f"{case.name}: model passes at RV0, the seed no longer fails first")
    if not outcome[-1]:
        errors.append(f"{case.name}: model fails after the last step {outcome}")
    for step, job in enumerate(jobs):
        params = job.result.params
        if params.c < 4:
            errors.append(f"{case.name}: C = {params.c}, not four or more")
        status = job.result.status
        if step and status & (record.NEW_DATA | record.HARQ_LOST):
            errors.append(f"{case.name}: step {step} not combined as a retransmission")
        seen = block.memory.read(job.desc.record_addr & ~0xFF, 2)
        seen_ok = bool(int.from_bytes(seen, "little") & record.TB_CRC_OK)
        if seen_ok != outcome[step]:
            errors.append(f"{case.name}: step {step} record TB_CRC_OK {int(seen_ok)}, "
                          f"model {int(outcome[step])}")
    return errors


def wrap_errors(case, jobs):
    """The limited-buffer case must shorten Ncb, and a retransmission must wrap it."""
    params = [job.result.params for job in jobs]
    if not params[0].ncb < params[0].n:
        return [f"{case.name}: Ncb {params[0].ncb} is not below N {params[0].n}"]
    if not any(p.q0 + p.e1 > p.ncb_free and p.desc.rv for p in params):
        return [f"{case.name}: no retransmission wraps the circular buffer"]
    return []


def order_errors(capture, jobs):
    """Each job's write-back bursts in CB order, every CB's bursts before the next CB's."""
    errors = []
    images, _ = capture.attribute(jobs)
    for job in jobs:
        image = images.get(job.number)
        if image is None:
            continue
        addresses = [burst.address for burst in image.seen]
        if addresses != sorted(addresses):
            errors.append(f"job {job.number}: write-back not in address order")
        stride = job.result.params.cb_stride
        cbs = [(address - job.desc.softbuf_addr) // stride for address in addresses]
        if sorted(set(cbs)) != list(range(job.result.params.c)):
            errors.append(f"job {job.number}: write-back reached CBs {sorted(set(cbs))}")
    return errors


async def run_cases(dut, cases, interleave, watchdog, busy=0.0):
    block = Block(dut, P, read_latency=70, write_latency=110)
    await block.start(watchdog)
    capture = HarqCapture(dut).start()
    if busy:
        block.memory.backpressure(busy, salt=31)
        block.stream.stall(busy, salt=32)
    await block.configure()
    per_case = [case.jobs() for case in cases]
    if interleave:
        order = [jobs[step] for step in range(max(map(len, per_case)))
                 for jobs in per_case if step < len(jobs)]
    else:
        order = [job for jobs in per_case for job in jobs]
    await block.run(order, ahead=8)
    errors = capture.check(order)
    errors += order_errors(capture, order)
    dut._log.info("%d write-back and %d prefetch bursts captured for %d jobs", len(capture.bursts),
                  len(capture.reads), len(order))
    for case, jobs in zip(cases, per_case):
        errors += combine_errors(case, jobs, block)
        if case.tbs_lbrm:
            errors += wrap_errors(case, jobs)
        dut._log.info("%s: TB CRC %s, CB CRC %s", case.name,
                      ["pass" if job.result.tb_crc_ok else "fail" for job in jobs],
                      [[int(cb.crc_ok) for cb in job.result.record.cbs] for job in jobs])
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def combine_multi_cb_contexts_interleaved(dut):
    """Three contexts of four and five CBs interleaved, all four RVs, eight jobs in flight."""
    await run_cases(dut, CASES, interleave=True, watchdog=400_000, busy=0.3)
