# =============================================================================
# test_top_reset_power_up.py : one-cycle reset from the power-up state
# =============================================================================

import cocotb

from alm_model import record
from alm_model.scenario import tb_job
from tb.driver import ID, ID_VALUE
from tb.resets import LowEdges, PowerUpBlock

P = 64

# tbs, bg2, zc, mod, layers, rate
SHAPES = [
    (1000, 0, 64, 2, 2, 0.5),
    (600,  1, 64, 1, 1, 0.4),
    (1200, 0, 64, 4, 2, 0.8),
    (560,  1, 64, 2, 3, 0.5),
]


def jobs(seed, first_ctx):
    out = []
    for number, (tbs, bg2, zc, mod, layers, rate) in enumerate(SHAPES):
        out.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=8,
                          et_en=1, ctx=first_ctx + number, seed=seed + number,
                          rnti=0x7100 + number))
    return out


@cocotb.test()
async def one_cycle_reset_at_power_up(dut):
    """rst_n low at the first rising edge only, an ID read offered in the first
    cycle after it, then jobs checked in full against the model."""
    block = PowerUpBlock(dut, P)
    edges = LowEdges(dut)
    cocotb.start_soon(edges.run())
    value = await block.power_up(1_000_000, first_read=ID)
    assert edges.count == 1, f"rst_n was low at {edges.count} rising edges at power-up"
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"

    await block.configure()
    batch = jobs(7100, 0)
    await block.run(batch, ahead=4)
    for job in batch:
        assert job.result.status & record.NEW_DATA, f"{job.name}: context valid after reset"
    await block.check_idle()
