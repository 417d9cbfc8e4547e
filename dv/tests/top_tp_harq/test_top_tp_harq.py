# =============================================================================
# test_top_tp_harq.py : retransmissions across modulation and transform precoding
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model import record
from alm_model.vectors import encode_tb
from tb.driver import Block
from tb.tp import plain_job, tp_job

P = 64
SNR_DB = 4.0
RATE = 0.6


@dataclass
class Combine:
    """One TB sent as steps (TP or plain, MOD, RV, M_RB) on one context.

    The model fails the first step and passes the last at this SNR and seed.
    """
    name: str
    tbs: int
    bg2: int
    steps: tuple
    ctx: int
    sb_fmt: int = 0
    seed: int = 1

    def jobs(self):
        tb = encode_tb(self.tbs, bg2=self.bg2, zc=64, seed=self.seed)
        out = []
        for step, (kind, mod, rv, m_rb) in enumerate(self.steps):
            common = dict(mod=mod, rv=rv, rate=RATE, snr_db=SNR_DB, seed=self.seed * 10 + step,
                          ctx=self.ctx, new_ctx=int(step == 0), ndi=1, iter_max=8, et_en=1,
                          sb_fmt=self.sb_fmt, tb=tb, rnti=0x4400)
            job = (tp_job(self.tbs, m_rb, **common) if kind == "tp"
                   else plain_job(self.tbs, layers=1, **common))
            job.name = f"{self.name} step {step}: {job.name}"
            out.append(job)
        return out


CASES = [
    Combine("16-QAM then pi/2-BPSK, both on TP", 1000, 0, (("tp", 2, 0, 10), ("tp", 0, 2, 10)),
            ctx=3),
    Combine("plain 16-QAM, TP QPSK, plain 64-QAM", 600, 1,
            (("plain", 2, 0, 0), ("tp", 1, 2, 12), ("plain", 3, 3, 0)), ctx=7),
    Combine("TP 16-QAM, plain 16-QAM, TP pi/2-BPSK in 4-bit soft buffers", 1000, 0,
            (("tp", 2, 0, 16), ("plain", 2, 2, 0), ("tp", 0, 1, 16)), ctx=12, sb_fmt=2),
]


@cocotb.test()
async def combine_across_changes(dut):
    """Retransmissions that change the modulation and switch transform
    precoding on and off combine as retransmissions, never HARQ_LOST, with
    soft buffers, records and payloads bit-exact to the model."""
    block = Block(dut, P, read_latency=60, write_latency=60)
    await block.start(3_000_000)
    await block.configure()
    failures = []
    for case in CASES:
        jobs = case.jobs()
        await block.run(jobs, ahead=1)
        outcome = [bool(job.result.status & record.TB_CRC_OK) for job in jobs]
        if outcome[0] or not outcome[-1]:
            failures.append(f"{case.name}: model TB CRC {outcome}, expected a first fail "
                            f"and a last pass")
        for job in jobs[1:]:
            status = job.result.status
            if status & (record.NEW_DATA | record.HARQ_LOST):
                failures.append(f"{job.name}: model status {record.flag_names(status)}")
        dut._log.info("%s: TB CRC %s", case.name, outcome)
    assert not failures, "\n".join(failures)
    await block.check_idle()
