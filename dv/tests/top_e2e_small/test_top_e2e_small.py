# =============================================================================
# test_top_e2e_small.py : transport blocks end to end at P = 64
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import Descriptor
from alm_model.scenario import raw_job, resize_packet, tb_job
from tb.driver import COMPLETED_COUNT, ID, ID_VALUE, Block

P = 64

# =============================================================================
# Noiseless first transmissions
# =============================================================================

# tbs, bg2, zc, mod, layers, rv, rate
NOISELESS = [
    (8,    1, 3,  1, 1, 0, 0.30),
    (8,    1, 4,  2, 2, 1, 0.10),
    (40,   1, 6,  3, 1, 2, 0.08),
    (200,  1, 24, 4, 2, 3, 0.15),
    (400,  1, 48, 1, 2, 2, 0.15),
    (600,  1, 64, 2, 1, 0, 0.60),
    (8,    0, 2,  1, 1, 0, 0.30),
    (104,  0, 7,  4, 1, 1, 0.25),
    (256,  0, 13, 2, 2, 3, 0.25),
    (512,  0, 26, 3, 2, 0, 0.50),
    (1000, 0, 52, 1, 1, 1, 0.25),
    (1368, 0, 64, 4, 2, 2, 0.25),
    (80,   1, 11, 1, 2, 2, 0.10),
    (160,  1, 22, 3, 1, 0, 0.40),
    (120,  0, 9,  2, 2, 1, 0.25),
    (704,  0, 36, 2, 1, 3, 0.25),
]


def noiseless_jobs(iter_max, seed):
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, rv, rate) in enumerate(NOISELESS):
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rv=rv, rate=rate,
                           iter_max=iter_max, et_en=0, ctx=number, seed=seed + number,
                           rnti=0x100 + 7 * number, n_id=(31 * number) % 1024))
    return jobs


@cocotb.test()
async def noiseless_one_iteration(dut):
    """Noiseless TBs at every modulation, RV and layer count decode with ITER_MAX = 1."""
    block = Block(dut, P)
    await block.start(400_000)
    await block.configure()
    await block.run(noiseless_jobs(1, 1000), ahead=8)
    await block.check_idle()


@cocotb.test()
async def noiseless_eight_iterations(dut):
    """The same set with eight fixed iterations and new scrambling seeds."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    await block.run(noiseless_jobs(8, 2000), ahead=8)
    await block.check_idle()


# =============================================================================
# Noisy first transmissions
# =============================================================================

# tbs, bg2, zc, mod, layers, rate, snr_db, et_en
NOISY = [
    (400,  1, 48, 2, 1, 0.50, 6.5, 0),
    (400,  1, 48, 2, 1, 0.50, 4.5, 1),
    (800,  0, 40, 1, 2, 0.40, 1.5, 1),
    (1000, 0, 52, 3, 2, 0.60, 13.0, 0),
    (1200, 0, 64, 4, 1, 0.70, 19.0, 1),
    (120,  1, 15, 1, 1, 0.30, -1.0, 1),
    (600,  1, 64, 2, 2, 0.45, 5.0, 0),
    (256,  0, 13, 1, 1, 0.80, 5.5, 1),
]


@cocotb.test()
async def noisy_bit_exact(dut):
    """AWGN TBs near threshold: iteration counts, CB and TB CRC status, payload bit-exact."""
    block = Block(dut, P)
    await block.start(1_500_000)
    await block.configure()
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, rate, snr, et_en) in enumerate(NOISY):
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                           iter_max=8 if number % 3 else 13, et_en=et_en, ctx=20 + number,
                           seed=3000 + number))
    await block.run(jobs[:4], ahead=4)

    # a smaller clip and a larger offset for the second half
    await block.set_llr(31, 3)
    await block.run(jobs[4:], ahead=4)
    passed = sum(bool(job.result.tb_crc_ok) for job in jobs)
    dut._log.info("model: %d of %d noisy TBs pass their TB CRC", passed, len(jobs))
    assert 0 < passed < len(jobs), "the noisy set must hold passing and failing TBs"
    await block.check_idle()


# =============================================================================
# Traffic
# =============================================================================


def mixed_jobs(seed, count, ctx_base=0):
    shapes = [
        (8, 1, 3, 1, 1, 0.3), (1368, 0, 64, 4, 2, 0.5), (40, 1, 6, 2, 1, 0.2),
        (1000, 0, 52, 3, 1, 0.6), (600, 1, 64, 1, 2, 0.3), (104, 0, 7, 2, 2, 0.4),
    ]
    jobs = []
    for number in range(count):
        tbs, bg2, zc, mod, layers, rate = shapes[number % len(shapes)]
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate,
                           snr_db=None if number % 2 else 9.0 + 2 * mod,
                           iter_max=4, et_en=number % 2, ctx=(ctx_base + number * 5) % 64,
                           seed=seed + number, rnti=0x2000 + number))
    return jobs


@cocotb.test()
async def in_flight_with_backpressure(dut):
    """Small and large TBs eight deep through the ring, random AXI stalls and TVALID gaps."""
    block = Block(dut, P, ring_size=5, read_latency=60, write_latency=90)
    await block.start(2_000_000)
    block.memory.backpressure(0.3, salt=11)
    block.stream.stall(0.25, salt=12)
    await block.configure()
    await block.run(mixed_jobs(4000, 14), ahead=4)
    await block.check_idle()


@cocotb.test()
async def short_and_long_packets(dut):
    """Packets below and above N_RE are padded or cut and flagged, between good jobs."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    jobs = [
        tb_job(400, bg2=1, zc=48, mod=2, layers=1, rate=0.3, iter_max=4, ctx=1, seed=50),
        tb_job(400, bg2=1, zc=48, mod=2, layers=2, rate=0.3, iter_max=4, ctx=2, seed=51),
        tb_job(600, bg2=0, zc=32, mod=1, layers=1, rate=0.3, iter_max=4, ctx=3, seed=52),
        tb_job(600, bg2=0, zc=32, mod=3, layers=2, rate=0.3, iter_max=4, ctx=4, seed=53),
        tb_job(600, bg2=0, zc=32, mod=4, layers=1, rate=0.3, iter_max=4, ctx=5, seed=54),
        tb_job(200, bg2=1, zc=24, mod=1, layers=1, rate=0.3, iter_max=4, ctx=6, seed=55),
    ]
    resize_packet(jobs[0], len(jobs[0].beats) * 3 // 4)
    resize_packet(jobs[1], 1)
    resize_packet(jobs[3], len(jobs[3].beats) + 37, seed=7)
    resize_packet(jobs[4], len(jobs[4].beats) + 1, seed=8)
    await block.run(jobs, ahead=6)
    flags = [job.result.status for job in jobs]
    assert flags[0] & record.INPUT_SHORT and flags[1] & record.INPUT_SHORT
    assert flags[3] & record.INPUT_LONG and flags[4] & record.INPUT_LONG
    assert flags[5] & record.TB_CRC_OK
    await block.check_idle()


@cocotb.test()
async def llr_registers_written_in_flight(dut):
    """LLR_CLIP and MS_OFFSET written while fetched jobs decode apply only to later jobs."""
    block = Block(dut, P)
    await block.start(800_000)
    await block.configure(llr_clip=100, ms_offset=2)
    first = mixed_jobs(6000, 4)
    second = mixed_jobs(6100, 4, ctx_base=1)
    await block.submit(first)
    await block.wait_fetched()
    assert block.retired == 0 and await block.regs.read_ok(COMPLETED_COUNT) < len(first), \
        "the first jobs retired before the registers could be written in flight"
    await block.set_llr(9, 0)
    await block.submit(second)
    await block.wait_completed(len(first) + len(second))
    block.check_all(first + second)
    await block.set_llr(0, 1)
    zero = [tb_job(400, bg2=1, zc=48, mod=2, rate=0.4, iter_max=2, ctx=50, seed=6200)]
    await block.run(zero)
    # zero LLRs decide every bit 0, and the all-zero TB passes its own CRC
    assert zero[0].result.payload == bytes(50), "model: LLR_CLIP = 0 gave a nonzero payload"
    await block.check_idle()


# =============================================================================
# Parameter errors and zero scale
# =============================================================================


def rejected(**fields):
    base = dict(tbs=400, n_re=100, bg2=1, mod=2, iter_max=4, zc=48, ctx=9)
    base.update(fields)
    return Descriptor(**base)


@cocotb.test()
async def parameter_errors_then_good_jobs(dut):
    """Each rejection rule alone gives PARAM_ERR, drops its packet, and later jobs decode."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    bad = [
        ("MOD 0", rejected(mod=0)),
        ("MOD 5", rejected(mod=5)),
        ("ITER_MAX 0", rejected(iter_max=0)),
        ("TBS 0", rejected(tbs=0, zc=8)),
        ("TBS not bytes", rejected(tbs=404)),
        ("Zc 17", rejected(zc=17, tbs=120)),
        ("Zc above P", rejected(zc=96, tbs=800)),
        ("F < 0", rejected(zc=20)),
        ("N_RE 0", rejected(n_re=0)),
        ("E1 too large", rejected(tbs=8, zc=3, n_re=1200, mod=4, two_layers=1)),
        ("Ncb below K - 2Zc", rejected(tbs_lbrm=255)),
        ("K' below 2 Zc", rejected(tbs=8, zc=13, n_re=40)),
    ]
    jobs = []
    for number, (name, desc) in enumerate(bad):
        jobs.append(raw_job(desc, name=name))
        if number % 4 == 3:
            jobs.append(tb_job(400, bg2=1, zc=48, mod=2, rate=0.4, iter_max=2, ctx=30 + number,
                               seed=60 + number))
    misaligned_softbuf = raw_job(rejected(), name="SOFTBUF_ADDR misaligned")
    misaligned_softbuf.extra["softbuf_addr"] = 0x1000_0100
    misaligned_out = raw_job(rejected(), name="OUT_ADDR misaligned")
    misaligned_out.extra["out_addr"] = 0x0300_0010
    jobs += [misaligned_softbuf, misaligned_out]
    jobs.append(tb_job(600, bg2=0, zc=32, mod=3, layers=2, rate=0.5, iter_max=4, ctx=9, seed=70))
    await block.run(jobs, ahead=7)
    for job in jobs:
        if job.name in [name for name, _ in bad] or "misaligned" in job.name:
            assert job.result.status == record.PARAM_ERR, f"model: {job.name} not rejected"
            assert len(job.result.params.errors) == 1, f"{job.name}: {job.result.params.errors}"
    assert jobs[-1].result.status & record.TB_CRC_OK
    await block.check_idle()


@cocotb.test()
async def one_layer_at_zero_scale(dut):
    """Two layers with layer 1 at scale zero, then layer 0 at zero, against the model."""
    block = Block(dut, P)
    await block.start(400_000)
    await block.configure()
    jobs = [
        tb_job(400, bg2=1, zc=48, mod=2, layers=2, rate=0.15, scale=[40, 0], iter_max=8,
               ctx=40, seed=80),
        tb_job(600, bg2=0, zc=32, mod=1, layers=2, rate=0.2, scale=[0, 60], iter_max=8,
               ctx=41, seed=81),
        tb_job(1000, bg2=0, zc=52, mod=3, layers=2, rate=0.5, scale=[0, 30], iter_max=8,
               noise_layers=[None, 15.0], ctx=42, seed=82),
    ]
    await block.run(jobs)
    await block.check_idle()


# =============================================================================
# Reset
# =============================================================================


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset with jobs streaming discards them; an access in the first cycle and a job follow."""
    block = Block(dut, P, read_latency=50, write_latency=50)
    await block.start(800_000)
    await block.configure()
    busy = mixed_jobs(5000, 6)
    await block.submit(busy)
    for _ in range(3000):
        await cocotb.triggers.RisingEdge(dut.clk)
    assert block.monitor.beats > 0, "no input was taken before the reset"
    value = await block.reset(first_read=ID)
    writes_before = len(block.memory.writes)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"

    await block.configure()
    after = [tb_job(600, bg2=0, zc=32, mod=3, layers=2, rate=0.5, iter_max=4, ctx=(5 * n) % 64,
                    seed=90 + n, ndi=0, new_ctx=0) for n in range(3)]
    await block.run(after)
    for job in after:
        assert job.result.status & record.TB_CRC_OK and job.result.status & record.NEW_DATA

    # the discarded jobs write neither a record nor payload after the reset
    areas = [(job.desc.record_addr & ~0xFF, 256) for job in busy]
    areas += [(job.desc.out_addr, job.desc.tbs // 8) for job in busy]
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            assert not (address < start + size and start < address + 32 * length), \
                f"write to {address:#x} after the reset lands in a discarded job's output"
    await block.check_idle()
