# =============================================================================
# test_top_uci_traffic.py : UCI jobs among plain jobs, interleaved classes, packets, reset
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from alm_model import record
from alm_model.scenario import tb_job
from tb import uci
from tb.driver import COMPLETED_COUNT, ID, ID_VALUE, Block

P = 64

# name, n_symb, DMRS, REs per symbol, data REs on DMRS, FH
ALLOCATIONS = [
    ("type A, DMRS 2 and 11", 14, (2, 11), 24, 0, 0),
    ("type B, DMRS 0 and 4 with data, FH", 8, (0, 4), 24, 12, 1),
    ("type A, DMRS 3 with data", 12, (3,), 36, 18, 0),
    ("one PRB, DMRS 2 and 9, FH", 14, (2, 9), 12, 0, 1),
]

UCI_SETS = [
    (uci.ACK_FULL, (0, 0, 0), dict(ack=0.3, csi1=0.3, csi2=0.3)),
    (uci.ACK_RESERVED, (1, 2, 0), dict(rvd=0.3, ack_of_rvd=0.5, csi1=0.2, csi2=0.5)),
    (uci.ACK_RESERVED, (2, 0, 1), dict(rvd=0.3, ack_of_rvd=0.0, csi2=0.4)),
    (uci.ACK_NONE, (0, 1, 0), dict(csi1=0.5)),
]


def uci_traffic_job(number, mod, layers, seed, rate=0.5, snr_db=None):
    name, n_symb, dmrs, res, dmrs_res, fh = ALLOCATIONS[number % len(ALLOCATIONS)]
    ack_mode, kinds, fractions = UCI_SETS[(number + number // 4) % len(UCI_SETS)]
    section = uci.sized(n_symb, dmrs, res, dmrs_res, fh, ack_mode, kinds, **fractions)
    bg2 = number % 2
    tbs = uci.tbs_for(section, layers, 2 * mod, rate, bg2)
    return uci.uci_job(tbs, section, bg2=bg2, mod=mod, layers=layers, rv=number % 4, seed=seed,
                       ctx=number % 64, iter_max=6, et_en=1, rnti=0x6000 + number,
                       n_id=(7 * number) % 1024, snr_db=snr_db, p=P)


def plain_job(number, mod, layers, seed):
    shapes = [(200, 1, 24, 0.3), (600, 0, 32, 0.5), (104, 0, 7, 0.4), (400, 1, 48, 0.4)]
    tbs, bg2, zc, rate = shapes[number % len(shapes)]
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=6, et_en=1,
                  ctx=number % 64, seed=seed, rnti=0x6100 + number)


async def run_all(block, jobs, capture, ahead=8):
    await uci.run(block, jobs, ahead)
    failures = uci.check_jobs(block, jobs)
    failures += uci.burst_errors(capture, block.jobs)
    assert not failures, "\n".join(failures)


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def alternating_back_to_back(dut):
    """Jobs with and without UCI alternate, eight in flight, packets back to back."""
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    jobs = []
    for n in range(12):
        mod, layers = 1 + (n * 3) % 4, 1 + (n // 2) % 4
        if n % 2:
            jobs.append(plain_job(n, mod, layers, 3000 + n))
        else:
            job = uci_traffic_job(n // 2, mod, layers, 3000 + n)
            job.extra["skew"] = 64 if n % 4 == 0 else 0
            jobs.append(job)
    await run_all(block, jobs, capture)
    await block.check_idle()


def interleaved_section(symbols):
    """Type B, DMRS on symbol 0 only, 120 REs per data symbol, HARQ-ACK of more than two bits.

    Q'_ACK = Q'_CSI1 = 40 and Q'_CSI2 = 120, so symbol 1 carries HARQ-ACK,
    CSI1 and CSI2 in turn, RE by RE.
    """
    return uci.Section(n_symb=symbols, ack_mode=uci.ACK_FULL, q_ack=40, q_csi1=40, q_csi2=120,
                       symbols=uci.symbol_table(symbols, {0}, 120, 0))


@cocotb.test()
async def interleaved_classes_under_backpressure(dut):
    """HARQ-ACK, CSI1 and CSI2 in turn on one symbol, two layers at 256-QAM, with random
    stalls on AW, W and B and slow write responses; three such jobs back to back."""
    block = Block(dut, P, write_latency=150)
    await block.start(2_000_000)
    capture = uci.UciCapture(dut).start()
    uci.write_backpressure(block.memory, 0.6, salt=41)
    await block.configure()
    jobs = []
    for n, symbols in enumerate((4, 4, 6)):
        section = interleaved_section(symbols)
        classes, _ = uci.classify(section)
        turn = list(classes[:120])
        assert turn == [uci.ACK, uci.CSI1, uci.CSI2] * 40, "symbol 1 is not ACK, CSI1, CSI2 in turn"
        tbs = uci.tbs_for(section, 2, 8, 0.45, 0)
        job = uci.uci_job(tbs, section, mod=4, layers=2, seed=4100 + n, ctx=10 + n, iter_max=6,
                          et_en=1, rnti=0x6200 + n, n_id=3 * n, p=P)
        job.extra["skew"] = 32 * (n + 1)
        jobs.append(job)
    await run_all(block, jobs, capture, ahead=3)
    waits = [burst.taken - burst.raised for burst in capture.bursts]
    data = [burst.first_w - burst.taken for burst in capture.bursts]
    dut._log.info("%d UCI bursts, longest AW wait %d cycles, first W beat at most %d cycles "
                  "after its AW", len(waits), max(waits), max(data))
    await block.check_idle()


@cocotb.test()
async def short_and_long_packets(dut):
    """Packets that end inside a UCI symbol, also inside an RE of four layers, and long ones."""
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    jobs = [uci_traffic_job(n, mod, layers, 5000 + n)
            for n, (mod, layers) in enumerate(((2, 2), (3, 4), (4, 1), (1, 3), (2, 2)))]
    plain = plain_job(9, 2, 2, 5100)

    # the first cut falls in the middle of the symbol that follows the first DMRS
    first = jobs[0]
    section = first.extra["section"]
    hop = uci.hops_of(section)[0]
    ahead = sum(res for res, _ in section.symbols[:hop.l_ack])
    uci.resize(first, ahead + section.symbols[hop.l_ack][0] // 2)
    # four layers, ending on the first beat of an RE
    uci.resize(jobs[1], len(jobs[1].beats) * 2 // 3 // 2 * 2 + 1)
    uci.resize(jobs[2], len(jobs[2].beats) + 37, seed=3)
    # three layers, one beat past the last RE
    uci.resize(jobs[3], len(jobs[3].beats) + 1, seed=4)
    await run_all(block, jobs + [plain], capture, ahead=6)
    flags = [job.result.status for job in jobs]
    assert flags[0] & record.INPUT_SHORT and flags[1] & record.INPUT_SHORT
    assert flags[2] & record.INPUT_LONG and flags[3] & record.INPUT_LONG
    assert flags[4] & record.TB_CRC_OK and plain.result.status & record.TB_CRC_OK
    await block.check_idle()


@cocotb.test()
async def reset_in_mid_uci_traffic(dut):
    """A reset while UCI bursts are written; an access in the first cycle and UCI jobs follow."""
    block = Block(dut, P, read_latency=50, write_latency=50)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    busy = [uci_traffic_job(n, 1 + n % 4, 1 + n % 3, 6000 + n) for n in range(6)]
    for job in busy:
        uci.place(block, job)
    await block.post()
    for job in busy:
        await block.send(job)
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        if len(capture.bursts) >= 3:
            break
    assert len(capture.bursts) >= 3, "no UCI burst before the reset"
    value = await block.reset(first_read=ID)
    writes_before = len(block.memory.writes)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"
    capture.bursts.clear()

    await block.configure()
    after = [uci_traffic_job(10 + n, 2 + n % 3, 2, 6100 + n) for n in range(3)]
    await run_all(block, after, capture)

    # the discarded jobs write nothing after the reset
    areas = []
    for job in busy:
        areas.append((job.desc.record_addr & ~0xFF, 256))
        areas.append((job.desc.out_addr, job.desc.tbs // 8))
        start, end = uci.region_span(job.extra["section"], job.desc.layers, job.desc.qm)
        areas.append((start, end - start))
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            assert not (address < start + size and start < address + 32 * length), \
                f"write to {address:#x} after the reset lands in a discarded job's output"
    await block.check_idle()
