# =============================================================================
# perf.py : build targets and input timing for make perf
# =============================================================================

import os
import re
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model.ratematch import cb_address

from .driver import CONFIG

CLOCK_MHZ = 320

# One 100 MHz carrier at 30 kHz spacing: 3,276 subcarriers at 28,000 symbols
# per second is one RE per 3.5 cycles at 320 MHz
CARRIER_RE_PACE = 3.5


# =============================================================================
# Targets of each build
# =============================================================================

@dataclass(frozen=True)
class Targets:
    """Figures a build is held to; None marks a figure that is only reported."""

    rate_090_gbps: float
    rate_090_three_layers_gbps: float
    rate_one_third_gbps: float
    latency_cycles: int
    carrier_stall_cycles: int | None
    carrier_latency_cycles: int | None


# Requirements and Block architecture, sections 12, 14 and 16. Three layers
# stay at the 2.0 Gb/s of section 14 with two cores, because 12 LLRs per beat
# cap them below 4.0 Gb/s, and that figure is reported beside the 4.0 target.
TARGETS = {
    1: Targets(rate_090_gbps=2.0, rate_090_three_layers_gbps=2.0, rate_one_third_gbps=0.4,
               latency_cycles=8000, carrier_stall_cycles=None, carrier_latency_cycles=None),
    2: Targets(rate_090_gbps=4.0, rate_090_three_layers_gbps=2.0, rate_one_third_gbps=1.2,
               latency_cycles=8000, carrier_stall_cycles=0, carrier_latency_cycles=8000),
}


def built_cores():
    """DEC_CORES that the test's build defines (2 unless ALM_DEC_CORES is given)."""
    found = re.search(r"\bALM_DEC_CORES=(\d+)", os.environ.get("ALM_DEFINES", ""))
    return int(found.group(1)) if found else 2


async def decoder_cores(block):
    """DEC_CORES from CONFIG bits 27:24, checked against the build's own define."""
    config = await block.regs.read_ok(CONFIG)
    cores = config >> 24 & 0xF
    assert cores == built_cores(), f"CONFIG.DEC_CORES {cores}, build defines {built_cores()}"
    assert cores in TARGETS, f"no targets for {cores} decoder cores"
    return cores


def gbps(bits, cycles):
    return bits / cycles * CLOCK_MHZ / 1000


# =============================================================================
# Input port timing
# =============================================================================


class InputTiming:
    """Input beats, their cycles and the input stall cycles, on the port monitor's count.

    A stall cycle has TVALID high and TREADY low. Stalls before the first beat
    taken are kept apart in lead, and every later one is kept with the count
    of beats taken before it.
    """

    def __init__(self, dut, monitor):
        self.dut = dut
        self.monitor = monitor
        self.first = None
        self.last = None
        self.beats = 0
        self.lead = 0
        self.stalls = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value) or not int(dut.s_axis_tvalid.value):
                continue
            if int(dut.s_axis_tready.value):
                self.last = self.monitor.cycle
                if self.first is None:
                    self.first = self.last
                self.beats += 1
            elif self.first is None:
                self.lead += 1
            else:
                self.stalls.append(self.beats)

    def stall_cycles(self):
        return self.lead + len(self.stalls)

    def busy(self):
        """Beats taken per cycle from the first beat to the last."""
        return self.beats / (self.last - self.first + 1)

    def stall_runs(self, limit=8):
        """The first runs of stall cycles, as "beat N: M cycles" text."""
        runs = []
        for beat in self.stalls:
            if runs and runs[-1][0] == beat:
                runs[-1][1] += 1
            else:
                runs.append([beat, 1])
        text = ", ".join(f"beat {beat}: {count}" for beat, count in runs[:limit])
        if len(runs) > limit:
            text += f", and {len(runs) - limit} more runs"
        return text or "none"


class WriteBackStarts:
    """Cycle of every HARQ write-back address taken, by address.

    A CB's write-back starts when its buffer enters DRAIN, so the first
    address of each CB marks when the CB left the rate recovery.
    """

    WRITE_BACK_ID = 2

    def __init__(self, dut, monitor):
        self.dut = dut
        self.monitor = monitor
        self.cycles = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) and int(dut.m_axi_awvalid.value) \
                    and int(dut.m_axi_awready.value) \
                    and int(dut.m_axi_awid.value) == self.WRITE_BACK_ID:
                self.cycles.setdefault(int(dut.m_axi_awaddr.value), self.monitor.cycle)

    def cb_starts(self, job):
        """Cycle of each CB's first write-back address, None where none was seen."""
        params = job.result.params
        return [self.cycles.get(cb_address(params, cb)) for cb in range(params.c)]


def record_cycles(block, jobs):
    """Cycle of each job's record write response, in job order."""
    responses = block.monitor.responses
    cycles = []
    for job in jobs:
        address = job.desc.record_addr & ~0xFF
        assert address in responses, f"no write response seen for the record of job {job.number}"
        cycles.append(responses[address])
    return cycles
