# =============================================================================
# watchdog.py : cycle-count watchdog that fails a hung test
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles


class WatchdogExpired(Exception):
    pass


class Watchdog:
    """Fails the running test when it passes a cycle budget.

    The budget is counted in clock cycles, never in wall-clock time, so the
    verdict does not depend on the machine's load.
    """

    def __init__(self, clock, cycles, name="watchdog"):
        self.clock = clock
        self.cycles = cycles
        self.name = name
        self.task = None

    async def _run(self):
        await ClockCycles(self.clock, self.cycles)
        raise WatchdogExpired(f"{self.name}: no completion within {self.cycles} cycles")

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
