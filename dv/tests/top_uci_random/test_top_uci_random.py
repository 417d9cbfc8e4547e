# =============================================================================
# test_top_uci_random.py : random UCI sections among random first transmissions
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import derive
from alm_model.scenario import tb_job
from tb import uci
from tb.driver import Block
from tb.seeds import rng

P = 64
JOBS = 16


def random_allocation(draw):
    """(n_symb, DMRS symbols, REs per symbol, data REs on DMRS, FH)."""
    n_symb = draw.randint(1, 14)
    # with one symbol and FH the first hop is empty
    fh = int(draw.random() < 0.4)
    style = draw.random()
    if style < 0.35:
        dmrs = {min(draw.choice((2, 3)), n_symb - 1)}
    elif style < 0.7:
        dmrs = {0}
    else:
        dmrs = {l for l in range(n_symb) if draw.random() < 0.25}
    if fh and draw.random() < 0.8:
        dmrs.add(n_symb // 2 + draw.randint(0, (n_symb - n_symb // 2 - 1) // 2))
    if len(dmrs) < n_symb and draw.random() < 0.5:
        dmrs.add(draw.randrange(n_symb))
    res = draw.choice((12, draw.randint(1, 48)))
    dmrs_res = draw.choice((0, 0, res // 2))
    return n_symb, tuple(sorted(dmrs)), res, dmrs_res, fh


def fraction(draw):
    roll = draw.random()
    return 0.0 if roll < 0.25 else 1.0 if roll < 0.35 else draw.uniform(0.01, 0.7)


def random_uci_job(draw, number):
    """A job with a random valid section that the block accepts."""
    while True:
        n_symb, dmrs, res, dmrs_res, fh = random_allocation(draw)
        ack_mode = draw.randint(0, 2)
        kinds = tuple(draw.randint(0, 2) for _ in range(3))
        steps = dict(csi1=fraction(draw), csi2=fraction(draw))
        if ack_mode == uci.ACK_FULL:
            steps["ack"] = fraction(draw)
        elif ack_mode == uci.ACK_RESERVED:
            steps["rvd"] = max(0.01, fraction(draw))
            steps["ack_of_rvd"] = draw.choice((0.0, 1.0, draw.random()))
        try:
            section = uci.sized(n_symb, dmrs, res, dmrs_res, fh, ack_mode, kinds, **steps)
        except AssertionError:
            continue
        mod, layers = draw.randint(1, 4), draw.randint(1, 4)
        if uci.n_re_sch(section, section.n_re) < 1 or section.n_re * layers < 8:
            continue
        bg2 = int(draw.random() < 0.5)
        tbs = uci.tbs_for(section, layers, 2 * mod, draw.uniform(0.2, 0.8), bg2)
        noiseless = draw.random() < 0.4
        job = uci.uci_job(tbs, section, bg2=bg2, mod=mod, layers=layers, rv=draw.randint(0, 3),
                          snr_db=None if noiseless else draw.uniform(0.0, 22.0),
                          seed=draw.getrandbits(20), ctx=number % 64, iter_max=draw.randint(1, 8),
                          et_en=draw.randint(0, 1), rnti=draw.getrandbits(16),
                          n_id=draw.getrandbits(10), scr_offset=draw.choice((0, draw.getrandbits(24))),
                          p=P)
        params = derive(job.desc, p=P)
        if params.param_err or params.k_prime < 2 * params.zc:
            continue
        # noiseless jobs keep the sign check, but need not decode at a random ITER_MAX
        job.noiseless = False
        job.extra["skew"] = draw.choice((0, 0, 32 * draw.randint(1, 8)))
        return job


def random_plain_job(draw, number):
    zc = draw.choice((8, 16, 24, 36, 52, 64))
    bg2 = draw.randint(0, 1)
    tbs = 8 * draw.randint(1, ((10 if bg2 else 22) * zc - 24) // 8)
    job = tb_job(tbs, bg2=bg2, zc=zc, mod=draw.randint(1, 4), layers=draw.randint(1, 4),
                 rate=draw.uniform(0.2, 0.8), iter_max=draw.randint(1, 8), ctx=number % 64,
                 seed=draw.getrandbits(20), snr_db=draw.choice((None, draw.uniform(0.0, 20.0))))
    job.noiseless = False
    return job


@cocotb.test()
async def random_uci_traffic(dut):
    """Random UCI sections and plain jobs in batches, random registers, stalls and gaps."""
    draw = rng(91)
    block = Block(dut, P, ring_size=draw.randint(3, 12), read_latency=draw.randint(1, 120),
                  write_latency=draw.randint(1, 120))
    await block.start(3_000_000)
    capture = uci.UciCapture(dut).start()
    block.memory.backpressure(draw.uniform(0.0, 0.5), salt=draw.getrandbits(16))
    block.stream.stall(draw.uniform(0.0, 0.4), salt=draw.getrandbits(16))
    await block.configure()
    jobs = []
    for batch in range(2):
        await block.set_llr(draw.randint(1, 127), draw.randint(0, 15))
        chunk = []
        for n in range(JOBS // 2):
            number = len(jobs) + n
            if draw.random() < 0.75:
                chunk.append(random_uci_job(draw, number))
            else:
                chunk.append(random_plain_job(draw, number))
        await uci.run(block, chunk, ahead=draw.randint(1, 8))
        jobs += chunk
    failures = uci.check_jobs(block, jobs, capture)
    for job in jobs:
        failures += [f"job {job.number}: {e}" for e in uci.model_classes_errors(job)]
        section = job.extra.get("section")
        if section is not None:
            dut._log.info("job %d: %s, n_symb %d, FH %d, DMRS %s, %s", job.number, job.name,
                          section.n_symb, section.fh, [l for l, (_, d) in enumerate(section.symbols)
                                                       if d and l < section.n_symb],
                          record.flag_names(job.result.status))
    assert not failures, "\n".join(failures)
    await block.check_idle()
