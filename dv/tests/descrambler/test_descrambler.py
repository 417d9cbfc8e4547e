# =============================================================================
# test_descrambler.py : Gold-sequence sign flips and placeholders
# =============================================================================

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from alm_model import params as P
from alm_model.frontend import c_init_of, gold_sequence
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import FlatSink, FlatSource, SlotTable, job_tag
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000

P_BUILD = 384
LANES = 16
OFFSET_MAX = (1 << 24) - 1

# Cycles that a first beat, offered in the first cycle its job's slot is
# ready, waits for the jump, as the architecture states for the descrambler
JUMP_CYCLES = 9


CLASSES = ("sch", "ack", "csi1", "csi2")
CLASS_CODE = {"sch": 0, "ack": 1, "csi1": 2, "csi2": 3}
KIND_NONE, KIND_ONE, KIND_TWO = 0, 1, 2


class Sequences:
    """The model's Gold sequence of one scrambling identity, from c(0).

    A far offset is a slice of one long sequence, so that the model runs once
    per identity rather than once per job.
    """

    def __init__(self):
        self.cache = {}

    def bits(self, length, rnti, n_id, offset):
        c_init = c_init_of(rnti, n_id)
        if offset + length < 1 << 16:
            return gold_sequence(c_init, length, offset)
        need = offset + length
        if len(self.cache.get(c_init, ())) < need:
            self.cache[c_init] = gold_sequence(c_init, max(need, OFFSET_MAX + 4096))
        return self.cache[c_init][offset:need]


SEQUENCES = Sequences()


def placeholders(llrs, c, kinds, qm):
    """Descrambled LLRs with the placeholders of TS 38.211 section 6.3.1.1.

    kinds gives the small-payload kind of every LLR. Within each symbol, LLR 0
    is a coded bit. With kind 1, LLR 1 is a y, which repeats the scrambled bit
    before it, so it is descrambled with c of LLR 0, and LLRs 2 and up are x,
    whose scrambled value is fixed and carries nothing. Kind 2 makes LLRs 2
    and up x. The x LLRs are output as zero.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    c = np.asarray(c, dtype=np.int64)
    position = np.arange(len(llrs)) % qm
    sequence = c.copy()
    y = (kinds == KIND_ONE) & (position == 1)
    sequence[y] = c[np.flatnonzero(y) - 1]
    out = np.where(sequence == 1, -llrs, llrs)
    out[(kinds != KIND_NONE) & (position >= 2)] = 0
    return out


def pack_llrs(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * lane)
    return word


def unpack_llrs(word, count):
    out = []
    for lane in range(count):
        value = (word >> (8 * lane)) & 0xFF
        out.append(value - 256 if value & 0x80 else value)
    return out


class Job:
    """One job's beats and tags. mix sets the share of REs given a UCI
    class; every RE of the job is SCH with kind 0 when it is zero. A given qm
    replaces the descriptor's in the slot, the beats and the tags, which is
    how a one-layer job is turned into a pi/2-BPSK job of one LLR per symbol.
    """

    def __init__(self, number, desc, draw, rejected=False, offset=0, mix=0.5, qm=None):
        self.number = number
        self.tag = job_tag(number)
        self.params = P.derive(desc, p=P_BUILD)
        assert rejected or not self.params.param_err, self.params.errors
        self.rejected = rejected
        self.offset = offset
        self.qm = qm = desc.qm if qm is None else qm
        self.count = desc.layers * qm
        self.llrs = np.array([draw.randint(-127, 127) for _ in range(self.count * desc.n_re)])
        # symbols per beat: three and four layers take two beats per RE
        pattern = {1: (1,), 2: (2,), 3: (2, 1), 4: (2, 2)}[desc.layers]
        self.symbols = [s for _ in range(desc.n_re) for s in pattern]
        self.tags = self._tags(desc, draw, len(pattern), mix)
        kinds = np.repeat([t["kind"] for t in self.tags], [s * qm for s in self.symbols])
        c = SEQUENCES.bits(len(self.llrs), desc.rnti, desc.n_id, offset)
        self.expected = placeholders(self.llrs, c, kinds, qm)

    def _tags(self, desc, draw, beats_per_re, mix):
        kind_of = {name: draw.choice((KIND_NONE, KIND_ONE, KIND_TWO)) for name in CLASSES[1:]}
        kind_of["sch"] = KIND_NONE
        run = []
        tags = []
        for _ in range(desc.n_re):
            # classes come in runs, as the mapping spaces them
            if not run:
                name = draw.choice(CLASSES[1:]) if draw.random() < mix else "sch"
                run = [name] * draw.randint(1, 6)
            name = run.pop()
            punct = name in ("sch", "csi2") and mix > 0 and draw.random() < 0.25
            kind = kind_of["ack"] if punct else kind_of[name]
            for _ in range(beats_per_re):
                tags.append({"job": self.tag, "cls": CLASS_CODE[name], "punct": int(punct),
                             "kind": kind, "qm": self.qm, "sch_last": 0, "last": 0})
        tags[-1]["last"] = 1
        sch = [index for index, t in enumerate(tags) if t["cls"] == 0]
        if sch:
            tags[sch[-1]]["sch_last"] = 1
        return tags

    def word(self):
        values = P.job_param_fields(self.params)
        values["scr_offset"] = self.offset
        values["qm"] = self.qm
        return P.pack_job_param(values, P_BUILD)

    def beats(self):
        out = []
        start = 0
        qm = self.qm
        for index, symbols in enumerate(self.symbols):
            chunk = self.llrs[start:start + symbols * qm]
            start += symbols * qm
            out.append({"job": self.tag, "symbols": symbols, "count": symbols * qm,
                        "llr": pack_llrs(chunk), "last": int(index == len(self.symbols) - 1)})
        return out


TAG_FIELDS = ("job", "cls", "punct", "kind", "qm", "sch_last", "last")


class Bench:
    def __init__(self, dut, salt, gap=0.3, stall=0.3, tag_gap=None, mix=0.5):
        self.dut = dut
        self.draw = rng(salt)
        self.mix = mix
        self.slots = SlotTable(dut)
        fields = {"job": "in_job", "symbols": "in_symbols", "count": "in_count", "llr": "in_llr",
                  "last": "in_last"}
        self.source = FlatSource(dut, "in_valid", "in_ready", fields, self.draw, gap)
        tag_fields = {name: f"tag_{name}" for name in TAG_FIELDS}
        self.tag_source = FlatSource(dut, "tag_valid", "tag_ready", tag_fields, self.draw,
                                     gap if tag_gap is None else tag_gap)
        out_fields = {"job": "out_job", "count": "out_count", "llr": "out_llr", "last": "out_last",
                      "symbols": "out_symbols"}
        out_fields.update({f"tag_{name}": f"out_tag_{name}" for name in TAG_FIELDS})
        self.sink = FlatSink(dut, "out_valid", "out_ready", out_fields, self.draw, stall)
        self.number = 0

    async def start(self, cycles=3_000_000):
        start_clock(self.dut.clk, reset_n=self.dut.rst_n)
        self.slots.idle()
        self.source.idle()
        self.tag_source.idle()
        self.dut.out_ready.value = 0
        await reset(self.dut.clk, self.dut.rst_n)
        Watchdog(self.dut.clk, cycles).start()
        ProgressCheck(self.dut.clk, handshakes(self.dut, "in_", "tag_", "out_"), PROGRESS_LIMIT,
                      log=self.dut._log).start()
        self.sink.start()

    def descriptor(self, **change):
        draw = self.draw
        values = dict(tbs=1000, n_re=draw.randint(1, 400), bg2=1, zc=104, iter_max=4,
                      mod=draw.randint(1, 4), layers_minus_1=draw.getrandbits(1),
                      rnti=draw.getrandbits(16), n_id=draw.getrandbits(10))
        values.update(change)
        return P.Descriptor(**values)

    def jobs(self, descs, rejected=(), offsets=None, mix=None, qm=None):
        out = []
        for position, desc in enumerate(descs):
            offset = offsets[position] if offsets else 0
            out.append(Job(self.number, desc, self.draw, position in rejected, offset,
                           self.mix if mix is None else mix, qm))
            self.number += 1
        return out

    async def run(self, descs, rejected=(), offsets=None, mix=None, qm=None):
        """Send the jobs in tag order and check every output beat."""
        jobs = self.jobs(descs, rejected, offsets, mix, qm)
        self.sink.beats.clear()
        feeder = cocotb.start_soon(self._feed(jobs))
        tagger = cocotb.start_soon(self.tag_source.send(
            [t for job in jobs if not job.rejected for t in job.tags]))
        await self._check(jobs)
        await feeder
        await tagger

    async def _feed(self, jobs):
        for job in jobs:
            while self.slots.busy(job.number):
                await FallingEdge(self.dut.clk)
            await self.slots.load(job.number, self.slot_word(job))
            if job.rejected:
                continue
            await self.source.send(job.beats())

    def slot_word(self, job):
        word = job.word()
        if job.rejected and not job.params.param_err:
            word |= 1 << self._bit("no_record")
        return word

    def _bit(self, name):
        layout, _ = P.struct_layout("job_param_t", P_BUILD)
        return next(lsb for field, lsb, _ in layout if field == name)

    async def _check(self, jobs):
        for job in jobs:
            if job.rejected:
                self.slots.free(job.number)
                continue
            beats = len(job.symbols)
            qm = job.qm
            seen = []
            while len(seen) < beats:
                if self.sink.beats:
                    seen.append(self.sink.beats.pop(0))
                else:
                    await FallingEdge(self.dut.clk)
            values = []
            for index, beat in enumerate(seen):
                assert beat["job"] == job.tag, f"job tag {beat['job']} for {job.tag}"
                assert beat["count"] == job.symbols[index] * qm
                assert beat["symbols"] == job.symbols[index]
                assert beat["last"] == int(index == beats - 1), f"last flag at beat {index}"
                for name in TAG_FIELDS:
                    assert beat[f"tag_{name}"] == job.tags[index][name], (
                        f"job {job.number} beat {index}: tag {name} {beat[f'tag_{name}']}, "
                        f"sent {job.tags[index][name]}")
                values.extend(unpack_llrs(beat["llr"], job.symbols[index] * qm))
            values = np.array(values)
            wrong = np.flatnonzero(values != job.expected)
            assert not len(wrong), (
                f"job {job.number} ({job.params.desc.rnti:#x}, {job.params.desc.n_id}, "
                f"offset {job.offset:#x}), "
                f"{len(wrong)} LLRs differ, first at {wrong[0]}: expected "
                f"{job.expected[wrong[0]]}, seen {values[wrong[0]]}")
            self.slots.free(job.number)


@cocotb.test()
async def random_jobs_with_backpressure(dut):
    """Every count and random scrambling identities, with gaps and backpressure."""
    bench = Bench(dut, 1)
    await bench.start()
    descs = [bench.descriptor(mod=mod, two_layers=layers)
             for mod in (1, 2, 3, 4) for layers in (0, 1)]
    descs += [bench.descriptor() for _ in range(16)]
    descs += [bench.descriptor(rnti=0, n_id=0), bench.descriptor(rnti=0xFFFF, n_id=1023),
              bench.descriptor(rnti=0x8000, n_id=1), bench.descriptor(n_re=1)]
    offsets = [bench.draw.choice((0, bench.draw.randint(1, 50_000))) for _ in descs]
    await bench.run(descs, offsets=offsets)


@cocotb.test()
async def three_and_four_layers(dut):
    """Beats of two and one symbols with three layers, two and two with four, at every modulation."""
    bench = Bench(dut, 8)
    await bench.start()
    descs = [bench.descriptor(mod=mod, layers_minus_1=layers - 1)
             for mod in (1, 2, 3, 4) for layers in (3, 4)]
    descs += [bench.descriptor(layers_minus_1=bench.draw.randint(0, 3)) for _ in range(8)]
    offsets = [bench.draw.choice((0, bench.draw.randint(1, 50_000))) for _ in descs]
    await bench.run(descs, offsets=offsets)


@cocotb.test()
async def rejected_tags_are_left_out(dut):
    """Tags of rejected or skipped jobs are passed over in the input."""
    bench = Bench(dut, 2)
    await bench.start()
    descs = [bench.descriptor() for _ in range(6)]
    descs[1] = bench.descriptor(mod=0)
    assert P.derive(descs[1]).param_err
    await bench.run(descs, rejected={1, 4})


@cocotb.test()
async def long_job_far_offsets(dut):
    """A job of 65,535 REs at 256-QAM on two layers, from an offset near the top,
    runs the sequence past 2^24 + 2^20 bits."""
    bench = Bench(dut, 3, gap=0.05, stall=0.05)
    await bench.start()
    long = bench.descriptor(n_re=65535, mod=4, two_layers=1, rnti=0x5A5A, n_id=0x2A5,
                            tbs=100_008, bg2=0, zc=384)
    short = bench.descriptor(n_re=20, rnti=0x5A5A, n_id=0x2A5)
    await bench.run([long, short], offsets=[OFFSET_MAX - 1000, OFFSET_MAX])
    assert bench.source.sent == 65535 + 20


@cocotb.test()
async def full_rate_without_stalls(dut):
    """With no gaps or backpressure one beat moves per cycle."""
    bench = Bench(dut, 4, gap=0.0, stall=0.0)
    await bench.start()
    begin = get_sim_time("ps")
    await bench.run([bench.descriptor(n_re=2000, mod=4, two_layers=1)], offsets=[0xABCDEF])
    cycles = (get_sim_time("ps") - begin) // 3125
    assert bench.source.sent == 2000
    assert cycles < 2000 + 40, f"2000 beats took {cycles} cycles"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-job drops it; the next job after the reset is exact."""
    bench = Bench(dut, 5)
    await bench.start()
    job = Job(0, bench.descriptor(n_re=300), bench.draw, offset=0x345678)
    await bench.slots.load(0, job.word())
    feeder = cocotb.start_soon(bench.source.send(job.beats()))
    tagger = cocotb.start_soon(bench.tag_source.send(job.tags))
    await ClockCycles(dut.clk, 137)
    feeder.cancel()
    tagger.cancel()
    bench.sink.stop()
    bench.source.idle()
    bench.tag_source.idle()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.slots.reset()
    await ReadOnly()
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert (int(dut.in_ready.value) == 0 and int(dut.tag_ready.value) == 0
            and int(dut.out_valid.value) == 0), "ports active in reset"
    await reset(dut.clk, dut.rst_n, cycles=2)
    bench.number = 0
    bench.sink.beats.clear()
    bench.sink.start()
    await bench.run([bench.descriptor(n_re=50), bench.descriptor(n_re=70)],
                    offsets=[0x345678, 0x9ABCDE])


def range_offsets(draw):
    """0, 1, small values, both sides of every power of two, the top and random."""
    offsets = [0, 1, 2, 3] + [draw.randint(4, 100) for _ in range(4)]
    for k in range(2, 24):
        offsets += [(1 << k) - 1, 1 << k, (1 << k) + 1]
    offsets += [OFFSET_MAX - 1, OFFSET_MAX]
    offsets += [draw.randint(0, OFFSET_MAX) for _ in range(12)]
    return offsets


@cocotb.test()
async def offsets_over_the_range(dut):
    """SCR_OFFSET across 0 to 2^24 - 1, short jobs, gaps and backpressure."""
    bench = Bench(dut, 6)
    await bench.start()
    offsets = range_offsets(bench.draw)
    identities = [(0xFFFF, 1023), (bench.draw.getrandbits(16), bench.draw.getrandbits(10))]
    descs = []
    for position in range(len(offsets)):
        rnti, n_id = identities[position % 2]
        descs.append(bench.descriptor(n_re=bench.draw.randint(1, 24), rnti=rnti, n_id=n_id))
    await bench.run(descs, offsets=offsets)


class StallCounter:
    """Counts cycles in which an input beat is offered and not taken."""

    def __init__(self, dut):
        self.dut = dut
        self.stalls = 0
        self.taken = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await ReadOnly()
            if int(self.dut.in_valid.value):
                if int(self.dut.in_ready.value):
                    self.taken += 1
                else:
                    self.stalls += 1
            await FallingEdge(self.dut.clk)

    def stop(self):
        self.task.cancel()


async def first_beat_wait(bench, job):
    """Load the job's slot and offer its first beat in the cycle the slot is
    seen ready; return the cycles the beat waits, after sending the rest."""
    dut = bench.dut
    beats = job.beats()
    tagger = cocotb.start_soon(bench.tag_source.send(job.tags))
    await bench.slots.load(job.number, job.word())
    for name, value in beats[0].items():
        bench.source.fields[name].value = value
    dut.in_valid.value = 1
    waited = 0
    await ReadOnly()
    while not int(dut.in_ready.value):
        waited += 1
        await FallingEdge(dut.clk)
        await ReadOnly()
    await bench.source.send(beats[1:])
    await tagger
    return waited


@cocotb.test()
async def back_to_back_at_full_rate(dut):
    """Jobs of one to five beats with their own offsets, some rejected, run at
    one beat per cycle once they are set up; a job set up as its first beat
    arrives waits exactly the stated jump time, and one cycle more behind a
    passed-over tag."""
    bench = Bench(dut, 7, gap=0.0, stall=0.0)
    await bench.start()
    draw = bench.draw
    identities = [(draw.getrandbits(16), draw.getrandbits(10)) for _ in range(2)]
    for round_index in range(3):
        descs = []
        for _ in range(8):
            rnti, n_id = draw.choice(identities)
            descs.append(bench.descriptor(n_re=draw.choice((1, 1, 2, 3, 5)), rnti=rnti, n_id=n_id))
        offsets = [draw.choice((0, 1, OFFSET_MAX, draw.randint(0, OFFSET_MAX))) for _ in descs]
        rejected = {2, 5} if round_index == 1 else set()
        jobs = bench.jobs(descs, rejected, offsets)
        for job in jobs:
            await bench.slots.load(job.number, bench.slot_word(job))
        await ClockCycles(dut.clk, JUMP_CYCLES + 4)
        counter = StallCounter(dut)
        beats = [beat for job in jobs if not job.rejected for beat in job.beats()]
        tags = [tag for job in jobs if not job.rejected for tag in job.tags]
        tagger = cocotb.start_soon(bench.tag_source.send(tags))
        feeder = cocotb.start_soon(bench.source.send(beats))
        await bench._check(jobs)
        await feeder
        await tagger
        counter.stop()
        assert counter.taken == len(beats), f"round {round_index}: {counter.taken} of {len(beats)}"
        assert counter.stalls == 0, f"round {round_index}: {counter.stalls} stall cycles"

    rnti, n_id = identities[0]
    job = bench.jobs([bench.descriptor(n_re=4, rnti=rnti, n_id=n_id)],
                     offsets=[draw.randint(0, OFFSET_MAX)])[0]
    checker = cocotb.start_soon(bench._check([job]))
    waited = await first_beat_wait(bench, job)
    await checker
    assert waited == JUMP_CYCLES, f"first beat waited {waited} cycles, {JUMP_CYCLES} stated"

    # The next tag is never made ready, as if its job had been rejected and
    # retired unseen; the walk moves to the waiting beat's tag.
    bench.number += 1
    job = bench.jobs([bench.descriptor(n_re=4, rnti=rnti, n_id=n_id)],
                     offsets=[draw.randint(0, OFFSET_MAX)])[0]
    checker = cocotb.start_soon(bench._check([job]))
    waited = await first_beat_wait(bench, job)
    await checker
    assert waited == JUMP_CYCLES + 1, f"first beat waited {waited} cycles behind a passed-over tag"


@cocotb.test()
async def placeholders_by_kind(dut):
    """Every RE given a UCI class, kinds 1 and 2 at every modulation and layer
    count, with punctured REs taking ACK's kind."""
    bench = Bench(dut, 9, mix=1.0)
    await bench.start()
    descs = [bench.descriptor(mod=mod, layers_minus_1=layers - 1, n_re=bench.draw.randint(1, 120))
             for mod in (1, 2, 3, 4) for layers in (1, 2, 3, 4)]
    # offsets far up the sequence are covered above and cost the model seconds each
    offsets = [bench.draw.choice((0, bench.draw.randint(1, 50_000))) for _ in descs]
    jobs_before = bench.number
    await bench.run(descs, offsets=offsets)
    assert bench.number == jobs_before + len(descs)


@cocotb.test()
async def tags_early_and_late(dut):
    """Tags far ahead of their beats, then beats far ahead of their tags, and
    jobs without UCI whose tags are all SCH with kind 0."""
    bench = Bench(dut, 10, stall=0.2)
    await bench.start()
    for gap, tag_gap in ((0.8, 0.0), (0.0, 0.8)):
        bench.source.gap = gap
        bench.tag_source.gap = tag_gap
        descs = [bench.descriptor(n_re=bench.draw.randint(1, 60)) for _ in range(10)]
        await bench.run(descs, mix=0.6)
    bench.source.gap = bench.tag_source.gap = 0.3
    await bench.run([bench.descriptor() for _ in range(4)], mix=0.0)


@cocotb.test()
async def pi2_bpsk_one_llr_per_symbol(dut):
    """One LLR per symbol on one layer, flipped by its own sequence bit at even
    and odd offsets, with no placeholder for either UCI kind."""
    bench = Bench(dut, 11, mix=0.8)
    await bench.start()
    descs = [bench.descriptor(mod=1, layers_minus_1=0, n_re=bench.draw.randint(1, 300))
             for _ in range(10)]
    offsets = [0, 1] + [bench.draw.randint(1, 50_000) for _ in descs[2:]]
    jobs_before = bench.number
    await bench.run(descs, offsets=offsets, qm=1)
    assert bench.number == jobs_before + len(descs)

    # the same stream beside jobs of two LLRs and more per symbol
    descs = [bench.descriptor(mod=1, layers_minus_1=0, n_re=bench.draw.randint(1, 80))
             for _ in range(4)]
    await bench.run(descs[:2], qm=1)
    await bench.run(descs[2:])
