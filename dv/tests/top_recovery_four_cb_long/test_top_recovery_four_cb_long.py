# =============================================================================
# test_top_recovery_four_cb_long.py : longer abort and error runs on four-CB jobs
# =============================================================================

import cocotb

from tb.multi_cb import (BG1_FOUR, BG2_FIVE, BG2_FOUR, RESUME, SKIP, Contexts, abort_trial,
                         descriptor_error, payload_errors, prefetch_errors, record_error, start,
                         write_back_errors)
from tb.seeds import rng, seed

MULTI = BG1_FOUR + BG2_FOUR + [BG2_FIVE]
TRIALS = 12


@cocotb.test()
async def abort_at_random_cycles_long(dut):
    """Twelve random abort trials: victims of both graphs, one index or every slot,
    first transmissions and retransmissions."""
    harness = await start(dut, 311 + seed(), watchdog=1_500_000)
    draw = rng(321)
    contexts = Contexts()
    reached = []
    for number in range(TRIALS):
        count = 2 if draw.random() < 0.3 else 1
        victims = tuple(draw.choice(MULTI) for _ in range(count))
        reached += await abort_trial(harness, contexts, draw, 31000 + 100 * number, victims,
                                     everything=count > 1 or draw.random() < 0.2,
                                     retransmit=draw.random() < 0.4)
    cocotb.log.info("aborted jobs (C, decoded, written back): %s", reached)


@cocotb.test()
async def harq_errors_every_cb_position_both_graphs(dut):
    """Prefetch and write-back errors in the first, a middle and the last CB on each graph."""
    harness = await start(dut, 331 + seed(), watchdog=1_500_000)
    contexts = Contexts()
    for graph, shapes in enumerate((BG1_FOUR, BG2_FOUR + [BG2_FIVE])):
        base = 33000 + 1000 * graph
        await prefetch_errors(harness, contexts, base, shapes[:3])
        await write_back_errors(harness, contexts, base + 100, shapes[-3:])


@cocotb.test()
async def output_errors_every_cb_position_both_graphs(dut):
    """Payload errors in the first, a middle and the last CB on each graph, record and
    descriptor errors on both graphs."""
    harness = await start(dut, 341 + seed(), watchdog=1_500_000)
    contexts = Contexts()
    for graph, shapes in enumerate((BG1_FOUR, BG2_FOUR + [BG2_FIVE])):
        base = 34000 + 1000 * graph
        await payload_errors(harness, contexts, base, shapes[:3])
        await record_error(harness, contexts, base + 101 + graph, shapes[-1])
        await descriptor_error(harness, contexts, base + 200, shapes[:2], RESUME)
        await descriptor_error(harness, contexts, base + 300, shapes[1:3], SKIP)
