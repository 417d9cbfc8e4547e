# =============================================================================
# test_uci_map.py : UCI RE classes and beat tags against the model
# =============================================================================

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from alm_model import params as P
from alm_model import uci as U
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import FlatSink, job_tag
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a tag
PROGRESS_LIMIT = 2_000

SLOTS = 8
RE_PER_PRB = 12

# A transport block that every packet of this bench fits: one CB of graph 1 at
# Zc = 384, so N_RE_SCH >= C and E1 stays far below the combining limit
TB = dict(tbs=8000, bg2=0, zc=384, iter_max=4)

# Walk and plan cycles of a record, and the registers from the plan queue to
# the tag port (five stages and the tag FIFO)
JOB_MOVE = 1
REJECTED_JOB = 1
EMPTY_SYMBOL = 1
PLAN_PLAIN = 6
PLAN_DIVIDING = 18
TAG_LATENCY = 6

TAG_FIELDS = {"job": "tag_job", "cls": "tag_cls", "punct": "tag_punct", "kind": "tag_kind",
              "qm": "tag_qm", "sch_last": "tag_sch_last", "last": "tag_last"}


# =============================================================================
# Jobs
# =============================================================================

class Job:
    """One descriptor, its store entry and the model's tags."""

    def __init__(self, number, desc, skipped=False):
        self.number = number
        self.tag = job_tag(number)
        self.desc = desc
        self.params = P.derive(desc)
        fields = U.uci_param_fields(self.params)
        if skipped:
            fields["reject"] = 1
        self.entry = P.pack_struct("uci_param_t", fields)
        self.rejected = bool(fields["reject"])
        self.expected = [] if self.rejected else U.tags(desc)
        self.qm = self.params.uci.qm

    def describe(self):
        u = self.params.uci
        if not u.uci_en:
            return f"job {self.number}: no UCI, {u.n_re} REs, {u.layers} layers"
        return (f"job {self.number}: FH {u.fh}, {u.n_symb} symbols {list(u.sym_re[:u.n_symb])}, "
                f"DMRS {list(u.sym_dmrs[:u.n_symb])}, {u.layers} layers, ACK mode {u.ack_mode}, "
                f"Q_ACK {u.q_ack}, Q_RVD {u.q_rvd}, Q_CSI1 {u.q_csi1}, Q_CSI2 {u.q_csi2}")


def descriptor(**change):
    values = dict(TB, mod=2, layers_minus_1=1, rnti=1, n_id=1)
    values.update(change)
    if values.get("uci_en"):
        values["n_re"] = sum(res for res, _ in values["symbols"][:values["n_symb"]])
    return P.Descriptor(**values)


def largest_fit(caps, fh):
    """Largest count whose per-hop split fits the hop capacities."""
    if not fh:
        return max(caps[0], 0)
    low, high = caps
    even = 2 * min(low, high)
    odd = 2 * min(low, high - 1) + 1
    return max(0, even, odd)


def pick(draw, most, mode):
    if most <= 0 or mode == "none":
        return 0
    if mode == "fill":
        return most
    if mode == "small":
        return draw.randint(1, min(most, 3))
    return draw.randint(0, most)


def hop_caps(desc, name):
    u = U.derive(desc)
    return [getattr(hop, name) for hop in u.hop]


def uci_counts(draw, desc, ack_mode, shape):
    """Step counts that fit, chosen from the model's capacities in step order.

    shape names how full each step is: none, small, fill or any.
    """
    fh = desc.fh
    desc.ack_mode = ack_mode
    q_a = pick(draw, largest_fit(hop_caps(desc, "cap_a"), fh), shape["a"]) if ack_mode else 0
    if ack_mode == U.ACK_MODE_RESERVED:
        desc.q_rvd = q_a
        if shape["d"] == "zero":
            desc.q_ack = 0
        elif shape["d"] == "below" and q_a > 1:
            desc.q_ack = draw.randint(1, q_a - 1)
        else:
            desc.q_ack = draw.randint(0, q_a)
    elif ack_mode == U.ACK_MODE_FULL:
        desc.q_ack = q_a
    desc.q_csi1 = pick(draw, largest_fit(hop_caps(desc, "cap_b"), fh), shape["b"])
    desc.q_csi2 = pick(draw, largest_fit(hop_caps(desc, "cap_c"), fh), shape["c"])
    return desc


def dmrs_pattern(draw, n_symb, fh, style):
    """DMRS flags: type A at symbol 2 or 3, type B at each hop's first
    symbol, or random, with an additional DMRS symbol now and then."""
    dmrs = [0] * n_symb
    hops = [(0, n_symb // 2), (n_symb // 2, n_symb)] if fh else [(0, n_symb)]
    for first, stop in hops:
        if stop <= first:
            continue
        if style == "A" and first == 0:
            position = draw.choice((2, 3))
        elif style == "random":
            position = draw.randrange(first, stop)
        else:
            position = first
        if position < stop:
            dmrs[position] = 1
        if stop - first >= 6 and draw.random() < 0.4:
            dmrs[draw.randrange(position + 2, stop) if position + 2 < stop else stop - 1] = 1
    if style == "none":
        dmrs = [0] * n_symb
    return dmrs


def random_uci_desc(draw, prbs_max=6, **fixed):
    for _ in range(200):
        n_symb = fixed.get("n_symb", draw.randint(1, 14))
        fh = fixed.get("fh", draw.getrandbits(1))
        style = fixed.get("style", draw.choice(("A", "B", "random", "none")))
        dmrs = dmrs_pattern(draw, n_symb, fh, style)
        prbs = draw.randint(1, prbs_max)
        symbols = []
        for l in range(n_symb):
            res = RE_PER_PRB * prbs
            if dmrs[l]:
                res = draw.choice((0, 0, RE_PER_PRB * prbs // 2, draw.randint(1, res)))
            elif draw.random() < 0.2:
                res = draw.randint(1, res)
            symbols.append((res, dmrs[l]))
        symbols += [(draw.randint(0, 40), draw.getrandbits(1))
                    for _ in range(14 - n_symb)]
        if not any(res for res, _ in symbols[:n_symb]):
            continue
        desc = descriptor(uci_en=1, fh=fh, n_symb=n_symb, symbols=symbols,
                          layers_minus_1=fixed.get("layers_minus_1", draw.randint(0, 3)),
                          mod=fixed.get("mod", draw.randint(1, 4)),
                          ack_kind=draw.randint(0, 2), csi1_kind=draw.randint(0, 2),
                          csi2_kind=draw.randint(0, 2), uci_addr=32 * draw.randint(0, 1000))
        ack_mode = fixed.get("ack_mode", draw.randint(0, 2))
        steps = ("none", "small", "fill", "any", "any", "any")
        shape = {"a": draw.choice(steps), "b": draw.choice(steps), "c": draw.choice(steps),
                 "d": draw.choice(("zero", "below", "any", "any"))}
        shape.update(fixed.get("shape", {}))
        uci_counts(draw, desc, ack_mode, shape)
        if not P.derive(desc).param_err:
            return desc
    raise AssertionError("no valid UCI configuration drawn")


def tp_uci_desc(draw, **fixed):
    """A transform-precoded UCI job: one layer, M_sc REs on every symbol
    without DMRS and none on a DMRS symbol, pi/2-BPSK unless MOD is fixed."""
    for _ in range(200):
        n_symb = fixed.get("n_symb", draw.randint(1, 14))
        fh = fixed.get("fh", draw.getrandbits(1))
        dmrs = dmrs_pattern(draw, n_symb, fh, fixed.get("style", draw.choice(("A", "B", "random"))))
        if all(dmrs):
            continue
        mrb = fixed.get("tp_mrb", draw.choice((1, 2, 3, 4, 5, 6, 8)))
        symbols = [(0 if flag else RE_PER_PRB * mrb, flag) for flag in dmrs]
        symbols += [(draw.randint(0, 40), draw.getrandbits(1)) for _ in range(14 - n_symb)]
        desc = descriptor(uci_en=1, fh=fh, n_symb=n_symb, symbols=symbols, layers_minus_1=0,
                          mod=fixed.get("mod", 0), tp_en=1, tp_mrb=mrb,
                          ack_kind=draw.randint(0, 2), csi1_kind=draw.randint(0, 2),
                          csi2_kind=draw.randint(0, 2), uci_addr=32 * draw.randint(0, 1000))
        steps = ("none", "small", "fill", "any", "any", "any")
        shape = {"a": draw.choice(steps), "b": draw.choice(steps), "c": draw.choice(steps),
                 "d": draw.choice(("zero", "below", "any", "any"))}
        uci_counts(draw, desc, fixed.get("ack_mode", draw.randint(0, 2)), shape)
        if not P.derive(desc).param_err:
            return desc
    raise AssertionError("no valid transform-precoded UCI configuration drawn")


def plain_desc(draw, n_re=None):
    return descriptor(n_re=n_re or draw.randint(1, 300), layers_minus_1=draw.randint(0, 3),
                      mod=draw.randint(1, 4))


def invalid_uci_desc(draw):
    """A UCI section with more CSI part 1 REs than its hop holds."""
    desc = random_uci_desc(draw, ack_mode=0)
    desc.q_csi1 = sum(res for res, dmrs in desc.symbols[:desc.n_symb]) + 1
    assert P.derive(desc).param_err
    return desc


# =============================================================================
# Bench
# =============================================================================

class Store:
    """Slot levels and the UCI store, as job control would drive them."""

    def __init__(self, dut, times):
        self.dut = dut
        self.times = times
        self.ready = 0
        self.lap = 0
        self.ready_at = {}

    def idle(self):
        self.dut.uci_write.value = 0
        self.dut.uci_slot.value = 0
        self.dut.uci_entry.value = 0
        self.reset()

    def reset(self):
        self.ready = self.lap = 0
        self._drive()

    def _drive(self):
        self.dut.slot_ready.value = self.ready
        self.dut.slot_lap.value = self.lap

    def busy(self, number):
        return bool(self.ready >> (number % SLOTS) & 1)

    async def load(self, job):
        slot = job.number % SLOTS
        assert not self.busy(job.number), f"slot {slot} still busy"
        await FallingEdge(self.dut.clk)
        self.dut.uci_write.value = 1
        self.dut.uci_slot.value = slot
        self.dut.uci_entry.value = job.entry
        await FallingEdge(self.dut.clk)
        self.dut.uci_write.value = 0
        self.ready_at[job.number] = self.times.cycle
        self.ready |= 1 << slot
        if (job.number // SLOTS) & 1:
            self.lap |= 1 << slot
        else:
            self.lap &= ~(1 << slot)
        self._drive()

    def free(self, number):
        self.ready &= ~(1 << (number % SLOTS))
        self._drive()


class TagTimes:
    """Rising edges counted from the start, and the edge after which each tag
    was offered and taken."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.taken = []

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            if int(self.dut.tag_valid.value) and int(self.dut.tag_ready.value):
                self.taken.append(self.cycle)

    def start(self):
        cocotb.start_soon(self._run())
        return self


class Bench:
    def __init__(self, dut, salt, stall=0.3):
        self.dut = dut
        self.draw = rng(salt)
        self.times = TagTimes(dut)
        self.store = Store(dut, self.times)
        self.sink = FlatSink(dut, "tag_valid", "tag_ready", TAG_FIELDS, self.draw, stall)
        self.number = 0

    async def start(self, cycles=2_000_000):
        start_clock(self.dut.clk, reset_n=self.dut.rst_n)
        self.store.idle()
        self.dut.tag_ready.value = 0
        await reset(self.dut.clk, self.dut.rst_n)
        self.times.start()
        Watchdog(self.dut.clk, cycles).start()
        self.progress = ProgressCheck(self.dut.clk, handshakes(self.dut, "tag_"), PROGRESS_LIMIT,
                                      log=self.dut._log).start()

    def jobs(self, descs, skipped=()):
        out = []
        for position, desc in enumerate(descs):
            out.append(Job(self.number, desc, position in skipped))
            self.number += 1
        return out

    async def run(self, descs, skipped=(), sink=True, spaced=False):
        """Load the jobs in order as slots free up, and check every tag.

        With spaced, a job is loaded only after every tag of the job before
        has been taken, so the map waits for each slot. Returns the jobs.
        """
        jobs = self.jobs(descs, skipped)
        self.sink.beats.clear()
        self.times.taken.clear()
        if sink:
            self.sink.start()
        finished = [False] * len(jobs)
        loader = cocotb.start_soon(self._load(jobs, finished, spaced))
        await self._check(jobs, finished)
        await loader
        self.sink.stop()
        return jobs

    async def _load(self, jobs, finished, spaced):
        for index, job in enumerate(jobs):
            while self.store.busy(job.number) or (spaced and not all(finished[:index])):
                await FallingEdge(self.dut.clk)
            if spaced:
                for _ in range(self.draw.randint(0, 6)):
                    await FallingEdge(self.dut.clk)
            await self.store.load(job)
            if job.rejected:
                cocotb.start_soon(self._drop(jobs, index, finished))

    async def _drop(self, jobs, index, finished):
        """A rejected job holds its slot until the packets before it have
        passed, as the layer demapper frees it after dropping its packet.

        Its record is written before it retires, so the slot is held a few
        cycles at least, and the map's walk, waiting at it, always sees it.
        """
        while not all(finished[:index]):
            await FallingEdge(self.dut.clk)
        for _ in range(self.draw.randint(4, 20)):
            await FallingEdge(self.dut.clk)
        finished[index] = True
        self.store.free(jobs[index].number)

    async def _retire(self, job):
        for _ in range(self.draw.randint(0, 30)):
            await FallingEdge(self.dut.clk)
        self.store.free(job.number)

    async def _check(self, jobs, finished):
        for index, job in enumerate(jobs):
            if job.rejected:
                continue
            seen = []
            while len(seen) < len(job.expected):
                if self.sink.beats:
                    seen.append(self.sink.beats.pop(0))
                else:
                    await FallingEdge(self.dut.clk)
            compare(job, seen)
            finished[index] = True
            cocotb.start_soon(self._retire(job))
        while not all(finished):
            await FallingEdge(self.dut.clk)
        for _ in range(40):
            await FallingEdge(self.dut.clk)
        assert not self.sink.beats, f"{len(self.sink.beats)} tags past the last job"


def compare(job, seen):
    for beat, (got, want) in enumerate(zip(seen, job.expected)):
        fields = {"job": job.tag, "cls": want.cls, "punct": int(want.punct), "kind": want.kind,
                  "qm": job.qm, "sch_last": int(want.sch_last), "last": int(want.last)}
        wrong = {name: (got[name], value) for name, value in fields.items() if got[name] != value}
        assert not wrong, (f"{job.describe()}: beat {beat} of {len(job.expected)}, "
                           f"(seen, expected) {wrong}")


# =============================================================================
# Plan timing
# =============================================================================

@dataclass
class Record:
    """One record of the plan queue: a symbol with REs, or a job without UCI."""
    job: Job
    symbol: int
    beats: int
    plan: int
    first: bool


def dividing_symbols(u):
    """Symbols where a step ends inside the symbol (0 < r < M), by the steps of
    the Interface specification, section 6.8."""
    full = u.ack_mode == U.ACK_MODE_FULL
    reserved = u.ack_mode == U.ACK_MODE_RESERVED
    out = set()
    for hop in u.hop:
        left = [hop.q_a, hop.q_b, hop.q_c, hop.q_d]
        for l in range(hop.first, hop.stop):
            m = u.m_uci[l]
            take = [0] * 4
            avail = [m if l >= hop.l_ack else 0, 0, 0, 0]
            take[0] = min(left[0], avail[0])
            avail[1] = m - take[0] if l >= hop.l_csi else 0
            take[1] = min(left[1], avail[1])
            avail[2] = m - take[1] - (take[0] if full else 0) if l >= hop.l_csi else 0
            take[2] = min(left[2], avail[2])
            avail[3] = take[0] if reserved else 0
            take[3] = min(left[3], avail[3])
            if any(0 < left[s] < avail[s] for s in range(4)):
                out.add(l)
            left = [left[s] - take[s] for s in range(4)]
    return out


def plan_records(jobs):
    """Records of the jobs in queue order, each with its planning time from the
    record before: the walk to the job and over rejected jobs, the symbols
    without REs passed over, and the symbol's plan."""
    out = []
    passed = 0
    for job in jobs:
        if job.rejected:
            passed += 1
            continue
        walk = JOB_MOVE + REJECTED_JOB * passed
        passed = 0
        u = job.params.uci
        per_re = 2 if u.layers > 2 else 1
        if not u.uci_en:
            out.append(Record(job, None, u.n_re * per_re, walk, True))
            continue
        dividing = dividing_symbols(u)
        first = True
        for l in range(u.symbols):
            if not u.sym_re[l]:
                walk += EMPTY_SYMBOL
                continue
            plan = PLAN_DIVIDING if l in dividing else PLAN_PLAIN
            out.append(Record(job, l, u.sym_re[l] * per_re, walk + plan, first))
            walk = 0
            first = False
    return out


def spans(records, taken):
    """(first, last) cycle of each record's tags."""
    out = []
    position = 0
    for record in records:
        out.append((taken[position], taken[position + record.beats - 1]))
        position += record.beats
    assert position == len(taken), f"{len(taken)} tags taken, records hold {position}"
    return out


def gaps(records, taken):
    """Cycles without a tag before each record's first tag, from the record before."""
    out = [0]
    cycles = spans(records, taken)
    for (_, last), (first, _) in zip(cycles, cycles[1:]):
        out.append(first - last - 1)
    return out


def timing_errors(records, taken, ready_at):
    """Each record's tags on consecutive cycles, and its first tag no later than
    the bound of the Architecture, section 4.3: max(0, T - B) cycles without a
    tag after the record before, or T + 6 cycles after the slot became ready
    for the first record of a job whose slot came late. Also returns the
    number of records whose first tag came exactly at a bound that left at
    least one cycle without a tag."""
    errors = []
    exact = 0
    before = None
    for record, (first, last) in zip(records, spans(records, taken)):
        where = (f"{record.job.describe()}: "
                 + ("whole job" if record.symbol is None else f"symbol {record.symbol}"))
        if last - first + 1 != record.beats:
            errors.append(f"{where}: {record.beats} tags over {last - first + 1} cycles")
        due = None
        if before is not None:
            due = before[0] + 1 + max(0, record.plan - before[1])
        if record.first:
            from_slot = ready_at[record.job.number] + record.plan + TAG_LATENCY
            due = from_slot if due is None else max(due, from_slot)
        if first > due:
            after = f"{before[1]} beats before" if before else "first record of the run"
            errors.append(f"{where}: first tag {first - due} cycles late (planning time "
                          f"{record.plan}, {after})")
        elif first == due and (before is None or due > before[0] + 1):
            exact += 1
        before = (last, record.beats)
    return errors, exact


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def random_configurations(dut):
    """Random UCI sections, jobs without UCI and rejected jobs back to back,
    with backpressure on the tags."""
    bench = Bench(dut, 1)
    await bench.start()
    draw = bench.draw
    descs = []
    skipped = set()
    for n in range(36):
        roll = draw.random()
        if roll < 0.12:
            descs.append(plain_desc(draw))
        elif roll < 0.18:
            descs.append(invalid_uci_desc(draw))
        elif roll < 0.22:
            skipped.add(n)
            descs.append(random_uci_desc(draw))
        elif roll < 0.28:
            descs.append(random_uci_desc(draw, prbs_max=25))
        else:
            descs.append(random_uci_desc(draw))
    for desc in descs:
        dut._log.debug("%s", Job(0, desc).describe())
    await bench.run(descs, skipped)


@cocotb.test()
async def dmrs_and_count_cases(dut):
    """Type A with data ahead of the first DMRS, type B on symbol 0, DMRS
    symbols with and without data, every ACK mode, Q'_ACK = 0 and below
    Q'_RVD, and counts that fill a hop exactly."""
    bench = Bench(dut, 2, stall=0.5)
    await bench.start()
    draw = bench.draw
    descs = []
    for style in ("A", "B"):
        for ack_mode in (0, 1, 2):
            for fh in (0, 1):
                descs.append(random_uci_desc(draw, style=style, ack_mode=ack_mode, fh=fh,
                                             n_symb=draw.randint(4, 14)))
    fill = {"a": "fill", "b": "fill", "c": "fill", "d": "any"}
    for ack_mode in (1, 2):
        for fh in (0, 1):
            descs.append(random_uci_desc(draw, ack_mode=ack_mode, fh=fh, shape=fill,
                                         n_symb=draw.randint(2, 14)))
    descs.append(random_uci_desc(draw, ack_mode=1, shape={"a": "any", "d": "zero"}))
    descs.append(random_uci_desc(draw, ack_mode=1, shape={"a": "fill", "d": "below"}))
    descs.append(random_uci_desc(draw, n_symb=1, fh=0))
    descs.append(random_uci_desc(draw, n_symb=2, fh=1))
    descs.append(random_uci_desc(draw, n_symb=14, style="none"))
    await bench.run(descs)


@cocotb.test()
async def interleaved_classes(dut):
    """HARQ-ACK of more than two bits, CSI part 1 and CSI part 2 sharing a
    symbol: type B, DMRS on symbol 0 only, 120 REs a symbol, two layers,
    256-QAM, Q'_ACK = 40, Q'_CSI1 = 40 and Q'_CSI2 = 120, then the same with
    four layers and reserved REs."""
    bench = Bench(dut, 3)
    await bench.start()
    symbols = [(120, 1)] + [(120, 0)] * 13
    full = descriptor(uci_en=1, n_symb=14, symbols=symbols, layers_minus_1=1, mod=4,
                      ack_mode=2, q_ack=40, q_csi1=40, q_csi2=120, ack_kind=2, csi1_kind=1)
    reserved = descriptor(uci_en=1, n_symb=14, fh=1, symbols=symbols, layers_minus_1=3, mod=3,
                          ack_mode=1, q_rvd=60, q_ack=25, q_csi1=40, q_csi2=230, ack_kind=1,
                          csi2_kind=2)
    await bench.run([full, reserved, full])


def stall_case(res, layers, staggered=False):
    """FH over 14 symbols with DMRS only on symbols 0 and 7 and res REs on
    every other symbol. Every step of a hop ends inside the hop's first data
    symbol (1 and 8), or when staggered, A and D on the first, B on the
    second and C on the third."""
    symbols = [(0, 1)] + [(res, 0)] * 6 + [(0, 1)] + [(res, 0)] * 6
    if staggered:
        half = res // 2
        q_a, q_d = half, max(1, half // 3)
        q_b = (res - q_a) + half
        q_c = q_a + (res - half) + half
    else:
        q_a, q_b, q_c, q_d = res // 3, res // 3 + 1, res // 4 + 1, max(1, res // 7)
        assert q_b < res - q_a and q_c < res - q_b
    assert 0 < q_d < q_a < res
    desc = descriptor(uci_en=1, fh=1, n_symb=14, symbols=symbols, layers_minus_1=layers - 1,
                      mod=4, ack_mode=1, q_rvd=2 * q_a, q_ack=2 * q_d, q_csi1=2 * q_b,
                      q_csi2=2 * q_c, ack_kind=1, csi1_kind=2)
    params = P.derive(desc)
    assert not params.param_err, params.errors
    assert all((hop.q_a, hop.q_b, hop.q_c, hop.q_d) == (q_a, q_b, q_c, q_d)
               for hop in params.uci.hop)
    return desc


@cocotb.test()
async def planning_stalls(dut):
    """With every tag taken at once, each case of stall_case alone and with
    the map waiting for its slot: 30 PRBs on two layers at 256-QAM, 64 beats
    a symbol on two and on four layers, and symbols of 12 to 48 beats, with
    the steps ending on one symbol or on three in a row. Every record is
    judged against its planning time."""
    bench = Bench(dut, 4, stall=0.0)
    await bench.start()
    cases = [(30 * RE_PER_PRB, 2, False), (64, 2, False), (32, 4, False), (64, 2, True),
             (32, 4, True), (12, 2, False), (24, 1, False), (12, 2, True), (24, 2, True),
             (16, 4, True)]
    errors = []
    for res, layers, staggered in cases:
        jobs = await bench.run([stall_case(res, layers, staggered)])
        records = plan_records(jobs)
        errors += timing_errors(records, bench.times.taken, bench.store.ready_at)[0]
        waits = gaps(records, bench.times.taken)
        beats = res * (2 if layers > 2 else 1)
        dut._log.info("%d-beat symbols%s: first tag %d cycles after the slot is ready, "
                      "cycles without a tag before symbols %s", beats,
                      ", steps staggered" if staggered else "",
                      bench.times.taken[0] - bench.store.ready_at[jobs[0].number],
                      {record.symbol: wait for record, wait in zip(records[1:], waits[1:])
                       if wait})
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def plan_timing(dut):
    """With every tag taken at once, random UCI sections of one to three PRBs a
    symbol (symbols of 1 to 72 beats) and of up to eight, jobs without UCI of
    up to 40 REs, parameter errors and rejected jobs, first back to back and
    then each loaded only after the tags of the job before have left. Every
    record's first tag and the spacing of its tags are judged."""
    bench = Bench(dut, 6, stall=0.0)
    await bench.start()
    draw = bench.draw
    errors = []
    for spaced in (False, True):
        descs = []
        skipped = set()
        for n in range(40):
            roll = draw.random()
            if roll < 0.1:
                descs.append(plain_desc(draw, n_re=draw.randint(1, 40)))
            elif roll < 0.15:
                descs.append(invalid_uci_desc(draw))
            elif roll < 0.2:
                skipped.add(n)
                descs.append(random_uci_desc(draw, prbs_max=2))
            elif roll < 0.3:
                descs.append(random_uci_desc(draw, prbs_max=8))
            else:
                descs.append(random_uci_desc(draw, prbs_max=draw.choice((1, 1, 2, 3))))
        jobs = await bench.run(descs, skipped, spaced=spaced)
        records = plan_records(jobs)
        found, exact = timing_errors(records, bench.times.taken, bench.store.ready_at)
        errors += found
        waits = gaps(records, bench.times.taken)
        short = sum(1 for before, after in zip(records, records[1:]) if before.beats < 64
                    and after.job is before.job)
        dut._log.info("%s: %d records, %d after a symbol of fewer than 64 beats, %d cycles "
                      "without a tag between records, %d records exactly at a bound that "
                      "left a gap", "spaced" if spaced else "back to back", len(records), short,
                      sum(waits[1:]), exact)
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-job drops it; the jobs after the reset are exact."""
    bench = Bench(dut, 5)
    await bench.start()
    job = bench.jobs([random_uci_desc(bench.draw, prbs_max=10, n_symb=14)])[0]
    await bench.store.load(job)
    bench.sink.start()
    for _ in range(97):
        await FallingEdge(dut.clk)
    bench.sink.stop()
    dut.rst_n.value = 0
    bench.store.reset()
    await ReadOnly()
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.tag_valid.value) == 0, "tags offered in reset"
    await reset(dut.clk, dut.rst_n, cycles=2)
    bench.number = 0
    await bench.run([random_uci_desc(bench.draw), plain_desc(bench.draw),
                     random_uci_desc(bench.draw)])


@cocotb.test()
async def transform_precoded_jobs(dut):
    """Transform-precoded jobs of one layer, whole symbols and DMRS symbols
    without data, in pi/2-BPSK and other orders, every ACK mode, beside
    two-layer jobs; the tags carry Qm = 1 for pi/2-BPSK."""
    bench = Bench(dut, 6)
    await bench.start()
    draw = bench.draw
    descs = [tp_uci_desc(draw, ack_mode=n % 3, mod=0 if n % 4 else draw.randint(1, 4))
             for n in range(18)]
    descs += [tp_uci_desc(draw, n_symb=14, fh=1, tp_mrb=25, ack_mode=2),
              tp_uci_desc(draw, n_symb=1, fh=0), random_uci_desc(draw), plain_desc(draw)]
    draw.shuffle(descs)
    jobs = [Job(0, d) for d in descs]
    assert sum(job.qm == 1 for job in jobs) >= 12
    assert all(not job.rejected for job in jobs)
    await bench.run(descs)
