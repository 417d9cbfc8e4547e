# =============================================================================
# watchdog.py : cycle-count watchdog that fails a hung test
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge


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


# =============================================================================
# Progress check
# =============================================================================


class ProgressStalled(Exception):
    pass


def handshakes(dut, *channels):
    """(valid, ready) handle pairs, by channel prefix.

    A prefix ending in an underscore names valid and ready after it (cb_ gives
    cb_valid and cb_ready); any other prefix is followed directly (m_axi_ar
    gives m_axi_arvalid and m_axi_arready).
    """
    return [(getattr(dut, f"{prefix}valid"), getattr(dut, f"{prefix}ready")) for prefix in channels]


class ProgressCheck:
    """Fails the running test when no channel moves for a number of cycles.

    A channel is a tuple of handles and moves in a cycle when every one of
    them is 1 at the rising edge, so a (valid, ready) pair counts accepted
    transfers and a single strobe counts its pulses. The budget is counted in
    clock cycles, and the longest quiet stretch is logged when the check ends.
    """

    def __init__(self, clock, channels, cycles, name="progress", log=None):
        self.clock = clock
        self.channels = [tuple(channel) if isinstance(channel, (tuple, list)) else (channel,)
                         for channel in channels]
        self.cycles = cycles
        self.name = name
        self.log = log
        self.longest = 0
        self.task = None

    @staticmethod
    def _high(handle):
        try:
            return int(handle.value) == 1
        except ValueError:
            return False

    def _moved(self):
        return any(all(self._high(handle) for handle in channel) for channel in self.channels)

    async def _run(self):
        idle = 0
        try:
            while True:
                # Values read at the edge are those it samples, before its updates
                await RisingEdge(self.clock)
                idle = 0 if self._moved() else idle + 1
                self.longest = max(self.longest, idle)
                if idle >= self.cycles:
                    raise ProgressStalled(f"{self.name}: no handshake on any channel for "
                                          f"{self.cycles} cycles")
        finally:
            if self.log is not None:
                self.log.info("%s: longest time without a handshake: %d cycles", self.name,
                              self.longest)

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
