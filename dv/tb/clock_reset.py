# =============================================================================
# clock_reset.py : clock start and synchronous reset
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_PERIOD_PS = 3125


def start_clock(clock, period_ps=CLOCK_PERIOD_PS, reset_n=None):
    """Start a free-running clock on the given signal (320 MHz by default).

    The first rising edge comes half a period in. Pass reset_n to have the
    reset asserted before it, so that no checker samples a random reset.
    """
    if reset_n is not None:
        reset_n.value = 0
    high = period_ps // 2
    clock.value = 0
    # The clock toggles in cocotb's C++ layer. A Python clock wakes the
    # scheduler twice a cycle, which took 5 to 12 % of a top-level run's CPU.
    clock_driver = Clock(clock, period_ps, unit="ps", period_high=high, impl="gpi")
    return cocotb.start_soon(clock_driver.start(start_high=False))


async def reset(clock, reset_n, cycles=4, models=()):
    """Hold the active-low synchronous reset for a number of cycles.

    Every model in models is reset together with the block, because a beat or
    response left over from before the reset would be taken as new. The reset
    is driven at falling edges so that it never changes in the time step of a
    rising edge, where a checker's disable condition would race with it. The
    helper returns just after the falling edge that releases the reset.
    """
    await FallingEdge(clock)
    reset_n.value = 0
    for model in models:
        model.assert_reset()
    for _ in range(cycles):
        await FallingEdge(clock)
    reset_n.value = 1
    for model in models:
        model.release_reset()


async def settle():
    """Wait for the end of the current time step before sampling outputs."""
    await ReadOnly()
