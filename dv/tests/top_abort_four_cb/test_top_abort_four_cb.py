# =============================================================================
# test_top_abort_four_cb.py : ABORT of jobs of four and five CBs
# =============================================================================

import cocotb

from tb.multi_cb import BG1_FOUR, BG2_FIVE, BG2_FOUR, Contexts, abort_trial, start
from tb.seeds import rng

# victims, abort of every slot, first victim a retransmission
TRIALS = [
    ((BG1_FOUR[0],), False, False),
    ((BG2_FOUR[0],), False, True),
    ((BG1_FOUR[1], BG2_FOUR[1]), True, False),
    ((BG2_FIVE,), False, False),
]


@cocotb.test()
async def abort_at_random_cycles(dut):
    """ABORT of one index or of every slot at a random cycle of a four- or five-CB job.

    Each record keeps the model's status for a leading run of decoded CBs,
    each CB is prefetched and written back in full or not at all, unwritten
    CBs keep their old bytes, every context's region matches the model, and
    the retransmission on each aborted context combines exactly when every
    CB was written back.
    """
    harness = await start(dut, 211)
    draw = rng(221)
    contexts = Contexts()
    reached = []
    for number, (victims, everything, retransmit) in enumerate(TRIALS):
        reached += await abort_trial(harness, contexts, draw, 21000 + 100 * number, victims,
                                     everything, retransmit)
    cocotb.log.info("aborted jobs (C, decoded, written back): %s", reached)
    assert any(c > 1 and 0 < decoded < c for c, decoded, _ in reached), \
        "no abort left a multi-CB job partly decoded"
    assert any(c > 1 and 0 < written < c for c, _, written in reached), \
        "no abort stopped a later CB's write-back"
