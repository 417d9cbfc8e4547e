# =============================================================================
# test_top_harq_combine.py : failed first transmissions passing after combining
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model import record, vectors
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 64


# =============================================================================
# Cases
# =============================================================================

@dataclass
class Combine:
    """One TB sent as (RV, MOD) steps on one context, all at one SNR.

    The seed picks the TB bits and the noise of every step. Each seed was
    chosen with the model so that the TB CRC fails at RV0 and passes after
    the last step, and the test asserts that it still does.
    """
    name: str
    bg2: int
    tbs: int
    zc: int
    rate: float
    steps: tuple
    snr_db: float
    seed: int
    tbs_lbrm: int = 0
    layers: int = 1
    ctx: int = 0

    def jobs(self):
        tb = vectors.encode_tb(self.tbs, self.bg2, self.zc, seed=self.seed)
        n_re = vectors.n_re_for_rate(tb, self.rate, self.steps[0][1], self.layers)
        out = []
        for step, (rv, mod) in enumerate(self.steps):
            tx = vectors.transmit(tb, n_re, mod, self.layers, rv, rnti=0x3100 + self.ctx,
                                  n_id=17 * self.ctx, snr_db=self.snr_db,
                                  seed=self.seed * 10 + step, tbs_lbrm=self.tbs_lbrm,
                                  new_ctx=int(step == 0), ndi=self.ctx & 1, iter_max=10,
                                  et_en=1, ctx=self.ctx)
            out.append(Job(tx.desc, tx.beats, f"{self.name} step {step} RV{rv} Qm={2 * mod}",
                           tb=tb))
        return out


CASES = [
    Combine("BG1 rate 0.30 QPSK", 0, 1000, 64, 0.30, ((0, 1), (2, 1)), -3.0, 1, ctx=4),
    Combine("BG1 rate 0.85 16-QAM then 64-QAM", 0, 1200, 64, 0.85, ((0, 2), (2, 3), (3, 3)),
            7.0, 1, ctx=11),
    Combine("BG2 rate 0.25 QPSK limited buffer", 1, 400, 64, 0.25,
            ((0, 1), (2, 1), (3, 1), (1, 1)), -6.0, 1, tbs_lbrm=1200, ctx=22),
    Combine("BG2 rate 0.80 16-QAM", 1, 600, 64, 0.80, ((0, 2), (2, 2), (3, 2), (1, 2)),
            4.0, 1, ctx=37),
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
    dut._log.info("%d write-back and %d prefetch bursts captured for %d jobs", len(capture.bursts),
                  len(capture.reads), len(order))
    for case, jobs in zip(cases, per_case):
        errors += combine_errors(case, jobs, block)
        if case.tbs_lbrm:
            errors += wrap_errors(case, jobs)
        dut._log.info("%s: TB CRC %s, iterations %s", case.name,
                      ["pass" if job.result.tb_crc_ok else "fail" for job in jobs],
                      [job.result.iterations for job in jobs])
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def combine_one_context_at_a_time(dut):
    """Each TB's steps back to back on its context, soft buffers checked after every step."""
    await run_cases(dut, CASES, interleave=False, watchdog=2_000_000)


@cocotb.test()
async def combine_contexts_interleaved(dut):
    """The same steps with the four contexts interleaved, eight jobs in flight and AXI stalls."""
    await run_cases(dut, CASES, interleave=True, watchdog=3_000_000, busy=0.3)
