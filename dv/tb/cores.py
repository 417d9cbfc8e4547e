# =============================================================================
# cores.py : decoder-core count and per-core readout monitor
# =============================================================================

import os
import re

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

# Build default of DEC_CORES (Block architecture, section 16)
DEFAULT_CORES = 2
CONFIG_CORES_SHIFT = 24
CONFIG_CORES_MASK = 0xF

# Field widths of the package's job tag, CB index and iteration count
SEQ_W = 4
CB_W = 8
ITER_W = 5

# Per-core interface arrays of the top
READOUTS = "readout"
TOKENS = "core_token"

# Simulator whose top-level builds show only the top's ports
PRIVATE_SIMULATOR = "verilator"


def build_cores(defines=None):
    """DEC_CORES of the build under test, from the ALM_DEC_CORES define."""
    defines = os.environ.get("ALM_DEFINES", "") if defines is None else defines
    found = re.search(r"\bALM_DEC_CORES=(\d+)", defines)
    return int(found.group(1)) if found else DEFAULT_CORES


def config_cores(config):
    return config >> CONFIG_CORES_SHIFT & CONFIG_CORES_MASK


def check_config_cores(config):
    """CONFIG.DEC_CORES against the build's core count."""
    cores = build_cores()
    seen = config_cores(config)
    assert seen == cores, f"CONFIG.DEC_CORES {seen}, the build has {cores} cores (CONFIG {config:#x})"


def _token_fields(value):
    """(job, cb, skip) of a packed CB token."""
    return (value >> (4 + CB_W) & (1 << SEQ_W) - 1, value >> 4 & (1 << CB_W) - 1, value >> 1 & 1)


def _done_fields(value):
    """(job, cb, skip, commit) of a packed decoder done."""
    return (value >> (ITER_W + 3 + CB_W) & (1 << SEQ_W) - 1,
            value >> (ITER_W + 3) & (1 << CB_W) - 1,
            value >> (ITER_W + 2) & 1,
            value >> (ITER_W + 1) & 1)


def _status_key(value):
    """(job, cb) of a packed CB status."""
    return (value >> (CB_W + ITER_W + 4) & (1 << SEQ_W) - 1,
            value >> (ITER_W + 4) & (1 << CB_W) - 1)


def _array(dut, name, member):
    """The elements of an interface array of the top, each holding member."""
    try:
        handle = getattr(dut, name)
        cores = [handle[index] for index in range(len(handle))]
    except (AttributeError, TypeError, IndexError):
        return []
    try:
        for core in cores:
            getattr(core, member)
    except AttributeError:
        return []
    return cores


def find_tokens(dut):
    """The per-core token streams."""
    return _array(dut, TOKENS, "valid")


def find_readouts(dut):
    """The per-core readout interfaces."""
    return _array(dut, READOUTS, "done_valid")


class CoreMonitor:
    """Readout columns, waits and dones of every decoder core, seen at its interface.

    A final done (commit or skip) ends a token on its core, and the CB status
    stream after the unpacker gives the token order, so the order in which
    tokens ended on the cores can be compared with token order afterwards.
    """

    def __init__(self, dut, log=None):
        self.dut = dut
        self.log = log
        self.readouts = find_readouts(dut)
        self.tokens = find_tokens(dut) if len(self.readouts) > 1 else []
        self.cores = len(self.readouts)
        self._check_layouts()
        self.cycle = 0
        self.dispatched = []
        self.columns = [0] * self.cores
        self.waits = [0] * self.cores
        self.same_cycle = 0
        self.dones = []
        self.statuses = []
        self.task = None

    def _check_layouts(self):
        """The packed fields are decoded by the package's widths, so a changed layout fails."""
        widths = [(f"core {core} done", len(readout.done), SEQ_W + CB_W + ITER_W + 3)
                  for core, readout in enumerate(self.readouts)]
        widths += [(f"core {core} token", len(token.data), SEQ_W + CB_W + 4)
                   for core, token in enumerate(self.tokens)]
        if self.readouts:
            widths.append(("CB status", len(self.dut.cb_status.data), SEQ_W + CB_W + ITER_W + 4))
        wrong = [f"{name} is {seen} bits, {want} expected" for name, seen, want in widths
                 if seen != want]
        assert not wrong, "decoder-core monitor: " + "; ".join(wrong)

    def scenarios(self):
        """True on a build of more than one core, where the scenario checks apply.

        Such a top must show every core's readout and token stream, because
        otherwise the checks cannot run. The Verilator builds of the top make
        only its own ports public, so there the checks are left to the runs of
        make test, and the data are still judged in full.
        """
        cores = build_cores()
        if cores < 2:
            return False
        if cocotb.SIM_NAME.lower().startswith(PRIVATE_SIMULATOR):
            cocotb.log.info("scenario checks not run: %s keeps the top's internal signals "
                            "private", cocotb.SIM_NAME)
            return False
        assert self.cores == cores and len(self.tokens) == cores, \
            (f"the build has {cores} decoder cores, but the top shows {self.cores} readouts and "
             f"{len(self.tokens)} token streams")
        return True

    def start(self):
        if self.readouts:
            self.task = cocotb.start_soon(self._run())
        return self

    def restart(self):
        self.columns = [0] * self.cores
        self.waits = [0] * self.cores
        self.same_cycle = 0
        self.dones.clear()
        self.statuses.clear()
        self.dispatched.clear()

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle = self.log.cycle if self.log is not None else self.cycle + 1
            if not int(dut.rst_n.value):
                continue
            moving = 0
            for core, token in enumerate(self.tokens):
                if int(token.valid.value) and int(token.ready.value):
                    self.dispatched.append((self.cycle, core) + _token_fields(int(token.data.value)))
            for core, readout in enumerate(self.readouts):
                if int(readout.col_valid.value):
                    if int(readout.col_ready.value):
                        self.columns[core] += 1
                        moving += 1
                    else:
                        self.waits[core] += 1
                if int(readout.done_valid.value) and int(readout.done_ready.value):
                    job, cb, skip, commit = _done_fields(int(readout.done.value))
                    if skip or commit:
                        self.dones.append((self.cycle, core, job, cb, skip))
            if moving > 1:
                self.same_cycle += 1
            if int(dut.cb_status.valid.value) and int(dut.cb_status.ready.value):
                self.statuses.append((self.cycle, _status_key(int(dut.cb_status.data.value))))

    def matched(self):
        """Final dones in token order, as (done cycle, core, job, cb, skip)."""
        pending = list(self.dones)
        out = []
        for _, key in self.statuses:
            for n, done in enumerate(pending):
                if done[2:4] == key:
                    out.append(pending.pop(n))
                    break
        return out

    def out_of_order(self):
        """Tokens whose core ended them before an older token ended on another core."""
        ordered = self.matched()
        found = []
        latest = None
        for done in ordered:
            if latest is not None and done[0] < latest[0] and done[1] != latest[1]:
                found.append((latest, done))
            if latest is None or done[0] > latest[0]:
                latest = done
        return found

    def skipped_beside_older(self, same_job=True):
        """Skipped tokens ended on one core while an older token was still held by another
        core, of the same job unless same_job is False."""
        ordered = self.matched()
        found = []
        for n, done in enumerate(ordered):
            if not done[4]:
                continue
            for older in ordered[:n]:
                if older[1] != done[1] and (older[2] == done[2] or not same_job) \
                        and older[0] > done[0]:
                    found.append((older, done))
                    break
        return found

    def held_at(self, cycle):
        """Cores holding a token at a cycle: dispatched by then and not yet ended.

        Needs the per-core token streams; returns None without them.
        """
        if not self.tokens:
            return None
        held = set()
        ended = list(self.dones)
        for start, core, job, cb, _ in self.dispatched:
            if start > cycle:
                continue
            end = next((n for n, done in enumerate(ended)
                        if done[1] == core and done[2:4] == (job, cb) and done[0] >= start), None)
            if end is None or ended[end][0] > cycle:
                held.add(core)
            if end is not None:
                ended.pop(end)
        return held

    async def both_busy(self, limit=20_000):
        """Wait until two cores hold tokens; False without the token streams or at the limit."""
        if len(self.tokens) < 2:
            return False
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if len(self.held_at(self.cycle)) > 1:
                return True
        return False

    def summary(self):
        return (f"{self.cores} core readouts seen, columns {self.columns}, readout waits "
                f"{self.waits}, cycles with columns on two cores {self.same_cycle}, "
                f"{len(self.dones)} final dones, {len(self.out_of_order())} out of token order")


__all__ = ["CoreMonitor", "build_cores", "check_config_cores", "config_cores"]
