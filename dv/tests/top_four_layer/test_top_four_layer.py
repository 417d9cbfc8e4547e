# =============================================================================
# test_top_four_layer.py : three- and four-layer TBs end to end at P = 64
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model import record, vectors
from alm_model.params import Descriptor
from alm_model.scenario import Job, raw_job, resize_packet, tb_job
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 64

# =============================================================================
# Noiseless first transmissions
# =============================================================================

# tbs, bg2, zc, mod, layers, rv, rate
NOISELESS = [
    (8,    1, 3,  1, 3, 0, 0.30),
    (200,  1, 24, 2, 4, 1, 0.12),
    (400,  1, 48, 3, 3, 2, 0.15),
    (600,  1, 64, 4, 4, 3, 0.15),
    (104,  0, 7,  1, 4, 0, 0.25),
    (512,  0, 26, 2, 3, 1, 0.20),
    (1000, 0, 52, 3, 4, 2, 0.25),
    (1368, 0, 64, 4, 3, 0, 0.60),
    (160,  1, 22, 4, 3, 0, 0.40),
    (704,  0, 36, 1, 3, 3, 0.25),
]


@cocotb.test()
async def noiseless_every_modulation(dut):
    """Noiseless TBs at every modulation and RV on three and four layers, ITER_MAX = 1."""
    block = Block(dut, P)
    await block.start(500_000)
    await block.configure()
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, rv, rate) in enumerate(NOISELESS):
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rv=rv, rate=rate,
                           iter_max=1, et_en=0, ctx=number, seed=7000 + number,
                           rnti=0x700 + 3 * number, n_id=(37 * number) % 1024))
    await block.run(jobs, ahead=8)
    for job in jobs:
        assert job.result.iterations == [1], f"model: {job.name} {job.result.iterations}"
    await block.check_idle()


# =============================================================================
# Noisy first transmissions
# =============================================================================

# tbs, bg2, zc, mod, layers, rate, snr_db, et_en
NOISY = [
    (400,  1, 48, 2, 3, 0.50, 6.0, 0),
    (400,  1, 48, 2, 4, 0.50, 4.5, 1),
    (800,  0, 40, 1, 3, 0.40, 1.0, 1),
    (1000, 0, 52, 3, 4, 0.60, 12.5, 0),
    (1200, 0, 64, 4, 3, 0.70, 19.0, 1),
    (600,  1, 64, 4, 4, 0.45, 14.0, 1),
]


@cocotb.test()
async def noisy_bit_exact(dut):
    """AWGN TBs near threshold on three and four layers, every result against the model."""
    block = Block(dut, P)
    await block.start(1_200_000)
    await block.configure()
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, rate, snr, et_en) in enumerate(NOISY):
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                           iter_max=8, et_en=et_en, ctx=20 + number, seed=7100 + number))
    await block.run(jobs[:3], ahead=3)
    await block.set_llr(45, 2)
    await block.run(jobs[3:], ahead=3)
    passed = sum(bool(job.result.tb_crc_ok) for job in jobs)
    dut._log.info("model: %d of %d noisy TBs pass their TB CRC", passed, len(jobs))
    assert 0 < passed < len(jobs), "the noisy set must hold passing and failing TBs"
    await block.check_idle()


# =============================================================================
# Combining
# =============================================================================

@dataclass
class Combine:
    """One TB sent as (RV, MOD, layers) steps on one context, N_RE fixed.

    The seeds were chosen with the model so that the TB CRC fails at RV0 and
    passes after the last step, and the test asserts that it still does.
    """
    name: str
    bg2: int
    tbs: int
    zc: int
    rate: float
    steps: tuple
    snr_db: float
    seed: int
    ctx: int

    def jobs(self):
        tb = vectors.encode_tb(self.tbs, self.bg2, self.zc, seed=self.seed)
        first_mod, first_layers = self.steps[0][1], self.steps[0][2]
        n_re = vectors.n_re_for_rate(tb, self.rate, first_mod, first_layers)
        out = []
        for step, (rv, mod, layers) in enumerate(self.steps):
            tx = vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x3100, n_id=17,
                                  snr_db=self.snr_db, seed=self.seed * 10 + step,
                                  new_ctx=int(step == 0), iter_max=10, et_en=1, ctx=self.ctx)
            out.append(Job(tx.desc, tx.beats, f"{self.name} step {step} RV{rv} Qm={2 * mod} "
                           f"NL={layers}", tb=tb))
        return out


COMBINE = [
    Combine("BG1 QPSK four to one layers", 0, 1000, 64, 0.30,
            ((0, 1, 4), (2, 1, 3), (3, 1, 2), (1, 1, 1)), -4.0, 1, ctx=5),
    Combine("BG2 16-QAM then 64-QAM", 1, 600, 64, 0.70,
            ((0, 2, 3), (2, 3, 3), (3, 3, 4)), 5.0, 1, ctx=12),
    Combine("BG2 QPSK three and four layers", 1, 400, 64, 0.25,
            ((0, 1, 3), (2, 1, 4), (3, 1, 3), (1, 1, 4)), -6.0, 1, ctx=33),
]


@cocotb.test()
async def combining_with_layer_and_modulation_changes(dut):
    """All four RVs combined, the layer count and the modulation changing, buffers checked."""
    block = Block(dut, P, read_latency=70, write_latency=110)
    await block.start(2_500_000)
    capture = HarqCapture(dut).start()
    block.memory.backpressure(0.2, salt=41)
    block.stream.stall(0.2, salt=42)
    await block.configure()
    per_case = [case.jobs() for case in COMBINE]
    order = [jobs[step] for step in range(max(map(len, per_case)))
             for jobs in per_case if step < len(jobs)]
    await block.run(order, ahead=6)
    errors = capture.check(order)
    for case, jobs in zip(COMBINE, per_case):
        outcome = [bool(job.result.tb_crc_ok) for job in jobs]
        dut._log.info("%s: TB CRC %s, iterations %s", case.name, outcome,
                      [job.result.iterations for job in jobs])
        if outcome[0] or not outcome[-1]:
            errors.append(f"{case.name}: model outcome {outcome}, expected fail then pass")
        for step, job in enumerate(jobs[1:], 1):
            if job.result.status & (record.NEW_DATA | record.HARQ_LOST):
                errors.append(f"{case.name}: step {step} not combined as a retransmission")
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()


# =============================================================================
# Zero scale
# =============================================================================

@cocotb.test()
async def one_layer_at_zero_scale(dut):
    """One of four layers at scale zero, and the lone layer of a three-layer RE at zero."""
    block = Block(dut, P)
    await block.start(500_000)
    await block.configure()
    jobs = [
        tb_job(400, bg2=1, zc=48, mod=2, layers=4, rate=0.12, scale=[40, 40, 0, 40],
               iter_max=8, ctx=40, seed=7200),
        tb_job(600, bg2=0, zc=32, mod=1, layers=4, rate=0.15, scale=[0, 60, 60, 60],
               noise_layers=[None, 6.0, 6.0, 6.0], iter_max=8, ctx=41, seed=7201),
        tb_job(1000, bg2=0, zc=52, mod=3, layers=3, rate=0.3, scale=[30, 30, 0],
               noise_layers=[15.0, 15.0, None], iter_max=8, ctx=42, seed=7202),
        tb_job(400, bg2=1, zc=48, mod=4, layers=4, rate=0.2, scale=[30, 0, 30, 30],
               iter_max=8, ctx=43, seed=7203),
    ]
    await block.run(jobs)
    await block.check_idle()


# =============================================================================
# Short and long packets
# =============================================================================

@cocotb.test()
async def packets_one_beat_short_and_long(dut):
    """Packets of 2 N_RE - 1 and 2 N_RE + 1 beats on three and four layers, between good jobs."""
    block = Block(dut, P, read_latency=30, write_latency=30)
    await block.start(800_000)
    block.stream.stall(0.2, salt=51)
    await block.configure()
    jobs = []
    for number, (layers, extra) in enumerate(((3, -1), (4, -1), (3, 1), (4, 1), (4, -2),
                                               (3, 3))):
        job = tb_job(400, bg2=1, zc=48, mod=2 + number % 2, layers=layers, rate=0.3,
                     iter_max=4, ctx=50 + number, seed=7300 + number)
        assert len(job.beats) == 2 * job.desc.n_re
        resize_packet(job, len(job.beats) + extra, seed=number)
        job.name += f" {2 * job.desc.n_re + extra} beats"
        jobs.append(job)
        jobs.append(tb_job(600, bg2=0, zc=32, mod=1 + number % 4, layers=1 + number % 4,
                           rate=0.4, iter_max=4, ctx=56 + number, seed=7350 + number))
    await block.run(jobs, ahead=4)
    flags = [job.result.status for job in jobs[0::2]]
    for status, want in zip(flags, [record.INPUT_SHORT] * 2 + [record.INPUT_LONG] * 2
                            + [record.INPUT_SHORT, record.INPUT_LONG]):
        assert status & want and not status & (record.INPUT_SHORT | record.INPUT_LONG) & ~want, \
            f"model flags {record.flag_names(status)}"
    assert all(job.result.status & record.TB_CRC_OK for job in jobs[1::2])
    assert block.monitor.beats == sum(len(job.beats) for job in jobs), \
        f"{block.monitor.beats} stream beats taken of {sum(len(job.beats) for job in jobs)}"
    await block.check_idle()


# =============================================================================
# Traffic
# =============================================================================

@cocotb.test()
async def back_to_back_layer_counts(dut):
    """Jobs of one to four layers back to back, eight in flight, AXI and stream stalls."""
    block = Block(dut, P, ring_size=9, read_latency=50, write_latency=80)
    await block.start(1_500_000)
    block.memory.backpressure(0.3, salt=61)
    block.stream.stall(0.3, salt=62)
    await block.configure()
    shapes = [(8, 1, 3, 1, 0.3), (1368, 0, 64, 4, 0.5), (40, 1, 6, 2, 0.2),
              (1000, 0, 52, 3, 0.6), (600, 1, 64, 1, 0.3), (104, 0, 7, 2, 0.4)]
    layer_order = [1, 3, 4, 2, 4, 3, 1, 4, 3, 3, 2, 4]
    jobs = []
    for number, layers in enumerate(layer_order):
        tbs, bg2, zc, mod, rate = shapes[number % len(shapes)]
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate,
                           snr_db=None if number % 2 else 10.0 + 2 * mod, iter_max=4,
                           et_en=number % 2, ctx=(number * 7) % 64, seed=7400 + number,
                           rnti=0x2400 + number))
    await block.run(jobs, ahead=8)
    await block.check_idle()


# =============================================================================
# Parameter errors
# =============================================================================


@cocotb.test()
async def rejected_four_layer_jobs(dut):
    """Four-layer descriptors that break a rule drop their two-beat REs, later jobs decode."""
    block = Block(dut, P)
    await block.start(400_000)
    await block.configure()
    base = dict(tbs=400, n_re=100, bg2=1, mod=2, iter_max=4, zc=48, ctx=9)
    bad = [
        ("E1 too large on four layers", dict(tbs=8, zc=3, n_re=400, mod=4, layers_minus_1=3)),
        ("E1 too large on three layers", dict(tbs=8, zc=3, n_re=520, mod=4, layers_minus_1=2)),
        ("MOD 0 on four layers", dict(mod=0, layers_minus_1=3)),
    ]
    jobs = []
    for number, (name, fields) in enumerate(bad):
        desc = Descriptor(**{**base, **fields})
        jobs.append(raw_job(desc, name=name))
        jobs.append(tb_job(400, bg2=1, zc=48, mod=2, layers=3 + number % 2, rate=0.4,
                           iter_max=2, ctx=30 + number, seed=7500 + number))
    await block.run(jobs, ahead=4)
    for job in jobs[0::2]:
        assert len(job.beats) == 2 * job.desc.n_re
        assert job.result.status == record.PARAM_ERR, f"model: {job.name} not rejected"
        assert len(job.result.params.errors) == 1, f"{job.name}: {job.result.params.errors}"
    assert all(job.result.status & record.TB_CRC_OK for job in jobs[1::2])
    await block.check_idle()
