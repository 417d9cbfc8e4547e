# =============================================================================
# test_uci_demux.py : UL-SCH and UCI routing, puncturing and rate
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import FlatSink, FlatSource, job_tag
from tb.watchdog import ProgressCheck, Watchdog, handshakes

PROGRESS_LIMIT = 2_000

SCH, ACK, CSI1, CSI2 = 0, 1, 2, 3
TAG_FIELDS = ("job", "cls", "punct", "kind", "qm", "sch_last", "last")
BEAT_FIELDS = ("job", "symbols", "count", "llr", "last")


def pack_llrs(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * lane)
    return word


def lanes(word, count):
    return word & ((1 << (8 * count)) - 1)


class Job:
    """Tagged beats of one job and the two streams the specification gives.

    REs are drawn in class runs. A punctured RE is UL-SCH or CSI part 2 and
    sends its LLRs to HARQ-ACK and as many zeros to its own class. Towards the
    UCI writer a punctured UL-SCH RE is a HARQ-ACK beat and a punctured CSI
    part 2 RE one CSI part 2 beat with the puncture flag.
    """

    def __init__(self, number, draw, n_re=None, layers=None, qm=None, punct_share=0.2,
                 uci_share=0.5):
        self.number = number
        self.tag = job_tag(number)
        self.layers = layers or draw.randint(1, 4)
        self.qm = qm or draw.choice((2, 4, 6, 8))
        n_re = n_re or draw.randint(1, 80)
        pattern = {1: (1,), 2: (2,), 3: (2, 1), 4: (2, 2)}[self.layers]
        self.kinds = {ACK: draw.randint(0, 2), CSI1: draw.randint(0, 2), CSI2: draw.randint(0, 2)}
        classes = []
        run = []
        for _ in range(n_re):
            if not run:
                cls = draw.choice((ACK, CSI1, CSI2)) if draw.random() < uci_share else SCH
                run = [cls] * draw.randint(1, 5)
            cls = run.pop()
            punct = cls in (SCH, CSI2) and draw.random() < punct_share
            classes.append((cls, punct))
        # every job carries UL-SCH
        if not any(cls == SCH for cls, _ in classes):
            classes[draw.randrange(n_re)] = (SCH, False)
        self.items = []
        for cls, punct in classes:
            for symbols in pattern:
                count = symbols * self.qm
                llr = pack_llrs(draw.randint(-127, 127) for _ in range(count))
                kind = self.kinds[ACK] if punct else self.kinds.get(cls, 0)
                tag = {"job": self.tag, "cls": cls, "punct": int(punct), "kind": kind,
                       "qm": self.qm, "sch_last": 0, "last": 0}
                beat = {"job": self.tag, "symbols": symbols, "count": count, "llr": llr, "last": 0}
                self.items.append((tag, beat))
        self.items[-1][0]["last"] = 1
        self.items[-1][1]["last"] = 1
        last_sch = max(index for index, (tag, _) in enumerate(self.items) if tag["cls"] == SCH)
        self.items[last_sch][0]["sch_last"] = 1
        self.expected()

    def expected(self):
        self.sch = []
        self.uci = []
        self.punct_csi2 = 0
        for tag, beat in self.items:
            cls, punct, count = tag["cls"], tag["punct"], beat["count"]
            if cls == SCH:
                self.sch.append({"job": self.tag, "symbols": beat["symbols"], "count": count,
                                 "llr": 0 if punct else beat["llr"], "last": tag["sch_last"]})
            # a punctured CSI part 2 beat leaves once, flagged, and the writer
            # adds its zeros to CSI part 2
            if punct and cls == SCH:
                self.uci.append({"job": self.tag, "cls": ACK, "punct": 0, "count": count,
                                 "llr": beat["llr"]})
            elif punct:
                self.uci.append({"job": self.tag, "cls": CSI2, "punct": 1, "count": count,
                                 "llr": beat["llr"]})
                self.punct_csi2 += 1
            elif cls != SCH:
                self.uci.append({"job": self.tag, "cls": cls, "punct": 0, "count": count,
                                 "llr": beat["llr"]})

    def beats(self):
        out = []
        for tag, beat in self.items:
            flat = {f"tag_{name}": value for name, value in tag.items()}
            flat.update(beat)
            out.append(flat)
        return out


class Bench:
    def __init__(self, dut, salt, gap=0.3, sch_stall=0.3, uci_stall=0.3):
        self.dut = dut
        self.draw = rng(salt)
        fields = {f"tag_{name}": f"in_tag_{name}" for name in TAG_FIELDS}
        fields.update({name: f"in_{name}" for name in BEAT_FIELDS})
        self.source = FlatSource(dut, "in_valid", "in_ready", fields, self.draw, gap)
        self.sch = FlatSink(dut, "sch_valid", "sch_ready",
                            {name: f"sch_{name}" for name in BEAT_FIELDS}, self.draw, sch_stall)
        self.uci = FlatSink(dut, "uci_valid", "uci_ready",
                            {name: f"uci_{name}" for name in ("job", "cls", "punct", "count", "llr")},
                            self.draw, uci_stall)
        self.number = 0

    async def start(self, cycles=2_000_000):
        start_clock(self.dut.clk, reset_n=self.dut.rst_n)
        self.source.idle()
        self.dut.sch_ready.value = 0
        self.dut.uci_ready.value = 0
        await reset(self.dut.clk, self.dut.rst_n)
        Watchdog(self.dut.clk, cycles).start()
        ProgressCheck(self.dut.clk, handshakes(self.dut, "in_", "sch_", "uci_"), PROGRESS_LIMIT,
                      log=self.dut._log).start()
        self.sch.start()
        self.uci.start()

    def jobs(self, count, **options):
        out = []
        for _ in range(count):
            out.append(Job(self.number, self.draw, **options))
            self.number += 1
        return out

    async def run(self, jobs):
        self.sch.beats.clear()
        self.uci.beats.clear()
        await self.source.send([beat for job in jobs for beat in job.beats()])
        sch = [beat for job in jobs for beat in job.sch]
        uci = [beat for job in jobs for beat in job.uci]
        for _ in range(200):
            if len(self.sch.beats) >= len(sch) and len(self.uci.beats) >= len(uci):
                break
            await FallingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 4)
        compare("UL-SCH", self.sch.beats, sch)
        compare("UCI", self.uci.beats, uci)


def compare(name, seen, expected):
    assert len(seen) == len(expected), f"{name}: {len(seen)} beats, {len(expected)} expected"
    for index, (got, want) in enumerate(zip(seen, expected)):
        got = dict(got)
        got["llr"] = lanes(got["llr"], want["count"])
        assert got == want, f"{name} beat {index}: {got}, expected {want}"


@cocotb.test()
async def random_with_backpressure(dut):
    """Class runs, punctured UL-SCH and CSI part 2 REs, one to four layers,
    random gaps and independent backpressure on both outputs."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.run(bench.jobs(24))
    for stalls in ((0.8, 0.0), (0.0, 0.8)):
        bench.sch.stall, bench.uci.stall = stalls
        await bench.run(bench.jobs(8))


@cocotb.test()
async def only_sch_and_only_uci(dut):
    """Jobs without UCI pass whole to the CB splitter side, and a run of UCI
    beats moves while the UL-SCH output is held."""
    bench = Bench(dut, 2)
    await bench.start()
    await bench.run(bench.jobs(6, uci_share=0.0, punct_share=0.0))
    job = Job(bench.number, bench.draw, n_re=60, layers=2, qm=8, uci_share=1.0, punct_share=0.0)
    bench.number += 1
    # every RE but one is UCI, so all of them pass with UL-SCH held
    sch_index = next(index for index, (tag, _) in enumerate(job.items) if tag["cls"] == SCH)
    tag, beat = job.items.pop(sch_index)
    job.items.append((tag, beat))
    for item_tag, item_beat in job.items:
        item_tag["last"] = item_tag["sch_last"] = 0
        item_beat["last"] = 0
    job.items[-1][0]["last"] = job.items[-1][0]["sch_last"] = 1
    job.items[-1][1]["last"] = 1
    job.expected()
    bench.sch.stop()
    bench.source.gap = 0.0
    bench.uci.stall = 0.0
    bench.sch.beats.clear()
    bench.uci.beats.clear()
    beats = job.beats()
    sender = cocotb.start_soon(bench.source.send(beats))
    await ClockCycles(dut.clk, len(beats) + 20)
    assert len(bench.uci.beats) == len(job.uci), "UCI beats held behind a blocked UL-SCH output"
    assert not bench.sch.beats
    bench.sch.start()
    await sender
    await ClockCycles(dut.clk, 8)
    compare("UL-SCH", bench.sch.beats, job.sch)
    compare("UCI", bench.uci.beats, job.uci)


@cocotb.test()
async def one_beat_per_cycle(dut):
    """Without gaps or backpressure a beat is taken every cycle, a punctured
    CSI part 2 beat included, and each punctured one in the cycle it is offered."""
    bench = Bench(dut, 3, gap=0.0, sch_stall=0.0, uci_stall=0.0)
    await bench.start()
    jobs = bench.jobs(12, punct_share=0.3)
    beats = sum(len(job.items) for job in jobs)
    punctured = sum(job.punct_csi2 for job in jobs)
    assert punctured > 0
    stalls = 0
    taken = 0
    punct_taken = 0

    async def count():
        nonlocal stalls, taken, punct_taken
        while True:
            await ReadOnly()
            if int(dut.in_valid.value):
                if int(dut.in_ready.value):
                    taken += 1
                    if int(dut.in_tag_punct.value) and int(dut.in_tag_cls.value) == CSI2:
                        punct_taken += 1
                else:
                    stalls += 1
            await FallingEdge(dut.clk)

    counter = cocotb.start_soon(count())
    await bench.run(jobs)
    counter.cancel()
    assert taken == beats
    assert punct_taken == punctured
    assert stalls == 0, f"{stalls} stall cycles with {punctured} punctured CSI part 2 beats"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-job empties both outputs; the jobs after it are exact."""
    bench = Bench(dut, 4)
    await bench.start()
    jobs = bench.jobs(3)
    sender = cocotb.start_soon(bench.source.send([b for job in jobs for b in job.beats()]))
    await ClockCycles(dut.clk, 60)
    sender.cancel()
    bench.sch.stop()
    bench.uci.stop()
    bench.source.idle()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.in_ready.value), "input ready in reset"
    assert not int(dut.sch_valid.value) and not int(dut.uci_valid.value), "output valid in reset"
    await reset(dut.clk, dut.rst_n, cycles=2)
    bench.sch.start()
    bench.uci.start()
    await bench.run(bench.jobs(6))


@cocotb.test()
async def one_llr_per_symbol(dut):
    """pi/2-BPSK: one-layer jobs of one LLR a beat, punctured REs included,
    between jobs of two LLRs and more a symbol."""
    bench = Bench(dut, 6)
    await bench.start()
    jobs = bench.jobs(10, layers=1, qm=1)
    jobs += bench.jobs(2)
    jobs += bench.jobs(4, layers=1, qm=1, uci_share=0.9, punct_share=0.4)
    await bench.run(jobs)
