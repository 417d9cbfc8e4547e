# =============================================================================
# test_top_dec2_order.py : decoder cores ending their CBs out of token order
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from tb.cores import CoreMonitor, build_cores
from tb.driver import Block

P = 64

# tbs, bg2, zc, mod, layers, snr_db
NOISY = [
    (1000, 0, 64, 2, 2, 4.5),
    (600,  1, 64, 2, 1, 4.0),
    (1200, 0, 64, 3, 2, 7.5),
]

# tbs, bg2, zc, mod, layers
FAST = [
    (1200, 0, 64, 4, 2),
    (560,  1, 64, 4, 2),
    (1000, 0, 56, 3, 2),
    (480,  1, 52, 4, 1),
]


def noisy_job(shape, ctx, seed, rate=1 / 3, iter_max=16):
    tbs, bg2, zc, mod, layers, snr = shape
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, snr_db=snr,
                  iter_max=iter_max, et_en=1, ctx=ctx, seed=seed, rnti=0x2100 + ctx,
                  n_id=(37 * ctx) % 1024, name=f"noisy A={tbs} BG{2 if bg2 else 1} {snr} dB")


def fast_job(shape, ctx, seed, rate=0.9, iter_max=8, et_en=1):
    tbs, bg2, zc, mod, layers = shape
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=iter_max,
                  et_en=et_en, ctx=ctx, seed=seed, rnti=0x2200 + ctx, n_id=(53 * ctx) % 1024,
                  name=f"A={tbs} BG{2 if bg2 else 1} rate {rate:.2f}")


async def start(dut, salt, stall=0.0):
    block = Block(dut, P, ring_size=16, read_latency=30, write_latency=30)
    await block.start(2_000_000)
    block.memory.backpressure(0.1, salt=salt)
    block.stream.stall(stall, salt=salt + 5)
    await block.configure()
    monitor = CoreMonitor(dut).start()
    dut._log.info("decoder cores: build %d, readouts seen %d", build_cores(), monitor.cores)
    return block, monitor


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def noisy_cb_then_noiseless_cbs(dut):
    """A noisy CB that stops early after many iterations, followed by noiseless CBs that
    stop after two, so the second core ends several tokens before the first core's."""
    block, monitor = await start(dut, 11)
    for round_, shape in enumerate(NOISY):
        seed = 100 * round_ + 1000
        jobs = [noisy_job(shape, 2 * round_, seed)]
        jobs += [fast_job(FAST[(round_ + n) % len(FAST)], 20 + 4 * round_ + n, seed + 10 + n)
                 for n in range(4)]
        await block.run(jobs, ahead=8)
        dut._log.info("round %d: model iterations %s", round_, [j.result.iterations for j in jobs])
        assert jobs[0].result.iterations[0] >= 5, "model: the noisy CB stopped too soon"
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        assert monitor.out_of_order(), "no token ended before an older token on the other core"
    await block.check_idle()


@cocotb.test()
async def both_entries_full_behind_long_cb(dut):
    """Design review finding 22: the last CB of a rate-1/3 TB with early termination is
    decoded on one core while rate-0.9 TBs behind it commit on the other, whose two queue
    entries fill, so its next readout waits until the long CB is unpacked."""
    block, monitor = await start(dut, 21)
    for round_, shape in enumerate(NOISY[:2]):
        monitor.restart()
        seed = 100 * round_ + 2000
        jobs = [noisy_job(shape, 2 * round_, seed, iter_max=20)]
        jobs += [fast_job(FAST[(round_ + n) % len(FAST)], 30 + 8 * round_ + n, seed + 10 + n)
                 for n in range(6)]
        await block.run(jobs, ahead=8)
        dut._log.info("round %d: model iterations %s; %s", round_,
                      [j.result.iterations for j in jobs], monitor.summary())
        if monitor.scenarios():
            long_done = monitor.matched()[0]
            early = [done for done in monitor.matched()[1:]
                     if done[0] < long_done[0] and done[1] != long_done[1]]
            other = 1 - long_done[1] if monitor.cores == 2 else None
            assert len(early) >= 2, \
                f"only {len(early)} tokens ended on the other core before the long CB"
            assert other is not None and monitor.waits[other], \
                "the other core's readout never waited on col_ready"
    await block.check_idle()


@cocotb.test()
async def both_cores_read_out_in_one_cycle(dut):
    """Pairs of noiseless CBs at fixed iteration counts, the first with more rows each time,
    until the two cores' readouts overlap; every job bit-exact to the model."""
    block, monitor = await start(dut, 31)
    jobs = []
    rates = [0.9 - 0.025 * n for n in range(24)]
    for number, rate in enumerate(rates):
        first = fast_job(FAST[0], number % 16, 3000 + number, rate=rate, iter_max=2, et_en=0)
        second = fast_job(FAST[number % 2 * 2], 16 + number % 16, 3100 + number, iter_max=1,
                          et_en=0)
        before = monitor.same_cycle
        await block.run([first, second], ahead=2)
        jobs += [first, second]
        dut._log.info("rate %.3f, %d rows: %d cycles with columns on two cores", rate,
                      first.result.params.rows, monitor.same_cycle - before)
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        assert monitor.same_cycle, "the two cores never read out in the same cycle"
    await block.check_idle()
