# =============================================================================
# test_top_uci_throughput.py : payload rate with UCI present at Zc = 384
# =============================================================================

import os

import cocotb

from alm_model.vectors import encode_tb, segmentable_tbs
from tb import uci
from tb.driver import Block

P = 384
CLOCK_MHZ = 320
TARGET_GBPS = 2.0

# TBS of eight CBs of 8,424 data bits each, on base graph 1 at Zc = 384
TBS = segmentable_tbs(8 * 8424 - 24)
TB_COUNT = int(os.environ.get("ALM_PERF_TBS", "4"))

# 256-QAM on two layers, 12 data symbols of 435 REs. CSI1 and CSI2 take 261 REs
# (5 %) each, so N_RE_SCH = 4,698 and E = 9,392 and 9,408 per CB (rate 0.90),
# and two-bit HARQ-ACK punctures 50 of 100 reserved REs.
RES = 435
Q_CSI = 261
SNR_DB = (24.2, 24.6, 25.0, 25.4)

measured = {}


def throughput_section(fh):
    dmrs = {2, 9} if fh else {2, 11}
    return uci.Section(fh=fh, n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_TWO,
                       q_rvd=100, q_ack=50, q_csi1=Q_CSI, q_csi2=Q_CSI,
                       symbols=uci.symbol_table(14, dmrs, RES, 0))


async def measure(dut, fh):
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(3_000_000)
    await block.configure()
    section = throughput_section(fh)
    jobs = []
    for number in range(TB_COUNT):
        tb = encode_tb(TBS, 0, 384, seed=7400 + number)
        jobs.append(uci.uci_job(TBS, section, tb=tb, mod=4, layers=2, iter_max=8, et_en=0,
                                snr_db=SNR_DB[number % len(SNR_DB)], ctx=number,
                                seed=7400 + number, rnti=0x3400 + number, n_id=number * 13, p=P))
    await uci.run(block, jobs, ahead=TB_COUNT)
    failures = uci.check_jobs(block, jobs)
    assert not failures, "\n".join(failures)
    await block.check_idle()
    params = jobs[0].result.params
    assert (params.c, params.e0, params.e1) == (8, 9392, 9408), \
        f"C {params.c}, E {params.e0} and {params.e1}"
    passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model: %d of %d CBs pass their CRC", sum(passes), len(passes))

    monitor = block.monitor
    last_record = jobs[-1].desc.record_addr & ~0xFF
    assert monitor.first_beat is not None and last_record in monitor.responses
    cycles = monitor.responses[last_record] - monitor.first_beat
    gbps = TBS * len(jobs) / cycles * CLOCK_MHZ / 1000
    case = "FH" if fh else "no FH"
    measured[case] = gbps
    dut._log.info("throughput with UCI (%s): %d TBs of %d bits in %d cycles, %.3f Gb/s at %d MHz, "
                  "beside the %.1f Gb/s target measured without UCI",
                  case, len(jobs), TBS, cycles, gbps, CLOCK_MHZ, TARGET_GBPS)


@cocotb.test()
async def rate_090_with_uci(dut):
    """Four TBs of eight CBs at rate 0.90 with HARQ-ACK on reserved REs, CSI1 and CSI2."""
    await measure(dut, fh=0)


@cocotb.test()
async def rate_090_with_uci_and_fh(dut):
    """The same with intra-slot frequency hopping."""
    await measure(dut, fh=1)
