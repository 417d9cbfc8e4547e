# =============================================================================
# test_top_uci_harq.py : retransmissions whose UCI changes E, combined bit-exact
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model import record, vectors
from alm_model.scenario import Job
from tb import uci
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 64


@dataclass
class Combine:
    """One TB sent as (RV, MOD, layers, UCI set) steps on one context, on one allocation.

    A step's UCI set changes N_RE_SCH and so E. A step without a UCI set has
    UCI_EN clear and takes every RE for UL-SCH. The seed and SNR were chosen
    with the model so that the TB CRC fails at RV0 and passes after the last
    step, and the test asserts that it still does.
    """
    name: str
    bg2: int
    tbs: int
    zc: int
    allocation: tuple            # n_symb, DMRS, REs per symbol, data REs on DMRS, FH
    steps: tuple
    snr_db: float
    seed: int
    ctx: int

    def jobs(self):
        tb = vectors.encode_tb(self.tbs, self.bg2, self.zc, seed=self.seed)
        n_symb, dmrs, res, dmrs_res, fh = self.allocation
        out = []
        for step, (rv, mod, layers, uci_set) in enumerate(self.steps):
            common = dict(mod=mod, layers=layers, rv=rv, rnti=0x3300 + self.ctx, n_id=19 * self.ctx,
                          snr_db=self.snr_db, iter_max=10, et_en=1, new_ctx=int(step == 0),
                          ndi=self.ctx & 1, ctx=self.ctx)
            label = f"{self.name} step {step} RV{rv} Qm={2 * mod} NL={layers}"
            if uci_set is None:
                n_re = uci.symbol_table(n_symb, set(dmrs), res, dmrs_res)
                n_re = sum(count for count, _ in n_re)
                tx = vectors.transmit(tb, n_re, seed=self.seed * 10 + step, **common)
                out.append(Job(tx.desc, tx.beats, f"{label} without UCI", tb=tb))
                continue
            ack_mode, kinds, fractions = uci_set
            section = uci.sized(n_symb, dmrs, res, dmrs_res, fh, ack_mode, kinds, **fractions)
            job = uci.uci_job(self.tbs, section, tb=tb, seed=self.seed * 10 + step, p=P, **common)
            job.name = f"{label} with UCI"
            job.noiseless = False
            out.append(job)
        return out


FULL = (uci.ACK_FULL, (0, 0, 0), dict(ack=0.3, csi1=0.2, csi2=0.3))
RESERVED = (uci.ACK_RESERVED, (2, 1, 0), dict(rvd=0.3, ack_of_rvd=0.5, csi1=0.1, csi2=0.2))
CSI_ONLY = (uci.ACK_NONE, (0, 0, 2), dict(csi1=0.1, csi2=0.1))

CASES = [
    Combine("BG1 type A", 0, 1000, 52, (14, (2, 11), 36, 0, 0),
            ((0, 2, 1, FULL), (2, 2, 1, RESERVED), (3, 2, 1, None), (1, 2, 1, CSI_ONLY)),
            8.0, 3, ctx=5),
    Combine("BG2 FH, one PRB, layers and modulation change", 1, 496, 64,
            (14, (2, 9), 12, 6, 1), ((0, 1, 2, None), (2, 3, 2, FULL), (3, 1, 4, RESERVED)),
            2.0, 4, ctx=17),
]


@cocotb.test()
async def retransmissions_change_uci(dut):
    """Each TB's steps interleaved with AXI stalls; every write-back and prefetch against the
    model, the soft buffers after the last step and every UCI region byte for byte."""
    block = Block(dut, P, read_latency=70, write_latency=110)
    await block.start(3_000_000)
    harq = HarqCapture(dut).start()
    capture = uci.UciCapture(dut).start()
    block.memory.backpressure(0.2, salt=51)
    block.stream.stall(0.2, salt=52)
    await block.configure()
    per_case = [case.jobs() for case in CASES]
    order = [jobs[step] for step in range(max(map(len, per_case)))
             for jobs in per_case if step < len(jobs)]
    await uci.run(block, order, ahead=8)
    errors = harq.check(order)
    errors += uci.check_jobs(block, order, capture)
    for case, jobs in zip(CASES, per_case):
        outcome = [bool(job.result.tb_crc_ok) for job in jobs]
        if outcome[0] or not outcome[-1]:
            errors.append(f"{case.name}: model TB CRC {outcome}, the seed no longer fails "
                          f"first and passes after combining")
        sizes = [job.result.params.e1 for job in jobs]
        if len(set(sizes)) != len(sizes):
            errors.append(f"{case.name}: E1 {sizes} does not change with every step")
        for step, job in enumerate(jobs):
            if step and job.result.status & (record.NEW_DATA | record.HARQ_LOST):
                errors.append(f"{case.name}: step {step} not combined as a retransmission")
        dut._log.info("%s: E1 %s, TB CRC %s, iterations %s", case.name, sizes,
                      ["pass" if job.result.tb_crc_ok else "fail" for job in jobs],
                      [job.result.iterations for job in jobs])
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()
