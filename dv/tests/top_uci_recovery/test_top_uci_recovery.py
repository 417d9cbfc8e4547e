# =============================================================================
# test_top_uci_recovery.py : abort in mid-UCI and UCI write errors at the top level
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp

from alm_model import record
from alm_model.scenario import tb_job
from tb import uci
from tb.driver import ABORT
from tb.recovery import Harness
from tb.seeds import rng

P = 64

# Cycles after the ABORT write response, and after an error response, in which
# AWVALID of a later UCI burst of the job may still rise (Interface
# specification, section 6.9)
ABORT_STOP_CYCLES = 4
ERROR_STOP_CYCLES = 2


def heavy_section(symbols=4, reserved=False):
    """HARQ-ACK, CSI1 and CSI2 in turn on symbol 1, 120 REs per data symbol."""
    if reserved:
        return uci.Section(n_symb=symbols, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_ONE,
                           q_rvd=60, q_ack=40, q_csi1=40, q_csi2=150,
                           symbols=uci.symbol_table(symbols, {0}, 120, 0))
    return uci.Section(n_symb=symbols, ack_mode=uci.ACK_FULL, q_ack=40, q_csi1=40, q_csi2=120,
                       symbols=uci.symbol_table(symbols, {0}, 120, 0))


def heavy_job(number, seed, reserved=False, layers=4, mod=4):
    section = heavy_section(reserved=reserved)
    tbs = uci.tbs_for(section, layers, 2 * mod, 0.3, 0)
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=seed, ctx=number, iter_max=6,
                       et_en=1, rnti=0x7000 + number, n_id=number, p=P, new_ctx=1, ndi=1,
                       name=f"heavy UCI job {number}{' reserved' if reserved else ''}")


def plain(number, seed):
    return tb_job(600, bg2=1, zc=64, mod=2, layers=2, rate=0.3, iter_max=4, et_en=1, ctx=number,
                  seed=seed, rnti=0x7100 + number, new_ctx=1, ndi=1, name=f"plain job {number}")


async def start(dut, salt):
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=60)
    await harness.start(3_000_000, salt=salt)
    capture = uci.UciCapture(dut).start()
    harness.memory.backpressure(0.2, salt=salt)
    harness.block.stream.stall(0.5, salt=salt + 3)
    return harness, capture


async def settle(harness, capture, jobs, failures, complete):
    failures += await uci.settle_errors(harness, capture, complete)
    assert not failures, "\n".join(failures)


# =============================================================================
# Abort
# =============================================================================


@cocotb.test()
async def abort_in_mid_uci(dut):
    """ABORT of a job while its UCI bursts are written: no burst later than the bound,
    the written bursts exact, the rest of its buffer untouched, other jobs exact."""
    harness, capture = await start(dut, 31)
    block = harness.block
    draw = rng(37)
    complete = []
    for trial in range(4):
        base = 10 * trial
        victim = heavy_job(base + 1, 900 + base, reserved=trial % 2 == 1)
        jobs = [plain(base, 800 + base), victim, heavy_job(base + 2, 950 + base, layers=2),
                plain(base + 3, 850 + base)]
        uci.place_all(harness, jobs)
        done = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        for _ in range(50_000):
            if capture.of_job(victim):
                break
            await harness.wait_cycles(1)
        else:
            raise AssertionError("the victim wrote no UCI burst")
        await harness.wait_cycles(draw.randrange(0, 12))
        await harness.abort(victim.index)
        mark = capture.last_write(ABORT)
        await block.wait_completed(done + len(jobs))

        failures, decoded = uci.abort_trial_errors(harness, capture, jobs, victim, complete,
                                                   f"trial {trial}")
        late, waited = uci.late_bursts(capture, victim, mark, ABORT_STOP_CYCLES)
        errors = [f"UCI burst at {burst.address:#x} raised {burst.raised - mark} cycles after "
                  f"the ABORT response" for burst in late]
        after = [burst for burst in capture.of_job(victim) if burst.raised > mark]
        written = sum(burst.length for burst in capture.of_job(victim))
        total = sum(-(-length // 32) for _, length in uci.job_regions(victim).values())
        if written >= total:
            errors.append(f"the abort came after the victim's last UCI burst ({written} beats)")
        failures += [f"trial {trial} victim {victim.number}: {e}" for e in errors]
        cocotb.log.info("trial %d: abort at cycle %d, victim wrote %d of %d UCI beats, %d bursts "
                        "raised after the mark (%d after another ID's address), %d of %d CBs "
                        "decoded", trial, mark, written, total, len(after), len(waited), decoded,
                        victim.result.params.c)
        await settle(harness, capture, jobs, failures, complete)


# =============================================================================
# Write errors
# =============================================================================


@cocotb.test()
async def write_error_in_each_uci_region(dut):
    """An error response in the HARQ-ACK, CSI1 and CSI2 region in turn: UCI_WR_ERR, no
    later burst of the job past the bound, the TB, payload and other jobs exact."""
    harness, capture = await start(dut, 41)
    block = harness.block
    complete = []
    for round_, cls in enumerate((uci.ACK, uci.CSI1, uci.CSI2)):
        base = 20 + 10 * round_
        failing = heavy_job(base + 1, 1200 + base, reserved=round_ == 1)
        jobs = [heavy_job(base, 1100 + base, layers=2), failing, plain(base + 2, 1300 + base)]
        uci.place_all(harness, jobs, {1: {"uci_error": (cls,)}})
        address, length = uci.job_regions(failing)[cls]
        middle = address + (length // 32) // 2 * 32
        response = AxiResp.SLVERR if round_ % 2 == 0 else AxiResp.DECERR
        harness.memory.fail_writes(middle, middle + 32, response, count=1)
        done = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(done + len(jobs))
        harness.memory.clear_errors()

        failures = []
        failed = [burst for burst in capture.of_job(failing) if burst.resp not in (None, 0)]
        if len(failed) != 1 or not failed[0].address <= middle < failed[0].address + 32 * failed[0].length:
            failures.append(f"round {round_}: failed UCI bursts {[hex(b.address) for b in failed]}, "
                            f"expected the one holding {middle:#x}")
        else:
            answered = failed[0].answered
            late, waited = uci.late_bursts(capture, failing, answered, ERROR_STOP_CYCLES)
            failures += [f"round {round_}: UCI burst at {burst.address:#x} raised "
                         f"{burst.raised - answered} cycles after the error response"
                         for burst in late]
            cocotb.log.info("round %d (%s): error answered at cycle %d, %d later bursts waited "
                            "behind other addresses", round_, uci.CLASS_NAMES[cls], answered,
                            len(waited))
        for job in jobs:
            job.extra["retired"] = True
            if job is failing:
                errors = harness.check_exact(job) + uci.partial_region_errors(block, job, capture)
            else:
                complete.append(job)
                errors = uci.exact_errors(harness, job)
            failures += [f"round {round_} job {job.number} ({job.name}): {e}" for e in errors]
        if not failing.result.status & record.TB_CRC_OK:
            failures.append(f"round {round_}: model TB CRC failed on the failing job")
        await settle(harness, capture, jobs, failures, complete)
