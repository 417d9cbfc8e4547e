# =============================================================================
# test_top_stop_slow_w.py : burst stop bounds while W is slow
# =============================================================================

from bisect import bisect_left
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

from alm_model.ratematch import cb_address, writeback_length
from alm_model.recovery import response_error
from alm_model.scenario import tb_job
from tb import uci
from tb.axi import random_pauses
from tb.driver import ABORT
from tb.recovery import Harness
from tb.seeds import rng

P = 64
WRITEBACK_ID = 2
UCI_ID = 4
BEAT = 32
BURST_BYTES = 16 * BEAT

# Cycles after an error response, and after the ABORT write response, in which
# AWVALID of a later burst may still rise (Interface specification, sections
# 6.5 and 6.9)
ERROR_STOP_CYCLES = 2
ABORT_STOP_CYCLES = 4

# Share of cycles with WREADY high, and of error responses among the UCI and
# write-back responses, that the stimulus must reach
READY_SHARE = (0.15, 0.40)
UCI_ERROR_SHARE = (0.20, 0.40)
WRITEBACK_ERROR_SHARE = (0.05, 0.15)

# The block holds at most this many bursts that wait for W
W_QUEUE = 4

BATCHES = 6
ABORT_TRIALS = 4
WRITE_LATENCY = 12

# The next write-back burst of a CB is raised about when the W data of the one
# before it ends, so short write latencies bring the error response close to
# that request
LATENCIES = (2, 4, 8, 12)


# =============================================================================
# Write channels at the port
# =============================================================================


@dataclass
class Burst:
    raised: int
    taken: int
    ident: int
    address: int
    beats: int
    answered: int = None
    resp: int = None
    waiting: int = 0                 # bursts still waiting for W when the response was taken


class WriteChannels:
    """AW, W and B of the memory port and the register write responses, cycle by cycle.

    A burst counts as issued in the cycle its AWVALID rises. Cycles count
    rising edges from start(), and every handshake is taken at the edge that
    follows its cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.counted = 0
        self.ready = 0
        self.aw_busy = []
        self.aw_taken = []
        self.b_busy = []
        self.bursts = []
        self.register_writes = []
        self._open = {}
        self._w_open = deque()
        self._rise = None
        self._lite = deque()

    def start(self):
        cocotb.start_soon(self._run())
        return self

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_n.value):
                self._open.clear()
                self._w_open.clear()
                self._lite.clear()
                self._rise = None
                continue
            cycle = self.cycle
            self.counted += 1
            self.ready += int(dut.m_axi_wready.value)

            # address
            if int(dut.m_axi_awvalid.value):
                self.aw_busy.append(cycle)
                if self._rise is None:
                    self._rise = cycle
                if int(dut.m_axi_awready.value):
                    burst = Burst(self._rise, cycle, int(dut.m_axi_awid.value),
                                  int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
                    self._rise = None
                    self.aw_taken.append(cycle)
                    self.bursts.append(burst)
                    self._open.setdefault(burst.ident, deque()).append(burst)
                    self._w_open.append(burst)

            # data
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) \
                    and int(dut.m_axi_wlast.value):
                assert self._w_open, f"cycle {cycle}: WLAST with no burst open"
                self._w_open.popleft()

            # response, in AW order within its ID
            if int(dut.m_axi_bvalid.value):
                self.b_busy.append(cycle)
                if int(dut.m_axi_bready.value):
                    ident = int(dut.m_axi_bid.value)
                    waiting = self._open.get(ident)
                    assert waiting, f"cycle {cycle}: write response of ID {ident}, no burst open"
                    burst = waiting.popleft()
                    burst.answered = cycle
                    burst.resp = int(dut.m_axi_bresp.value)
                    burst.waiting = len(self._w_open)

            # register writes, at their response
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self._lite.append(int(dut.s_axil_awaddr.value))
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and self._lite:
                self.register_writes.append((cycle, self._lite.popleft()))

    # Views
    def waiting_for_w(self):
        return list(self._w_open)

    def of(self, ident, start, end):
        return [burst for burst in self.bursts
                if burst.ident == ident and start <= burst.address < end]

    def last_write(self, address):
        return max(cycle for cycle, where in self.register_writes if where == address)

    def ready_share(self):
        return self.ready / max(self.counted, 1)

    # Growth of a bound
    def aw_growth(self, start, end):
        """Cycles in [start, end) with an address on AW, and one more for each taken there.

        The burst under judgement has not raised AWVALID before end, so every
        such address is another burst's. The extra cycle per address stands for
        a grant stage inside the block that the port does not show.
        """
        busy = bisect_left(self.aw_busy, end) - bisect_left(self.aw_busy, start)
        taken = bisect_left(self.aw_taken, end) - bisect_left(self.aw_taken, start)
        return busy + taken

    def b_growth(self, cycle):
        """Cycles of the unbroken run of BVALID high straight before a response taken at cycle.

        Every response taken or held in that run may still be ahead of this
        one inside the block.
        """
        position = bisect_left(self.b_busy, cycle)
        run = 0
        while position - 1 - run >= 0 and self.b_busy[position - 1 - run] == cycle - 1 - run:
            run += 1
        return run


def late_bursts(channels, after, bound, bursts):
    """(burst, limit) of every burst whose AWVALID rose past its grown bound after a cycle.

    Two waits that extend the bound do not show at the port: a response held
    inside the block behind an earlier one after BVALID has dropped, and an
    address held in the block's AW arbitration behind another for more than
    the one extra cycle that aw_growth gives it. A burst delayed only by such
    a wait would be flagged, although the specification allows it.
    """
    out = []
    for burst in bursts:
        if burst.raised <= after + bound:
            continue
        limit = after + bound + channels.aw_growth(after, burst.raised)
        if burst.raised > limit:
            out.append((burst, limit))
    return out


def late_text(kind, event, after, late):
    return [f"{kind} burst at {burst.address:#x} raised AWVALID at cycle {burst.raised}, "
            f"{burst.raised - after} cycles after {event} at cycle {after}, past the grown bound "
            f"at cycle {limit}" for burst, limit in late]


# =============================================================================
# Jobs
# =============================================================================


def uci_job(number, seed, layers=4, mod=4, reserved=False):
    """HARQ-ACK, CSI1 over 40 REs and CSI2 on three symbols of 120 REs."""
    if reserved:
        section = uci.Section(n_symb=4, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_ONE,
                              q_rvd=60, q_ack=40, q_csi1=40, q_csi2=150,
                              symbols=uci.symbol_table(4, {0}, 120, 0))
    else:
        section = uci.Section(n_symb=4, ack_mode=uci.ACK_FULL, q_ack=40, q_csi1=40, q_csi2=120,
                              symbols=uci.symbol_table(4, {0}, 120, 0))
    tbs = uci.tbs_for(section, layers, 2 * mod, 0.3, 0)
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=seed, ctx=number, iter_max=4,
                       et_en=1, rnti=0x6A00 + number, n_id=number, p=P, new_ctx=1, ndi=1,
                       name=f"UCI on context {number}{', reserved' if reserved else ''}")


def plain_job(number, seed):
    return tb_job(1200, bg2=0, zc=64, mod=2, layers=2, rate=0.3, iter_max=4, et_en=1,
                  ctx=number, seed=seed, rnti=0x6B00 + number, new_ctx=1, ndi=1,
                  name=f"no UCI, context {number}")


def uci_span(job):
    regions = uci.job_regions(job)
    start = min(address for address, _ in regions.values())
    end = max(address + length for address, length in regions.values())
    return start, -(-end // BEAT) * BEAT


def planned_beats(job, cb=None):
    """Beats of a job's UCI buffer, or of one CB's write-back."""
    if cb is None:
        return sum(-(-length // BEAT) for _, length in uci.job_regions(job).values())
    params = job.result.params
    return -(-writeback_length(params, params.hw_new) // BEAT)


def cb_range(job, cb):
    params = job.result.params
    low = cb_address(params, cb)
    return low, low + params.cb_stride


def owner(jobs, burst):
    """(job, cb or None) whose UCI span or CB holds a burst's address."""
    for job in jobs:
        if job.result.params.param_err:
            continue
        if burst.ident == UCI_ID and "section" in job.extra:
            start, end = uci_span(job)
            if start <= burst.address < end:
                return job, None
        if burst.ident == WRITEBACK_ID:
            for cb in range(job.result.params.c):
                low, high = cb_range(job, cb)
                if low <= burst.address < high:
                    return job, cb
    return None, None


# =============================================================================
# Harness
# =============================================================================


async def open_harness(dut, salt):
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=WRITE_LATENCY)
    await harness.start(3_000_000, salt=salt)
    capture = uci.UciCapture(dut).start()
    channels = WriteChannels(dut).start()
    return harness, capture, channels


def slow_w(harness, pause, salt):
    harness.memory.write_if.w_channel.set_pause_generator(random_pauses(pause, salt))


def error_responses(channels, ident, since):
    return [burst for burst in channels.bursts
            if burst.ident == ident and burst.answered is not None and burst.answered >= since
            and response_error(burst.resp)]


def share(channels, ident, since):
    answered = [burst for burst in channels.bursts
                if burst.ident == ident and burst.answered is not None and burst.answered >= since]
    failed = [burst for burst in answered if response_error(burst.resp)]
    return len(failed), len(answered)


def share_errors(name, counts, bounds):
    failed, answered = counts
    value = failed / max(answered, 1)
    if not bounds[0] <= value <= bounds[1]:
        return [f"{failed} of {answered} {name} responses were errors ({100 * value:.0f} %), "
                f"the case needs {100 * bounds[0]:.0f} to {100 * bounds[1]:.0f} %"]
    return []


# =============================================================================
# Error responses
# =============================================================================


@cocotb.test()
async def error_responses_with_slow_w(dut):
    """SLVERR and DECERR on UCI and write-back bursts while W takes a beat in 15 to 40 % of
    cycles: no later burst of the failing job's UCI or of the failing CB raised past the
    grown stop bound, records, payloads, UCI buffers and every soft buffer against the
    model. Every job has one CB at this P, so no later CB follows a failing one."""
    harness, capture, channels = await open_harness(dut, 401)
    block = harness.block
    draw = rng(403)
    failures, complete = [], []
    responses = (AxiResp.SLVERR, AxiResp.DECERR)
    since = channels.cycle
    judged = {"UCI": 0, "write-back": 0}
    reached = {"UCI": 0, "write-back": 0}
    flagged = set()
    worst = {}
    number = 1
    for batch in range(BATCHES):
        pause = draw.uniform(0.62, 0.82)
        slow_w(harness, pause, 410 + batch)
        harness.memory.write_latency = LATENCIES[batch % len(LATENCIES)]

        # four UCI jobs and two plain ones, each on its own context
        jobs, faults = [], {}
        for slot in range(6):
            if slot in (2, 5):
                job = plain_job(number, 5000 + number)
            else:
                job = uci_job(number, 5100 + number, layers=4 if slot % 2 else 2,
                              reserved=slot == 3)
            fault = {}
            if "section" in job.extra and draw.random() < 0.55:
                fault["uci_error"] = True
            if draw.random() < 0.6:
                fault["write_errors"] = (0,)
            if fault:
                faults[slot] = fault
            jobs.append(job)
            number += 1
        uci.place_all(harness, jobs, faults)

        # a UCI error range runs from a line in the first third of the job's buffer to its
        # end, so the bursts in flight behind the first error fail as well
        for position, job in enumerate(jobs):
            fault = faults.get(position, {})
            if fault.get("uci_error"):
                start, end = uci_span(job)
                line = start + BEAT * draw.randrange(0, max(1, (end - start) // BEAT // 3))
                harness.memory.fail_writes(line, end, draw.choice(responses))
            if fault.get("write_errors"):
                low, _ = cb_range(job, 0)
                bursts = -(-planned_beats(job, 0) * BEAT // BURST_BYTES)
                offset = BURST_BYTES * draw.randrange(0, max(1, bursts - 1))
                harness.memory.fail_writes(low + offset, low + offset + BEAT,
                                           draw.choice(responses), count=1)

        done = block.retired
        posted = channels.cycle
        await harness.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(done + len(jobs))
        harness.memory.clear_errors()

        # stop bounds
        for failed in error_responses(channels, UCI_ID, posted) \
                + error_responses(channels, WRITEBACK_ID, posted):
            job, cb = owner(jobs, failed)
            if job is None:
                continue
            if failed.ident == UCI_ID:
                kind = "UCI"
                start, end = uci_span(job)
                later = channels.of(UCI_ID, start, end)
            else:
                kind = "write-back"
                low, high = cb_range(job, cb)
                later = channels.of(WRITEBACK_ID, low, high)
            cocotb.log.info("%s error response at cycle %d to %#x, %d bursts waiting for W, "
                            "bursts (raised, taken, answered, offset) %s", kind, failed.answered,
                            failed.address, failed.waiting,
                            [(b.raised, b.taken, b.answered, b.address - later[0].address)
                             for b in later])
            left = planned_beats(job, cb) - sum(burst.beats for burst in later
                                                if burst.raised <= failed.answered)
            if failed.waiting >= W_QUEUE and left > 0:
                reached[kind] += 1
            bound = ERROR_STOP_CYCLES + channels.b_growth(failed.answered)
            late = [(burst, limit)
                    for burst, limit in late_bursts(channels, failed.answered, bound, later)
                    if id(burst) not in flagged]
            flagged.update(id(burst) for burst, _ in late)
            judged[kind] += sum(1 for burst in later if burst.raised > failed.answered)
            failures += [f"batch {batch} job {job.number} ({job.name}): {text}, "
                         f"{failed.waiting} bursts waiting for W at the response, B growth "
                         f"{bound - ERROR_STOP_CYCLES}"
                         for text in late_text(kind, "the error response", failed.answered, late)]
            for burst, limit in late:
                key = (kind, job.number)
                if key not in worst or burst.raised - limit > worst[key][2] - worst[key][1]:
                    worst[key] = (failed.answered, limit, burst.raised,
                                  channels.aw_growth(failed.answered, burst.raised))

        # every job against the model
        for position, job in enumerate(jobs):
            job.extra["retired"] = True
            if faults.get(position, {}).get("uci_error"):
                errors = harness.check_exact(job) + uci.partial_region_errors(block, job, capture)
            else:
                complete.append(job)
                errors = uci.exact_errors(harness, job)
            failures += [f"batch {batch} job {job.number} ({job.name}): {e}" for e in errors]
        failures += await uci.settle_errors(harness, capture, complete)
        cocotb.log.info("batch %d: WREADY pause %.2f, faults %s", batch, pause,
                        {jobs[n].number: sorted(f) for n, f in faults.items()})

    # the stimulus must reach the conditions of the case
    failures += share_errors("UCI", share(channels, UCI_ID, since), UCI_ERROR_SHARE)
    failures += share_errors("write-back", share(channels, WRITEBACK_ID, since),
                             WRITEBACK_ERROR_SHARE)
    ready = channels.ready_share()
    if not READY_SHARE[0] <= ready <= READY_SHARE[1]:
        failures.append(f"WREADY high in {100 * ready:.0f} % of cycles, the case needs 15 to 40 %")
    for kind, count in reached.items():
        if not count:
            failures.append(f"no {kind} error response came while {W_QUEUE} bursts waited for W "
                            f"and the {'job' if kind == 'UCI' else 'CB'} had bursts left")
    cocotb.log.info("UCI responses %d/%d errors, write-back %d/%d, WREADY high %.1f %%, error "
                    "responses with %d bursts waiting for W and bursts left %s, later bursts "
                    "judged %s", *share(channels, UCI_ID, since),
                    *share(channels, WRITEBACK_ID, since), 100 * ready, W_QUEUE, reached, judged)
    for (kind, job), (answered, limit, raised, growth) in sorted(worst.items()):
        cocotb.log.info("late %s burst of job %d: error response at cycle %d, AWVALID rose at "
                        "cycle %d (+%d), grown bound cycle %d, AW growth %d", kind, job, answered,
                        raised, raised - answered, limit, growth)
    assert not failures, "\n".join(failures[:60])


# =============================================================================
# Abort
# =============================================================================


@cocotb.test()
async def abort_while_uci_bursts_wait(dut):
    """ABORT of a UCI job while W takes a beat in 15 to 40 % of cycles and the block's bursts
    wait for W: no UCI burst of the job raised past the grown bound after the ABORT write
    response, the written bursts exact, the other jobs exact."""
    harness, capture, channels = await open_harness(dut, 431)
    block = harness.block
    draw = rng(433)
    failures, complete = [], []
    number = 40
    for trial in range(ABORT_TRIALS):
        pause = draw.uniform(0.62, 0.82)
        slow_w(harness, pause, 440 + trial)
        victim = uci_job(number + 1, 5400 + number, layers=4, reserved=trial % 2 == 1)
        jobs = [plain_job(number, 5300 + number), victim,
                uci_job(number + 2, 5500 + number, layers=2), plain_job(number + 3, 5600 + number)]
        number += len(jobs)
        uci.place_all(harness, jobs, {})
        start, end = uci_span(victim)
        total = sum(-(-length // BEAT) for _, length in uci.job_regions(victim).values())
        done = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)

        # abort once the victim has a burst waiting for W behind a full queue
        reached = False
        for _ in range(60_000):
            waiting = channels.waiting_for_w()
            if len(waiting) >= W_QUEUE and any(burst.ident == UCI_ID
                                               and start <= burst.address < end
                                               for burst in waiting):
                reached = True
                break
            await RisingEdge(dut.clk)
        await harness.wait_cycles(draw.randrange(0, 8))
        written = sum(burst.beats for burst in channels.of(UCI_ID, start, end))
        queued = len(channels.waiting_for_w())
        await harness.abort(victim.index)
        mark = channels.last_write(ABORT)
        await block.wait_completed(done + len(jobs))

        if not reached:
            failures.append(f"trial {trial}: the victim never had a UCI burst waiting for W "
                            f"behind {W_QUEUE} bursts")
        if written >= total:
            failures.append(f"trial {trial}: the abort came after the victim's last UCI burst")
        late = late_bursts(channels, mark, ABORT_STOP_CYCLES, channels.of(UCI_ID, start, end))
        failures += [f"trial {trial} victim {victim.number}: {text}"
                     for text in late_text("UCI", "the ABORT write response", mark, late)]
        after = [burst for burst in channels.of(UCI_ID, start, end) if burst.raised > mark]
        for burst, limit in late:
            cocotb.log.info("trial %d: late UCI burst at %#x, ABORT response at cycle %d, AWVALID "
                            "rose at cycle %d (+%d), grown bound cycle %d", trial, burst.address,
                            mark, burst.raised, burst.raised - mark, limit)

        errors, decoded = uci.abort_trial_errors(harness, capture, jobs, victim, complete,
                                                 f"trial {trial}")
        failures += errors
        cocotb.log.info("trial %d: WREADY pause %.2f, abort at cycle %d with %d bursts waiting "
                        "for W, victim wrote %d of %d UCI beats before it, %d UCI bursts raised "
                        "after it, %d of %d CBs decoded", trial, pause, mark, queued, written,
                        total, len(after), decoded, victim.result.params.c)
        failures += await uci.settle_errors(harness, capture, complete)

    ready = channels.ready_share()
    if not READY_SHARE[0] <= ready <= READY_SHARE[1]:
        failures.append(f"WREADY high in {100 * ready:.0f} % of cycles, the case needs 15 to 40 %")
    assert not failures, "\n".join(failures[:60])
