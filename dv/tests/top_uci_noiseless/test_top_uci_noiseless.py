# =============================================================================
# test_top_uci_noiseless.py : noiseless TBs with UCI on every modulation and layer count
# =============================================================================

import cocotb

from alm_model import record
from tb import uci
from tb.driver import Block
from tb.seeds import seed

P = 64

# =============================================================================
# Allocations and UCI sets
# =============================================================================

# name, n_symb, DMRS symbols, REs per symbol, data REs on DMRS symbols, FH
ALLOCATIONS = [
    ("type A, DMRS 2 and 11, data ahead of the first DMRS", 14, (2, 11), 24, 0, 0),
    ("type A, DMRS 3 and 9 with data, FH", 14, (3, 9), 24, 12, 1),
    ("type B, DMRS on symbol 0 only", 7, (0,), 36, 0, 0),
    ("type B, DMRS 0 and 5 with data, FH", 10, (0, 5), 24, 12, 1),
    ("type A, double-symbol DMRS 2 and 3", 12, (2, 3), 24, 0, 0),
    ("one PRB, DMRS 2 and 9, FH", 14, (2, 9), 12, 0, 1),
    ("one PRB, DMRS 2 with data", 14, (2,), 12, 6, 0),
    ("type B, four symbols, DMRS 0 and 2, FH", 4, (0, 2), 48, 0, 1),
]

# name, ACK mode, kinds (ACK, CSI1, CSI2), fractions of each step's room
UCI_SETS = [
    ("ACK of more than two bits, CSI1 and CSI2", uci.ACK_FULL, (0, 0, 0),
     dict(ack=0.3, csi1=0.3, csi2=0.4)),
    ("one-bit ACK on reserved REs below Q'_RVD, CSI1, two-bit CSI2", uci.ACK_RESERVED, (1, 0, 2),
     dict(rvd=0.4, ack_of_rvd=0.5, csi1=0.3, csi2=0.6)),
    ("two-bit ACK, Q'_ACK = 0 on reserved REs, one-bit CSI1, CSI2", uci.ACK_RESERVED, (2, 1, 0),
     dict(rvd=0.3, ack_of_rvd=0.0, csi1=0.2, csi2=0.5)),
    ("two-bit ACK on every reserved RE, CSI2 over them", uci.ACK_RESERVED, (2, 0, 1),
     dict(rvd=0.2, ack_of_rvd=1.0, csi2=0.6)),
    ("one-bit ACK below Q'_RVD, no CSI", uci.ACK_RESERVED, (1, 0, 0),
     dict(rvd=0.5, ack_of_rvd=0.3)),
    ("CSI1 of two bits and CSI2 without ACK", uci.ACK_NONE, (0, 2, 1),
     dict(csi1=0.4, csi2=0.3)),
    ("ACK of more than two bits alone", uci.ACK_FULL, (0, 0, 0), dict(ack=0.6)),
    ("two-bit CSI1 beside ACK of more than two bits", uci.ACK_FULL,
     (0, 2, 0), dict(ack=0.5, csi1=0.5, csi2=0.2)),
]

# every modulation on one to four layers, over the first two seeds
COMBINATIONS = [(mod, layers) for layers in (1, 2, 3, 4) for mod in (1, 2, 3, 4)]
ORDER = [0, 5, 10, 15, 3, 6, 9, 12, 1, 4, 11, 14, 2, 7, 8, 13]
JOBS = 8


def cases(run_seed):
    out = []
    for n in range(JOBS):
        slot = (JOBS * (run_seed - 1) + n) % len(ORDER) if run_seed < 3 else (5 * n + 3) % 16
        mod, layers = COMBINATIONS[ORDER[slot]]
        allocation = ALLOCATIONS[(n + run_seed) % len(ALLOCATIONS)]
        uci_set = UCI_SETS[(n + 3 * run_seed) % len(UCI_SETS)]
        out.append((mod, layers, allocation, uci_set))
    return out


def build(run_seed):
    jobs = []
    for n, (mod, layers, allocation, uci_set) in enumerate(cases(run_seed)):
        name, n_symb, dmrs, res, dmrs_res, fh = allocation
        set_name, ack_mode, kinds, fractions = uci_set
        section = uci.sized(n_symb, dmrs, res, dmrs_res, fh, ack_mode, kinds, **fractions)
        bg2 = n % 2
        tbs = uci.tbs_for(section, layers, 2 * mod, 0.5, bg2)
        job = uci.uci_job(tbs, section, bg2=bg2, mod=mod, layers=layers, rv=n % 4,
                          seed=1000 * run_seed + 10 * n, ctx=n, iter_max=8, et_en=1,
                          rnti=0x2200 + 13 * n, n_id=(41 * n + run_seed) % 1024, p=P,
                          scr_offset=0 if n % 3 else 1000 * n + 7)
        job.name = f"{set_name}; {name}; Qm={2 * mod} NL={layers} A={job.desc.tbs}"
        jobs.append(job)
    return jobs


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def noiseless_uci_every_modulation(dut):
    """Each UCI set and allocation on its modulation and layer count: TB CRC passes,
    regions match the model byte for byte and every UCI LLR has its coded bit's sign."""
    run_seed = seed()
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    jobs = build(run_seed)
    for n, job in enumerate(jobs):
        uci.place(block, job, skew=96 if n % 3 == 1 else 0)
    await block.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(len(jobs))
    for job in jobs:
        job.extra["retired"] = True
        dut._log.info("job %d: %s, %d punctured REs", job.number, job.name,
                      int(job.extra["uci"].punct.sum()))
    failures = uci.check_jobs(block, jobs, capture)
    for job in jobs:
        if not job.result.status & record.TB_CRC_OK:
            failures.append(f"job {job.number}: model TB CRC failed on a noiseless UCI job")
        failures += [f"job {job.number}: {e}" for e in uci.model_classes_errors(job)]
    assert not failures, "\n".join(failures)
    await block.check_idle()
