# =============================================================================
# perf.py : targets, job shapes and port counts for make perf
# =============================================================================

import os
import re
from collections import deque
from dataclasses import dataclass, field, fields

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from alm_model.crc import tb_crc_length
from alm_model.params import Descriptor
from alm_model.ratematch import cb_address
from alm_model.scenario import tb_job
from alm_model.tp import plan as tp_plan
from alm_model.vectors import segmentable_tbs, transmit

from .driver import CONFIG, Block

CLOCK_MHZ = 320
P = 384
MEMORY_LATENCY = 200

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

    def restart(self):
        """Count again from the next beat, for a later group of jobs."""
        self.first = None
        self.last = None
        self.beats = 0
        self.lead = 0
        self.stalls = []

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


# =============================================================================
# Job shapes of the rate and latency runs
# =============================================================================

# TBS of eight CBs of 8,424 data bits each, on base graph 1 at Zc = 384
RATE_TBS = segmentable_tbs(8 * 8424 - 24)
RATE_TB_COUNT = int(os.environ.get("ALM_PERF_TBS", "4"))

# 256-QAM on two layers: E = 9,392 (rate 0.90) and 25,344 (rate 1/3) per CB
RATE_N_RE = {"high": 9392 * 8 // 16, "low": 25344 * 8 // 16}

# The SNRs lie across the decoding threshold. A CB that does not converge
# leaves a payload that depends on every row of all eight iterations, which a
# noiseless TB would not show.
RATE_SNR_DB = {"high": (24.2, 24.6, 25.0, 25.4), "low": (10.8, 11.1, 11.4, 11.7)}

# TBS of four CBs of 8,424 data bits each, on base graph 1 at Zc = 384
LATENCY_TBS = segmentable_tbs(4 * 8424 - 24)
LATENCY_CBS = 4
LATENCY_ITERATIONS = 8

# 16-QAM on two layers: E = 25,344 per CB, rate 1/3
LATENCY_N_RE = LATENCY_CBS * 25344 // (4 * 2)

# Near the decoding threshold, so the payload depends on all eight iterations
LATENCY_SNR_DB = 4.0


def throughput_jobs(rate, count=None):
    """First transmissions of the rate runs, TB n on context n."""
    snrs = RATE_SNR_DB[rate]
    return [tb_job(RATE_TBS, bg2=0, zc=384, mod=4, layers=2, n_re=RATE_N_RE[rate], iter_max=8,
                   et_en=0, snr_db=snrs[number % len(snrs)], ctx=number, seed=7000 + number,
                   rnti=0x3000 + number, n_id=number * 11)
            for number in range(RATE_TB_COUNT if count is None else count)]


def latency_job(seed):
    return tb_job(LATENCY_TBS, bg2=0, zc=384, mod=2, layers=2, n_re=LATENCY_N_RE,
                  iter_max=LATENCY_ITERATIONS, et_en=0, snr_db=LATENCY_SNR_DB, ctx=1, seed=seed,
                  rnti=0x3100, n_id=29)


# =============================================================================
# Compressed soft-buffer storage
# =============================================================================

# Descriptor SB_FMT by stored bits per LLR, and the SB_SHIFT that the rate
# runs use. The shift sets no timing, only the stored codes.
SB_FMT = {8: 0, 6: 1, 4: 2}
SB_SHIFT = {8: 0, 6: 2, 4: 3}

# Rate 0.90 retransmissions in 6 and 4 bits against 8 bits (Block
# architecture, section 17)
RETX_MATCH = 0.02

BEAT_BYTES = 32
BURST_BEATS = 16
PREFETCH_ID = 1
WRITEBACK_ID = 2


def store_as(job, bits):
    """Set the job's soft-buffer format; 8 bits leaves both fields zero."""
    if bits != 8:
        names = {f.name for f in fields(Descriptor)}
        assert {"sb_fmt", "sb_shift"} <= names, "the model's descriptor has no SB_FMT or SB_SHIFT"
    job.desc.sb_fmt = SB_FMT[bits]
    job.desc.sb_shift = SB_SHIFT[bits]
    job.name += f" SB{bits}"
    job.extra["sb_bits"] = bits
    return job


def retransmission(job, rv, seed, snr_db):
    """The job's TB again with RV rv on the same context and NDI, noise from seed."""
    desc = job.desc
    tx = transmit(job.tb, desc.n_re, mod=desc.mod, layers=desc.layers, rv=rv, rnti=desc.rnti,
                  n_id=desc.n_id, snr_db=snr_db, seed=seed, iter_max=desc.iter_max,
                  et_en=desc.et_en, new_ctx=0, ndi=desc.ndi, ctx=desc.ctx)
    again = type(job)(tx.desc, tx.beats, f"{job.name.split(' RV')[0]} RV{rv}", tb=job.tb)
    return store_as(again, job.extra.get("sb_bits", 8))


def stored_lines(params, hw):
    """Lines of columns 2 to hw: (hw - 1) G."""
    return (hw - 1) * -(-params.zc // 32)


def stored_beats(bits, lines):
    return -(-4 * bits * lines // BEAT_BYTES)


def stored_stride(bits, params):
    """CB_STRIDE: the CB's lines at 4b bytes each, rounded up to 512 bytes."""
    columns = 50 if params.bg2 else 66
    return -(-columns * -(-params.zc // 32) * 4 * bits // 512) * 512


def last_strobe(bits, lines):
    """Strobe of a CB's last write-back beat."""
    tail = 4 * bits * lines % BEAT_BYTES
    return (1 << (tail or BEAT_BYTES)) - 1


@dataclass
class StorageBurst:
    address: int
    length: int
    beats: int = 0
    strobes: list = field(default_factory=list)


class StorageBeats:
    """Prefetch R beats (ID 1) and write-back W beats (after an AW of ID 2) on the AXI4 master.

    W carries no ID, so each W beat goes to the oldest AW whose data is not
    complete, whatever its ID. R beats of one ID come in AR order.
    """

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.read_waiting = deque()
        self.write_waiting = deque()
        cocotb.start_soon(self._run())

    def clear(self):
        self.reads = []
        self.writes = []

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.read_waiting.clear()
                self.write_waiting.clear()
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) \
                    and int(dut.m_axi_arid.value) == PREFETCH_ID:
                burst = StorageBurst(int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1)
                self.reads.append(burst)
                self.read_waiting.append(burst)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                burst = StorageBurst(int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
                if int(dut.m_axi_awid.value) == WRITEBACK_ID:
                    self.writes.append(burst)
                    self.write_waiting.append(burst)
                else:
                    self.write_waiting.append(None)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) \
                    and int(dut.m_axi_rid.value) == PREFETCH_ID:
                assert self.read_waiting, "prefetch R beat with no read address outstanding"
                burst = self.read_waiting[0]
                burst.beats += 1
                if int(dut.m_axi_rlast.value):
                    assert burst.beats == burst.length, \
                        f"RLAST on beat {burst.beats} of a {burst.length}-beat prefetch"
                    self.read_waiting.popleft()
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                assert self.write_waiting, "W beat before its write address"
                burst = self.write_waiting[0]
                last = int(dut.m_axi_wlast.value)
                if burst is not None:
                    burst.beats += 1
                    burst.strobes.append(int(dut.m_axi_wstrb.value))
                    if last:
                        assert burst.beats == burst.length, \
                            f"WLAST on beat {burst.beats} of a {burst.length}-beat write-back"
                if last:
                    self.write_waiting.popleft()

    @staticmethod
    def _within(bursts, start, end):
        return [burst for burst in bursts if start <= burst.address < end]

    def cb_bursts(self, job, cb):
        """(prefetch, write-back) bursts that start inside the job's CB cb."""
        bits = job.extra.get("sb_bits", 8)
        start = job.desc.softbuf_addr + cb * stored_stride(bits, job.result.params)
        end = start + stored_stride(bits, job.result.params)
        return self._within(self.reads, start, end), self._within(self.writes, start, end)


def burst_errors(bursts, beats, start, kind):
    """Bursts of 16 beats from the CB base and a shorter last one."""
    errors = []
    address = start
    for number, burst in enumerate(bursts):
        length = min(BURST_BEATS, beats - (address - start) // BEAT_BYTES)
        if (burst.address, burst.length) != (address, length):
            errors.append(f"{kind} burst {number} at {burst.address:#x} x{burst.length}, "
                          f"expected {address:#x} x{length}")
            break
        if burst.beats != burst.length:
            errors.append(f"{kind} burst {number} at {burst.address:#x}: {burst.beats} of "
                          f"{burst.length} beats")
            break
        address += burst.length * BEAT_BYTES
    return errors


def storage_beat_counts(monitor, jobs):
    """R and W beats per CB of each job against ceil(4b K / 32), and the burst shapes.

    Returns ({"R" or "W": (beats seen per CB, beats expected per CB)}, errors),
    each a sorted list of the distinct counts. A CB's write-back strobes must
    be full on every beat but a partial last one.
    """
    seen_counts = {"R": set(), "W": set()}
    wanted_counts = {"R": set(), "W": set()}
    errors = []
    for job in jobs:
        params = job.result.params
        bits = job.extra.get("sb_bits", 8)
        stride = stored_stride(bits, params)
        directions = [("W", "write-back", params.hw_new)]
        if not job.result.as_new:
            directions.append(("R", "prefetch", params.hw_old))
        for cb in range(params.c):
            reads, writes = monitor.cb_bursts(job, cb)
            start = job.desc.softbuf_addr + cb * stride
            label = f"job {job.number} ({job.name}) CB {cb}"
            if job.result.as_new and reads:
                errors.append(f"{label}: {len(reads)} prefetch bursts for new data")
            for kind, text, hw in directions:
                bursts = writes if kind == "W" else reads
                lines = stored_lines(params, hw)
                beats = stored_beats(bits, lines)
                seen = sum(burst.beats for burst in bursts)
                seen_counts[kind].add(seen)
                wanted_counts[kind].add(beats)
                if seen != beats:
                    errors.append(f"{label}: {seen} {text} beats, expected {beats} for {lines} lines")
                errors += [f"{label}: {error}" for error in burst_errors(bursts, beats, start, text)]
                if kind == "R" or seen != beats:
                    continue
                strobes = [strobe for burst in bursts for strobe in burst.strobes]
                want = [(1 << BEAT_BYTES) - 1] * (beats - 1) + [last_strobe(bits, lines)]
                if strobes != want:
                    first = next(n for n, (a, b) in enumerate(zip(strobes, want)) if a != b)
                    errors.append(f"{label}: write-back beat {first} strobe {strobes[first]:#x}, "
                                  f"expected {want[first]:#x}")
    counts = {kind: (sorted(seen_counts[kind]), sorted(wanted_counts[kind]))
              for kind in seen_counts if seen_counts[kind] or wanted_counts[kind]}
    return counts, errors


def log_figure(log, name, value, unit, target, **details):
    """One figure as a parseable line: FIGURE name=... value=... unit=... target=... key=value ..."""
    words = [f"name={name}", f"value={value}", f"unit={unit}", f"target={target}"]
    words += [f"{key}={item}" for key, item in details.items()]
    log.info("FIGURE %s", " ".join(words))


# =============================================================================
# Rate and latency runs
# =============================================================================

RATE_NAMES = {"high": "0.90", "low": "1/3"}


async def perf_block(dut, watchdog_cycles):
    """The block at P = 384 with a 200-cycle memory, configured; returns (block, cores)."""
    block = Block(dut, P, read_latency=MEMORY_LATENCY, write_latency=MEMORY_LATENCY)
    await block.start(watchdog_cycles)
    await block.configure()
    cores = await decoder_cores(block)
    return block, cores


async def run_rate_jobs(dut, block, timing, jobs, label, check=True):
    """Jobs back to back at full input rate; cycles from their first beat to their last record.

    With check cleared the jobs are not compared with the model here, so that
    the caller can keep the figure of a run whose results differ.
    """
    block.monitor.restart()
    timing.restart()
    await block.run(jobs, ahead=len(jobs), check=check)
    await block.check_idle()
    passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model (%s): %d of %d CBs pass their CRC", label, sum(passes), len(passes))

    monitor = block.monitor
    assert monitor.first_beat is not None, f"no input beat seen ({label})"
    records = record_cycles(block, jobs)
    cycles = records[-1] - monitor.first_beat
    dut._log.info("input (%s): %d beats from cycle %d to %d, %.3f beats per cycle, %d stall "
                  "cycles after the first beat; records at %s cycles from the first beat", label,
                  timing.beats, timing.first, timing.last, timing.busy(), len(timing.stalls),
                  [cycle - monitor.first_beat for cycle in records])
    return cycles


async def measure_latency(dut, label, pace, seed, measured, bits=8):
    """Last input beat to record response of the latency TB, kept in measured[label].

    The figure and DEC_CORES (measured["cores"]) are kept before the results
    are compared with the model, so a run whose results differ still gives
    its figure.
    """
    block, cores = await perf_block(dut, 1_000_000)
    measured["cores"] = cores
    block.stream.pace(pace)
    timing = InputTiming(dut, block.monitor)

    job = store_as(latency_job(seed), bits) if bits != 8 else latency_job(seed)
    assert job.tb.c == LATENCY_CBS
    await block.run([job], ahead=1, check=False)
    await block.check_idle()

    input_cycles = timing.last - timing.first
    cycles = record_cycles(block, [job])[0] - timing.last
    measured[label] = cycles
    dut._log.info("latency (%s, DEC_CORES = %d): input over %d cycles, %d stall cycles before "
                  "the first beat and %d after it, last input beat to record response %d cycles, "
                  "target %d cycles at carrier pace", label, cores, input_cycles, timing.lead,
                  len(timing.stalls), cycles, TARGETS[cores].latency_cycles)

    # eight iterations in the model, and the records' counts match it bit-exact
    result = job.result
    assert result.params.e0 == result.params.e1 == 25344, \
        f"E {result.params.e0} and {result.params.e1}, expected 25,344"
    assert result.iterations == [LATENCY_ITERATIONS] * LATENCY_CBS, \
        f"model iterations {result.iterations}"
    passes = sum(cb.crc_ok for cb in result.cbs)
    dut._log.info("model: %d of %d CBs pass their CRC", passes, LATENCY_CBS)
    assert timing.beats == LATENCY_N_RE, f"{timing.beats} input beats, expected {LATENCY_N_RE}"
    block.check_all([job])
    return cycles


@dataclass
class StorageRun:
    """Figures of one format's rate run: first transmissions, then RV 2."""
    cores: int
    first_cycles: int = None
    first_gbps: float = None
    retx_cycles: int = None
    retx_gbps: float = None
    beats: dict = field(default_factory=dict)       # (phase, R or W) -> (seen, expected)
    errors: list = field(default_factory=list)      # results that differ from the model
    beat_errors: list = field(default_factory=list)


def rate_target(cores, rate):
    targets = TARGETS[cores]
    return targets.rate_090_gbps if rate == "high" else targets.rate_one_third_gbps


def check_jobs(block, jobs):
    try:
        block.check_all(jobs)
    except AssertionError as error:
        return str(error).splitlines()
    return []


def keep_beats(dut, run, storage, jobs, rate, phase, bits):
    counts, errors = storage_beat_counts(storage, jobs)
    run.beat_errors += errors
    for kind, (seen, expected) in counts.items():
        run.beats[(phase, kind)] = (seen, expected)
        log_figure(dut._log, f"beats_per_cb_rate_{rate}_{phase}_{kind}_sb{bits}",
                   ",".join(map(str, seen)), "beats", ",".join(map(str, expected)))
    storage.clear()


async def storage_rate_run(dut, rate, bits, retransmit, figures):
    """Four TBs of eight CBs in one soft-buffer format, then RV 2 of each on its context.

    The run is kept in figures[bits] as soon as each group of jobs has
    retired, and only then are the group's results compared with the model,
    so a run whose results differ still gives its figures. The caller fails
    the test if run.errors holds any difference.
    """
    block, cores = await perf_block(dut, 3_000_000)
    run = figures[bits] = StorageRun(cores)
    timing = InputTiming(dut, block.monitor)
    storage = StorageBeats(dut)
    name = RATE_NAMES[rate]
    target = rate_target(cores, rate)

    # first transmissions
    jobs = [store_as(job, bits) for job in throughput_jobs(rate)]
    for job in jobs:
        assert job.tb.c == 8
    label = f"rate {name}, {bits} bits, first transmissions"
    run.first_cycles = await run_rate_jobs(dut, block, timing, jobs, label, check=False)
    run.first_gbps = gbps(RATE_TBS * len(jobs), run.first_cycles)
    log_figure(dut._log, f"rate_{rate}_first_sb{bits}", f"{run.first_gbps:.3f}", "Gb/s",
               f">={target}", cycles=run.first_cycles, cores=cores, tbs=len(jobs))
    run.errors += check_jobs(block, jobs)
    keep_beats(dut, run, storage, jobs, rate, "first", bits)
    if not retransmit:
        return run

    # RV 2 on the same contexts
    snrs = RATE_SNR_DB[rate]
    again = [retransmission(job, 2, 7100 + number, snrs[number % len(snrs)])
             for number, job in enumerate(jobs)]
    label = f"rate {name}, {bits} bits, RV 2 retransmissions"
    run.retx_cycles = await run_rate_jobs(dut, block, timing, again, label, check=False)
    run.retx_gbps = gbps(RATE_TBS * len(again), run.retx_cycles)
    params = again[0].result.params
    log_figure(dut._log, f"rate_{rate}_retx_sb{bits}", f"{run.retx_gbps:.3f}", "Gb/s",
               f">={target}" if rate == "low" else "reported", cycles=run.retx_cycles,
               cores=cores, tbs=len(again), hw_old=params.hw_old, hw_new=params.hw_new,
               rows=params.rows)
    for job in again:
        if job.result.as_new:
            run.errors.append(f"job {job.number} ({job.name}): the model takes it as new data")
    run.errors += check_jobs(block, again)
    keep_beats(dut, run, storage, again, rate, "retx", bits)
    return run


# =============================================================================
# Judging the storage runs
# =============================================================================

# AXI beats per CB of 792 lines, the rate-1/3 CB (Block architecture, section 17)
RATE_ONE_THIRD_BEATS = {8: 792, 6: 594, 4: 396}


def storage_run(figures, bits, phase):
    assert bits in figures, f"no {bits}-bit run"
    run = figures[bits]
    gbps_seen = run.first_gbps if phase == "first" else run.retx_gbps
    assert gbps_seen is not None, f"no {bits}-bit {phase} figure"
    return run, gbps_seen


def judge_storage_rate(figures, bits, rate, phase):
    """A figure of the run against the build's rate target."""
    run, seen = storage_run(figures, bits, phase)
    wanted = rate_target(run.cores, rate)
    what = "first transmissions" if phase == "first" else "RV 2"
    assert seen >= wanted, f"{what} at rate {RATE_NAMES[rate]} in {bits} bits: {seen:.3f} Gb/s " \
        f"with DEC_CORES = {run.cores}, target {wanted} Gb/s"


def judge_storage_match(figures, bits):
    """RV 2 in a compressed format within 2 % of RV 2 in 8 bits."""
    _, reference = storage_run(figures, 8, "retx")
    _, seen = storage_run(figures, bits, "retx")
    assert abs(seen - reference) <= RETX_MATCH * reference, \
        f"RV 2 at {seen:.3f} Gb/s in {bits} bits against {reference:.3f} Gb/s in 8 bits, " \
        f"{100 * (seen / reference - 1):+.2f} %, limit {100 * RETX_MATCH:.0f} %"


def judge_storage_beats(figures, bits, expected=None):
    """Beats, bursts and strobes of every CB; with expected, every count must also equal it."""
    run, _ = storage_run(figures, bits, "retx")
    errors = list(run.beat_errors)
    phases = [("first", "W"), ("retx", "R"), ("retx", "W")]
    for key in phases:
        if key not in run.beats:
            errors.append(f"no {key[1]} beats counted for {key[0]}")
        elif expected is not None:
            seen, formula = run.beats[key]
            if seen != [expected] or formula != [expected]:
                errors.append(f"{key[0]} {key[1]} beats per CB {seen}, formula {formula}, "
                              f"specification {expected}")
    assert not errors, "\n".join(errors[:20])


# =============================================================================
# Transform precoding
# =============================================================================

# 270 PRBs, the largest size: 3,240 REs per DFT-s-OFDM symbol
TP_LARGEST_MRB = 270

# Engine budget of Block architecture, section 18: at most 12 cycles of
# drain per stage and 4 cycles per symbol for the rotation, on top of one
# butterfly per cycle
STAGE_DRAIN_CYCLES = 12
ROTATION_CYCLES = 4

# Latency margin over a one-layer job without transform precoding, on top of
# T(M_sc) + M_sc (Block architecture, section 18)
TP_LATENCY_MARGIN = 100

# The packets wait for their jobs' set-up, so that the counts see only the
# data path. Set-up takes about 400 cycles.
SETTLE_CYCLES = 1000


def transform_cycles(m_sc):
    """T(M_sc): one butterfly per cycle over every stage, each stage's drain and the rotation."""
    radices = tp_plan(m_sc).radices
    return sum(m_sc // radix for radix in radices) + STAGE_DRAIN_CYCLES * len(radices) \
        + ROTATION_CYCLES


def tp_rate_tbs(m_rb, symbols, mod, rate):
    """The TBS that brings the given symbols of M_RB PRBs nearest the code rate."""
    qm = 1 if mod == 0 else 2 * mod
    return segmentable_tbs(int(rate * symbols * 12 * m_rb * qm) - 24)


def tp_perf_job(m_rb, symbols, mod, rate, snr_db, seed, ctx, zc=None):
    """A transform-precoded first transmission on whole symbols, eight fixed iterations."""
    tbs = tp_rate_tbs(m_rb, symbols, mod, rate)
    return tb_job(tbs, bg2=0, zc=zc, mod=mod, layers=1, n_re=symbols * 12 * m_rb, iter_max=8,
                  et_en=0, snr_db=snr_db, ctx=ctx, seed=seed, rnti=0x3700 + ctx, n_id=41 + ctx,
                  tp_mrb=m_rb)


def code_rate(job):
    """(TBS + TB CRC) over the codeword bits G."""
    desc = job.desc
    qm = 1 if desc.mod == 0 else 2 * desc.mod
    return (desc.tbs + tb_crc_length(desc.tbs)) / (desc.n_re * qm * desc.layers)


async def paced_jobs(dut, block, jobs, pace):
    """Set every job up first, then send their packets back to back at the given pace.

    Returns the input timing. The jobs are not compared with the model here.
    """
    block.stream.pace(pace)
    timing = InputTiming(dut, block.monitor)
    block.monitor.restart()
    await block.submit(jobs, send=False)
    await block.wait_fetched()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    for job in jobs:
        await block.send(job)
    await block.wait_completed(block.retired + len(jobs))
    for job in jobs:
        job.extra["retired"] = True
    await block.check_idle()
    return timing
