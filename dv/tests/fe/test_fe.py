# =============================================================================
# test_fe.py : front-end chain from stream input to CB beats
# =============================================================================

import logging

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from py3gpp.nrSymbolModulate import nrSymbolModulate

from alm_model import params as P
from alm_model import uci as U
from alm_model.frontend import (SAMPLE_ONE, Beat, beats_per_re, front_end, front_end_llrs,
                                layer_demap, soft_demap)
from tb.axi import StreamSource
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.slots import FlatSink, SlotTable, job_tag
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000

P_BUILD = 384
LANES = 16
FLAG_SHORT = 1 << 2
FLAG_LONG = 1 << 3
MODULATIONS = {1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}
OUT_FIELDS = {"job": "cb_job", "cb": "cb_cb", "symbols": "cb_symbols",
              "symbol_index": "cb_symbol_index", "llr": "cb_llr", "first": "cb_first",
              "last": "cb_last", "skip": "cb_skip"}
UCI_FIELDS = {"job": "uci_job", "cls": "uci_cls", "punct": "uci_punct", "count": "uci_count",
              "llr": "uci_llr"}
UCI_CLASSES = (U.ACK, U.CSI1, U.CSI2)
SYM_FIELDS = {"job": "sym_job", "count": "sym_count", "scale": "sym_scale", "pad": "sym_pad",
              "last": "sym_last"}
SOFT_FIELDS = {"job": "soft_job", "count": "soft_count", "llr": "soft_lanes", "last": "soft_last"}


def unpack_llrs(word):
    raw = np.frombuffer(int(word).to_bytes(LANES, "little"), dtype=np.int8)
    return raw.astype(np.int64)


class Monitor:
    """Records every beat taken on a valid/ready port that the bench only watches."""

    def __init__(self, dut, valid, ready, fields):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, signal) for name, signal in fields.items()}
        self.beats = []

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.valid.value) and int(self.ready.value):
                self.beats.append({name: int(s.value) for name, s in self.fields.items()})

    def start(self):
        cocotb.start_soon(self._run())
        return self

    def take(self, count):
        taken, self.beats = self.beats[:count], self.beats[count:]
        return taken


class Job:
    """One TB: its parameters, its packet, and the model's CB beats.

    sent gives the packet length in REs and sent_beats in beats; with three
    or four layers an RE is two beats.
    """

    def __init__(self, number, desc, draw, clip=127, sent=None, sent_beats=None, noise=600.0,
                 zero_scale_layer=None, rejected=False, aborted=False):
        self.number = number
        self.tag = job_tag(number)
        self.params = P.derive(desc, llr_clip=clip, p=P_BUILD)
        self.rejected = rejected or bool(self.params.param_err)
        if not rejected:
            assert not self.params.param_err, self.params.errors
        self.aborted = aborted
        per_re = beats_per_re(desc.layers)
        full = desc.n_re * per_re
        if sent_beats is None:
            sent_beats = full if sent is None else sent * per_re
        self.beats = self.make_beats(desc, sent_beats, draw, noise, zero_scale_layer)
        self.short = sent_beats < full
        self.long = sent_beats > full
        if not self.rejected:
            if isinstance(self, BpskJob):
                self.result = self.build_result()
            else:
                self.result = front_end(self.beats, self.params)
        self.flags = 0

    @staticmethod
    def make_beats(desc, count, draw, noise, zero_scale_layer):
        """count beats of random points; halves past the layer count carry noise too."""
        symbols = count * 2
        mod = desc.mod if desc.mod in MODULATIONS else 1
        bits = np.array([draw.getrandbits(1) for _ in range(symbols * 2 * mod)])
        points = nrSymbolModulate(bits, MODULATIONS[mod]) * SAMPLE_ONE
        noisy = points + np.array([complex(draw.gauss(0, noise), draw.gauss(0, noise))
                                   for _ in range(symbols)])
        i = np.clip(np.round(noisy.real), -32768, 32767).astype(int)
        q = np.clip(np.round(noisy.imag), -32768, 32767).astype(int)
        for index in draw.sample(range(symbols), min(symbols, 4)):
            i[index] = draw.choice((-32768, 32767))
            q[index] = draw.choice((-32768, 32767, 0))
        per_re = beats_per_re(desc.layers)
        beats = []
        for n in range(count):
            scales = [draw.randint(0, 255), draw.randint(0, 255)]
            if zero_scale_layer is not None and zero_scale_layer // 2 == n % per_re:
                scales[zero_scale_layer % 2] = 0
            beats.append(Beat(int(i[2 * n]), int(q[2 * n]), int(i[2 * n + 1]), int(q[2 * n + 1]),
                              *scales))
        return beats

    def expected_symbol_beats(self):
        """Layer demapper beats: scale[1] is TUSER 15:8 except on the one-symbol
        second beat of three layers, and padding beats are zero and marked."""
        layers = self.params.layers
        per_re = beats_per_re(layers)
        total = self.params.desc.n_re * per_re
        out = []
        for k in range(total):
            second = per_re == 2 and k % 2 == 1
            count = 1 if layers == 1 or (layers == 3 and second) else 2
            if k < len(self.beats):
                beat = self.beats[k]
                scale1 = 0 if layers == 3 and second else beat.scale1
                scale = beat.scale0 | scale1 << 8
                pad = 0
            else:
                scale, pad = 0, 1
            out.append({"job": self.tag, "count": count, "scale": scale, "pad": pad,
                        "last": int(k == total - 1)})
        return out

    def word(self, no_record=False):
        values = P.job_param_fields(self.params)
        values["no_record"] = int(no_record)
        return P.pack_job_param(values, P_BUILD)

    def entry(self, no_record=False):
        """The job's UCI store entry, which job setup writes with its slot."""
        fields = U.uci_param_fields(self.params)
        if no_record:
            fields["reject"] = 1
        return P.pack_struct("uci_param_t", fields, P_BUILD)

    def expected_uci(self):
        """Descrambled LLRs of each UCI class, empty for a job without UCI."""
        return {cls: np.asarray(self.result.uci.get(cls, ()), dtype=np.int64)
                for cls in UCI_CLASSES}

    def expected_beats(self):
        """CB beats: every RE in one beat of one or two symbols, or in two beats of
        two and then one or two symbols."""
        params = self.params
        qm, layers = params.qm, params.layers
        pattern = {1: (1,), 2: (2,), 3: (2, 1), 4: (2, 2)}[layers]
        out = []
        for block in self.result.blocks:
            counts = list(pattern) * (len(block.llr) // (qm * layers))
            j = 0
            for index, symbols in enumerate(counts):
                lanes = np.zeros(LANES, dtype=np.int64)
                lanes[:qm * symbols] = block.llr[j * qm:(j + symbols) * qm]
                out.append({"job": self.tag, "cb": block.cb, "symbols": symbols,
                            "symbol_index": j, "llr": lanes, "first": int(index == 0),
                            "last": int(index == len(counts) - 1), "skip": int(self.aborted)})
                j += symbols
        return out


def bpsk_llrs(symbols, scr_offset, clip):
    """pi/2-BPSK LLRs computed here from the rule of the soft demapping section:
    symbol j is codeword symbol SCR_OFFSET + j, D = I + Q when that is even and
    Q - I when odd, then v = D * scale rounded by 4096 away from zero at half
    and clipped. A padded symbol gives zero."""
    out = []
    for j, symbol in enumerate(symbols):
        if symbol is None:
            out.append(0)
            continue
        i, q, scale = symbol
        d = q - i if (scr_offset + j) % 2 else i + q
        v = d * scale
        magnitude = min((abs(v) + 2048) // 4096, clip)
        out.append(magnitude if v > 0 else -magnitude)
    return np.array(out, dtype=np.int64)


class BpskJob(Job):
    """A transform-precoded pi/2-BPSK job on one layer (MOD = 0, Qm = 1).

    The bench has no deprecoder, so the REs reach the soft demapper as they are
    sent, and the model's LLRs are taken from its layer and soft demappers. The
    points are py3gpp's pi/2-BPSK, started at the parity of SCR_OFFSET, with the
    codeword bits kept to check the LLR signs.
    """

    def __init__(self, number, desc, draw, clip=127, sent=None, noise=300.0):
        assert desc.mod == 0 and desc.tp_en and desc.layers == 1 and not desc.uci_en
        self.scr_offset = desc.scr_offset
        super().__init__(number, desc, draw, clip=clip, sent=sent, noise=noise)

    def make_beats(self, desc, count, draw, noise, zero_scale_layer):
        offset = desc.scr_offset % 2
        self.bits = np.array([draw.getrandbits(1) for _ in range(count + offset)])
        points = nrSymbolModulate(self.bits, "pi/2-BPSK")[offset:] * SAMPLE_ONE
        self.bits = self.bits[offset:]
        noisy = points + np.array([complex(draw.gauss(0, noise), draw.gauss(0, noise))
                                   for _ in range(count)])
        i = np.clip(np.round(noisy.real), -32768, 32767).astype(int)
        q = np.clip(np.round(noisy.imag), -32768, 32767).astype(int)
        # the largest distance terms, +-65536 and +-65535
        self.extreme = set(draw.sample(range(count), min(count, 4)))
        for index in self.extreme:
            i[index] = draw.choice((-32768, 32767))
            q[index] = draw.choice((-32768, 32767))
        beats = []
        for n in range(count):
            scale = draw.choice((0, 255, draw.randint(1, 255)))
            gain = draw.randint(0, 255)
            beats.append(Beat(int(i[n]), int(q[n]), draw.randint(-99, 99), draw.randint(-99, 99),
                              scale, gain))
        return beats

    def build_result(self):
        """The model's LLRs, which must equal those of the rule computed here."""
        params = self.params
        symbols, short, long = layer_demap(self.beats, params.desc.n_re, 1)
        self.raw = soft_demap(symbols, 1, params.llr_clip, self.scr_offset)
        independent = bpsk_llrs(symbols, self.scr_offset, params.llr_clip)
        assert np.array_equal(self.raw, independent), "model and rule disagree on pi/2-BPSK"
        return front_end_llrs(self.raw, params, short, long)

    def expected_beats(self):
        out = []
        for block in self.result.blocks:
            for j, llr in enumerate(block.llr):
                lanes = np.zeros(LANES, dtype=np.int64)
                lanes[0] = llr
                out.append({"job": self.tag, "cb": block.cb, "symbols": 1, "symbol_index": j,
                            "llr": lanes, "first": int(j == 0),
                            "last": int(j == len(block.llr) - 1), "skip": int(self.aborted)})
        return out

    def compare_soft(self, seen):
        """Soft demapper beats: one LLR each, against the rule computed here, and
        against the sent bit wherever the point is clean and the scale not small."""
        errors = []
        for j, beat in enumerate(seen):
            lanes = unpack_llrs(beat["llr"])
            want = np.zeros(LANES, dtype=np.int64)
            want[0] = self.raw[j]
            if beat["count"] != 1 or not np.array_equal(lanes, want):
                errors.append(f"job {self.number} symbol {j}: count {beat['count']} LLR {lanes[0]}"
                              f" lanes {list(lanes[1:4])}, expected one LLR {self.raw[j]}")
            if len(errors) > 10:
                break
        for j in range(min(len(self.beats), len(seen))):
            if j in self.extreme or self.beats[j].scale0 < 16 or self.params.llr_clip == 0:
                continue
            if np.sign(self.raw[j]) != 1 - 2 * int(self.bits[j]):
                errors.append(f"job {self.number} symbol {j}: LLR {self.raw[j]} for bit {self.bits[j]}")
        return errors


class Bench:
    def __init__(self, dut, salt, gap=0.2, stall=0.2):
        self.dut = dut
        self.draw = rng(salt)
        self.gap = gap
        self.stall = stall
        self.slots = SlotTable(dut)
        self.number = 0
        self.jobs = {}
        self.ends = []

    async def start(self, cycles=2_000_000):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        logging.getLogger(f"cocotb.{dut._name}.s_axis").setLevel(logging.WARNING)
        self.slots.idle()
        dut.slot_uci.value = 0
        dut.cb_ready.value = 0
        dut.uci_ready.value = 0
        self.source = StreamSource(dut)
        if self.gap:
            self.source.stall(self.gap, salt=self.draw.randint(0, 10_000))
        self.sink = FlatSink(dut, "cb_valid", "cb_ready", OUT_FIELDS, self.draw, self.stall)
        self.uci_sink = FlatSink(dut, "uci_valid", "uci_ready", UCI_FIELDS, self.draw, self.stall)
        await reset(dut.clk, dut.rst_n)
        Watchdog(dut.clk, cycles).start()
        channels = handshakes(dut, "s_axis_t", "cb_", "uci_") + [dut.flag_valid]
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
        self.sink.start()
        self.uci_sink.start()
        self.sym_monitor = Monitor(dut, "sym_valid", "sym_ready", SYM_FIELDS).start()
        self.soft_monitor = Monitor(dut, "soft_valid", "soft_ready", SOFT_FIELDS).start()
        cocotb.start_soon(self._flags())
        cocotb.start_soon(self._packet_ends())

    async def _flags(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.flag_valid.value):
                job = self.jobs.get(int(dut.flag_job.value))
                assert job is not None, f"flags for unknown job {int(dut.flag_job.value)}"
                job.flags |= int(dut.flag_flags.value)

    async def _packet_ends(self):
        """Record every packet end, which must name a job whose slot is still set up."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.done_valid.value):
                tag = int(dut.done_job.value)
                job = self.jobs.get(tag)
                assert job is not None, f"packet end for unknown job {tag}"
                assert self.slots.busy(job.number), f"packet end for job {job.number} after its slot was freed"
                job.ended = getattr(job, "ended", 0) + 1
                self.ends.append(tag)

    async def _wait_packet_end(self, job):
        while not getattr(job, "ended", 0):
            await FallingEdge(self.dut.clk)

    async def load(self, job, no_record=False):
        """Write the job's slot and UCI store entry and mark the slot ready."""
        await FallingEdge(self.dut.clk)
        self.dut.slot_uci.value = job.entry(no_record)
        await self.slots.load(job.number, job.word(no_record))

    def job(self, desc, kind=None, **options):
        job = (kind or Job)(self.number, desc, self.draw, **options)
        self.jobs[job.tag] = job
        self.number += 1
        return job

    async def run(self, jobs, skipped=()):
        """Load each job's slot, send its packet, and check every CB beat."""
        feeder = cocotb.start_soon(self._feed(jobs, skipped))
        ends_before = len(self.ends)
        errors = []
        for job in jobs:
            # job control frees a rejected job's slot only at its packet end
            if job.rejected:
                await self._wait_packet_end(job)
                self.slots.free(job.number)
                continue
            expected = job.expected_beats()
            seen = []
            while len(seen) < len(expected):
                if self.sink.beats:
                    seen.append(self.sink.beats.pop(0))
                else:
                    await FallingEdge(self.dut.clk)
            errors += self.compare(job, expected, seen)
            errors += self.compare_symbols(job)
            errors += await self.compare_uci(job)
            await self._wait_packet_taken(job)
            await ClockCycles(self.dut.clk, 4)
            want = (FLAG_SHORT if job.short else 0) | (FLAG_LONG if job.long else 0)
            if job.flags & (FLAG_SHORT | FLAG_LONG) != want:
                errors.append(f"job {job.number}: flags {job.flags:#x}, expected {want:#x}")
            if getattr(job, "ended", 0) != 1:
                errors.append(f"job {job.number}: {getattr(job, 'ended', 0)} packet ends reported")
            self.slots.free(job.number)
            assert not errors, "\n".join(errors[:10])
        await feeder
        await ClockCycles(self.dut.clk, 20)
        assert not self.sink.beats, f"{len(self.sink.beats)} beats more than expected"
        assert not self.uci_sink.beats, f"{len(self.uci_sink.beats)} UCI beats more than expected"
        ends = self.ends[ends_before:]
        assert ends == [job.tag for job in jobs], f"packet ends {ends}, expected {[j.tag for j in jobs]}"

    async def _wait_packet_taken(self, job):
        while not getattr(job, "taken", False):
            await FallingEdge(self.dut.clk)

    async def _feed(self, jobs, skipped):
        for job in jobs:
            while self.slots.busy(job.number):
                await FallingEdge(self.dut.clk)
            # tags repeat every 16 jobs, so the tag is bound to the job at its slot load
            self.jobs[job.tag] = job
            await self.load(job, no_record=job.number in skipped)
            if job.aborted:
                self.slots.mark_abort(job.number)
            await self.source.send([b.tdata() for b in job.beats], [b.tuser() for b in job.beats])
            await self.source.wait()
            job.taken = True

    async def compare_uci(self, job, cycles=2_000):
        """Take the job's UCI beats, which lead the UCI output, and compare each
        class's LLRs in order with the model's."""
        expected = job.expected_uci()
        total = sum(len(v) for v in expected.values())
        seen = {cls: [] for cls in UCI_CLASSES}
        errors = []
        taken = 0
        for _ in range(cycles):
            while self.uci_sink.beats and self.uci_sink.beats[0]["job"] == job.tag:
                beat = self.uci_sink.beats.pop(0)
                if beat["cls"] not in seen:
                    errors.append(f"job {job.number}: UCI beat of class {beat['cls']}")
                    continue
                lanes = unpack_llrs(beat["llr"])[:beat["count"]]
                # a punctured CSI part 2 beat carries HARQ-ACK LLRs and stands
                # for as many zeros of CSI part 2
                if beat["punct"]:
                    if beat["cls"] != U.CSI2:
                        errors.append(f"job {job.number}: punctured UCI beat of class {beat['cls']}")
                    seen[U.ACK].extend(lanes)
                    seen[U.CSI2].extend([0] * beat["count"])
                    taken += 2 * beat["count"]
                else:
                    seen[beat["cls"]].extend(lanes)
                    taken += beat["count"]
            if taken >= total:
                break
            await FallingEdge(self.dut.clk)
        for cls in UCI_CLASSES:
            got = np.asarray(seen[cls], dtype=np.int64)
            want = expected[cls]
            if len(got) != len(want):
                errors.append(f"job {job.number} UCI class {cls}: {len(got)} LLRs, "
                              f"expected {len(want)}")
            elif not np.array_equal(got, want):
                bad = np.flatnonzero(got != want)[0]
                errors.append(f"job {job.number} UCI class {cls}: LLR {bad} expected "
                              f"{want[bad]}, seen {got[bad]}")
        return errors

    def compare_symbols(self, job):
        """The job's layer demapper beats, and for pi/2-BPSK its soft demapper beats."""
        errors = []
        expected = job.expected_symbol_beats()
        seen = self.sym_monitor.take(len(expected))
        if len(seen) != len(expected):
            return [f"job {job.number}: {len(seen)} symbol beats, expected {len(expected)}"]
        for index, (want, got) in enumerate(zip(expected, seen)):
            for name in want:
                if got[name] != want[name]:
                    errors.append(f"job {job.number} symbol beat {index}: {name} expected "
                                  f"{want[name]:#x}, seen {got[name]:#x}")
            if len(errors) > 10:
                return errors
        soft = self.soft_monitor.take(len(expected))
        if isinstance(job, BpskJob):
            errors += job.compare_soft(soft)
        return errors

    def compare(self, job, expected, seen):
        errors = []
        for index, (want, got) in enumerate(zip(expected, seen)):
            where = f"job {job.number} CB {want['cb']} beat {index}"
            for name in ("job", "cb", "symbols", "symbol_index", "first", "last", "skip"):
                if got[name] != want[name]:
                    errors.append(f"{where}: {name} expected {want[name]}, seen {got[name]}")
            if job.aborted:
                continue
            lanes = unpack_llrs(got["llr"])
            if not np.array_equal(lanes, want["llr"]):
                bad = np.flatnonzero(lanes != want["llr"])[0]
                errors.append(f"{where}: lane {bad} expected {want['llr'][bad]}, seen {lanes[bad]}")
            if len(errors) > 10:
                break
        return errors


def small_descriptor(draw, **change):
    values = dict(tbs=1000, bg2=1, zc=104, iter_max=4, mod=draw.randint(1, 4),
                  layers_minus_1=draw.getrandbits(1), n_re=draw.randint(1, 300),
                  rnti=draw.getrandbits(16), n_id=draw.getrandbits(10))
    values.update(change)
    return P.Descriptor(**values)


def uci_descriptor(draw, **change):
    """A valid UCI section of 4 to 14 symbols with front-loaded DMRS and
    sometimes a second DMRS symbol, each step's count drawn up to about a
    sixth of the data REs, and any ACK mode and kinds."""
    for _ in range(200):
        n_symb = draw.randint(4, 14)
        prbs = draw.randint(1, 4)
        dmrs = {draw.choice((0, 2))}
        if n_symb >= 8 and draw.random() < 0.5:
            dmrs.add(draw.randint(n_symb // 2 + 1, n_symb - 1))
        symbols = [(draw.choice((0, 6 * prbs)) if l in dmrs else 12 * prbs, int(l in dmrs))
                   for l in range(n_symb)]
        symbols += [(0, 0)] * (14 - n_symb)
        data = sum(res for res, flag in symbols if not flag)
        ack_mode = draw.randint(0, 2)
        q_ack = draw.randint(1, max(1, data // 8)) if ack_mode else 0
        values = dict(tbs=1000, bg2=1, zc=104, iter_max=4, mod=draw.randint(1, 4),
                      layers_minus_1=draw.randint(0, 3), n_re=sum(r for r, _ in symbols),
                      rnti=draw.getrandbits(16), n_id=draw.getrandbits(10),
                      scr_offset=draw.choice((0, draw.randint(1, 50_000))),
                      uci_en=1, fh=draw.getrandbits(1), n_symb=n_symb, symbols=symbols,
                      ack_mode=ack_mode, q_ack=q_ack,
                      q_rvd=q_ack + draw.randint(0, 4) if ack_mode == 1 else 0,
                      q_csi1=draw.randint(0, data // 6), q_csi2=draw.randint(0, data // 6),
                      ack_kind=draw.randint(0, 2) if ack_mode else 0,
                      csi1_kind=draw.randint(0, 2), csi2_kind=draw.randint(0, 2),
                      uci_addr=32 * draw.randint(0, 1000))
        values.update(change)
        desc = P.Descriptor(**values)
        if not P.derive(desc, p=P_BUILD).param_err:
            return desc
    raise AssertionError("no valid UCI section drawn")


def segmented_descriptor(draw, **change):
    # 8 CBs of graph 1 at Zc = 384
    values = dict(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, iter_max=4, mod=draw.randint(1, 4),
                  layers_minus_1=draw.getrandbits(1), n_re=draw.randint(8, 700),
                  rnti=draw.getrandbits(16), n_id=draw.getrandbits(10))
    values.update(change)
    return P.Descriptor(**values)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def every_modulation_and_layer_count(dut):
    """Every modulation on one and two layers, with gaps and backpressure."""
    bench = Bench(dut, 1)
    await bench.start()
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw, mod=mod, two_layers=layers))
            for mod in (1, 2, 3, 4) for layers in (0, 1)]
    await bench.run(jobs)


@cocotb.test()
async def segmented_blocks_with_two_sizes(dut):
    """Several CBs with E0 and E1, and a single RE per CB."""
    bench = Bench(dut, 2)
    await bench.start()
    draw = bench.draw
    descs = [segmented_descriptor(draw) for _ in range(4)]
    descs.append(segmented_descriptor(draw, n_re=P.derive(descs[0]).c))
    jobs = [bench.job(d) for d in descs]
    assert any(j.params.e0 != j.params.e1 for j in jobs)
    await bench.run(jobs)


@cocotb.test()
async def clip_levels_and_zero_scale(dut):
    """Clip levels 0, 1, 37 and 127, and one layer at scale zero."""
    bench = Bench(dut, 3)
    await bench.start()
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw, mod=4, two_layers=1), clip=clip, noise=100.0)
            for clip in (0, 1, 37, 127)]
    jobs.append(bench.job(small_descriptor(draw, two_layers=1), zero_scale_layer=1))
    jobs.append(bench.job(small_descriptor(draw, two_layers=1), zero_scale_layer=0))
    await bench.run(jobs)
    assert np.all(jobs[0].result.llrs == 0)


@cocotb.test()
async def short_and_long_packets(dut):
    """Short packets are padded with zero LLRs, long ones are cut at N_RE."""
    bench = Bench(dut, 4)
    await bench.start()
    draw = bench.draw
    jobs = []
    for sent in (1, 37, 300, 333):
        jobs.append(bench.job(segmented_descriptor(draw, n_re=300), sent=sent))
    jobs.append(bench.job(small_descriptor(draw, n_re=10), sent=1))
    await bench.run(jobs)


@cocotb.test()
async def rejected_skipped_and_aborted_jobs(dut):
    """A rejected or skipped job drops its packet; an aborted one marks every CB skipped."""
    bench = Bench(dut, 5)
    await bench.start()
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw)),
            bench.job(small_descriptor(draw, mod=0, n_re=50), rejected=True),
            bench.job(small_descriptor(draw)),
            bench.job(small_descriptor(draw, n_re=40), rejected=True),
            bench.job(segmented_descriptor(draw), aborted=True),
            bench.job(small_descriptor(draw))]
    assert jobs[1].params.param_err
    await bench.run(jobs, skipped={jobs[3].number})


@cocotb.test()
async def rejected_job_set_up_long_before_its_packet(dut):
    """A rejected job set up while a long packet ahead still comes is ended only when its own packet has been dropped.

    Job control may retire such a job at once, but holds its slot until this
    packet end, so the slot stays set up here until then.
    """
    bench = Bench(dut, 10)
    await bench.start()
    draw = bench.draw
    first = bench.job(segmented_descriptor(draw, n_re=200))
    rejected = bench.job(small_descriptor(draw, mod=0, n_re=50), rejected=True)
    last = bench.job(small_descriptor(draw, n_re=40))
    jobs = (first, rejected, last)
    assert rejected.params.param_err
    for job in jobs:
        await bench.load(job)

    async def feed():
        for job in jobs:
            await bench.source.send([b.tdata() for b in job.beats], [b.tuser() for b in job.beats])
            await bench.source.wait()
            job.taken = True

    feeder = cocotb.start_soon(feed())
    await ClockCycles(dut.clk, 40)
    assert not getattr(first, "taken", False)
    assert not getattr(rejected, "ended", 0), "rejected job ended before its packet came"
    await bench._wait_packet_end(rejected)
    assert getattr(first, "ended", 0) == 1, "rejected job ended before the packet ahead"
    bench.slots.free(rejected.number)

    expected = first.expected_beats() + last.expected_beats()
    for _ in range(20_000):
        if len(bench.sink.beats) >= len(expected) and getattr(last, "taken", False):
            break
        await FallingEdge(dut.clk)
    assert getattr(rejected, "taken", False), "packet of the rejected job not dropped"
    assert len(bench.sink.beats) >= len(expected), \
        f"{len(bench.sink.beats)} of {len(expected)} beats within 20,000 cycles"
    await ClockCycles(dut.clk, 20)
    seen = list(bench.sink.beats)
    count = len(first.expected_beats())
    errors = bench.compare(first, expected[:count], seen[:count])
    errors += bench.compare(last, expected[count:], seen[count:])
    assert len(seen) == len(expected), f"{len(seen)} beats, expected {len(expected)}"
    assert not errors, "\n".join(errors[:10])
    assert first.flags == 0 and last.flags == 0, "flags on full-length packets"
    assert bench.ends == [job.tag for job in jobs], f"packet ends {bench.ends}"
    await feeder


@cocotb.test()
async def many_jobs_around_the_slots(dut):
    """Twenty jobs run through every slot and both laps, with no gaps and full backpressure."""
    bench = Bench(dut, 6, gap=0.0, stall=0.0)
    await bench.start()
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw, n_re=draw.randint(1, 60))) for _ in range(20)]
    await bench.run(jobs)
    bench.sink.stall = 0.7
    jobs = [bench.job(segmented_descriptor(draw, n_re=draw.randint(8, 100))) for _ in range(4)]
    await bench.run(jobs)


@cocotb.test()
async def input_waits_for_setup(dut):
    """TREADY stays low until the packet's job is set up."""
    bench = Bench(dut, 7, gap=0.0, stall=0.0)
    await bench.start()
    job = bench.job(small_descriptor(bench.draw, n_re=20))
    await bench.source.send([b.tdata() for b in job.beats], [b.tuser() for b in job.beats])
    for _ in range(50):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert not (int(dut.s_axis_tready.value) and int(dut.s_axis_tvalid.value)), \
            "beat taken before its job was set up"
    await bench.load(job)
    await bench.source.wait()
    job.taken = True
    expected = job.expected_beats()
    for _ in range(2000):
        if len(bench.sink.beats) >= len(expected):
            break
        await FallingEdge(dut.clk)
    errors = bench.compare(job, expected, bench.sink.beats[:len(expected)])
    assert len(bench.sink.beats) == len(expected) and not errors, errors


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-packet; the stream source is reset with the block and the next job is exact."""
    bench = Bench(dut, 8)
    await bench.start()
    job = bench.job(segmented_descriptor(bench.draw, n_re=600))
    await bench.load(job)
    sender = cocotb.start_soon(bench.source.send([b.tdata() for b in job.beats],
                                                 [b.tuser() for b in job.beats]))
    await ClockCycles(dut.clk, 150)
    bench.sink.stop()
    bench.uci_sink.stop()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.slots.reset()
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.s_axis_tready.value) and not int(dut.cb_valid.value), "ports active in reset"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.uci_valid.value), "UCI output valid in reset"
    await reset(dut.clk, dut.rst_n, cycles=2)
    sender.cancel()
    bench.number = 0
    bench.jobs.clear()
    bench.ends.clear()
    bench.sink.beats.clear()
    bench.uci_sink.beats.clear()
    bench.sym_monitor.beats.clear()
    bench.soft_monitor.beats.clear()
    bench.sink.start()
    bench.uci_sink.start()
    await bench.run([bench.job(small_descriptor(bench.draw)), bench.job(uci_descriptor(bench.draw))])


@cocotb.test()
async def full_rate_at_256qam_on_two_layers(dut):
    """Without gaps or backpressure the chain takes one RE of 16 LLRs every cycle."""
    bench = Bench(dut, 9, gap=0.0, stall=0.0)
    await bench.start()
    counts = {"taken": 0, "stalled": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axis_tvalid.value):
                if int(dut.s_axis_tready.value):
                    counts["taken"] += 1
                elif counts["taken"]:
                    counts["stalled"] += 1

    watcher = cocotb.start_soon(watch())
    job = bench.job(segmented_descriptor(bench.draw, mod=4, two_layers=1, n_re=3000))
    await bench.run([job])
    watcher.cancel()
    dut._log.info("REs taken %d, stall cycles after the first %d", counts["taken"], counts["stalled"])
    assert counts["taken"] == 3000
    assert counts["stalled"] == 0, f"{counts['stalled']} stall cycles in a packet of 3000 REs"


# =============================================================================
# Three and four layers
# =============================================================================

# These runs take under 15,000 cycles each, so a hang ends well inside the
# wall-clock limit of the whole test even when an earlier case hung as well.
WATCHDOG_FOUR_LAYERS = 200_000


@cocotb.test()
async def every_modulation_on_three_and_four_layers(dut):
    """Every modulation on three and four layers, one CB and eight, with gaps and backpressure."""
    bench = Bench(dut, 11)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for mod in (1, 2, 3, 4):
        for layers in (3, 4):
            jobs.append(bench.job(small_descriptor(draw, mod=mod, layers_minus_1=layers - 1)))
            jobs.append(bench.job(segmented_descriptor(draw, mod=mod, layers_minus_1=layers - 1)))
    assert any(j.params.e0 != j.params.e1 for j in jobs if j.params.layers == 3)
    assert any(j.params.e0 != j.params.e1 for j in jobs if j.params.layers == 4)
    await bench.run(jobs)


@cocotb.test()
async def short_and_long_packets_on_three_and_four_layers(dut):
    """A TLAST on a first beat pads the rest of its RE; a first beat past N_RE is dropped."""
    bench = Bench(dut, 12)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for layers in (3, 4):
        for n_re in (1, 2, 300):
            for sent_beats in (2 * n_re - 1, 2 * n_re + 1, 2 * n_re + 2):
                make = small_descriptor if n_re < 8 else segmented_descriptor
                desc = make(draw, n_re=n_re, layers_minus_1=layers - 1)
                jobs.append(bench.job(desc, sent_beats=sent_beats))
        # inside the packet: on a first beat, on a second beat, and one beat
        for sent_beats in (75, 74, 1):
            jobs.append(bench.job(segmented_descriptor(draw, n_re=300, layers_minus_1=layers - 1),
                                  sent_beats=sent_beats))
    assert sum(j.short for j in jobs) == 12 and sum(j.long for j in jobs) == 12
    await bench.run(jobs)


@cocotb.test()
async def back_to_back_jobs_with_different_layer_counts(dut):
    """Jobs of one to four layers in turn, without gaps, then with heavy backpressure."""
    bench = Bench(dut, 13, gap=0.0, stall=0.0)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    order = [1, 3, 2, 4, 4, 3, 3, 1, 4, 2, 3, 1, 2, 4]
    jobs = [bench.job(small_descriptor(draw, n_re=draw.randint(1, 40), layers_minus_1=nl - 1))
            for nl in order]
    await bench.run(jobs)
    bench.sink.stall = 0.7
    jobs = [bench.job(segmented_descriptor(draw, n_re=draw.randint(8, 100), layers_minus_1=nl - 1))
            for nl in (3, 1, 4, 2)]
    await bench.run(jobs)


@cocotb.test()
async def zero_scale_on_layers_two_and_three(dut):
    """A layer of the second beat at scale zero gives zero LLRs for that layer only."""
    bench = Bench(dut, 14)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw, layers_minus_1=3), zero_scale_layer=2),
            bench.job(small_descriptor(draw, layers_minus_1=3), zero_scale_layer=3),
            bench.job(small_descriptor(draw, layers_minus_1=2), zero_scale_layer=2),
            bench.job(small_descriptor(draw, layers_minus_1=2), zero_scale_layer=0)]
    await bench.run(jobs)
    for job, layer in zip(jobs, (2, 3, 2, 0)):
        layers, qm = job.params.layers, job.params.qm
        llrs = job.result.llrs.reshape(-1, layers, qm)
        assert np.all(llrs[:, layer, :] == 0) and np.any(llrs != 0)


@cocotb.test()
async def rejected_and_aborted_jobs_on_four_layers(dut):
    """A rejected four-layer job drops both beats of every RE; an aborted one marks every CB."""
    bench = Bench(dut, 15)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = [bench.job(small_descriptor(draw, layers_minus_1=3)),
            bench.job(small_descriptor(draw, mod=0, n_re=50, layers_minus_1=3), rejected=True),
            bench.job(segmented_descriptor(draw, layers_minus_1=2), aborted=True),
            bench.job(small_descriptor(draw, n_re=30, layers_minus_1=3), rejected=True),
            bench.job(small_descriptor(draw, layers_minus_1=2))]
    await bench.run(jobs, skipped={jobs[3].number})


async def _full_rate(dut, salt, layers):
    bench = Bench(dut, salt, gap=0.0, stall=0.0)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    counts = {"taken": 0, "stalled": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axis_tvalid.value):
                if int(dut.s_axis_tready.value):
                    counts["taken"] += 1
                elif counts["taken"]:
                    counts["stalled"] += 1

    watcher = cocotb.start_soon(watch())
    job = bench.job(segmented_descriptor(bench.draw, mod=4, layers_minus_1=layers - 1, n_re=1500))
    await bench.run([job])
    watcher.cancel()
    dut._log.info("beats taken %d, stall cycles after the first %d", counts["taken"],
                  counts["stalled"])
    assert counts["taken"] == 3000
    assert counts["stalled"] == 0, f"{counts['stalled']} stall cycles in a packet of 3000 beats"


@cocotb.test()
async def full_rate_at_256qam_on_three_layers(dut):
    """Beats of two and one symbols alternate at one beat per cycle."""
    await _full_rate(dut, 16, 3)


@cocotb.test()
async def full_rate_at_256qam_on_four_layers(dut):
    """Two beats of two symbols per RE at one beat per cycle."""
    await _full_rate(dut, 17, 4)


# =============================================================================
# UCI on PUSCH
# =============================================================================

@cocotb.test()
async def uci_sections_with_and_without_hopping(dut):
    """Jobs with UCI on one to four layers at every modulation, between jobs
    without UCI: UL-SCH to the CB beats with zeros at punctured REs, and each
    UCI class with its placeholders, against the model."""
    bench = Bench(dut, 18)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for mod in (1, 2, 3, 4):
        for layers in (1, 2, 3, 4):
            jobs.append(bench.job(uci_descriptor(draw, mod=mod, layers_minus_1=layers - 1)))
        jobs.append(bench.job(small_descriptor(draw, n_re=draw.randint(1, 60))))
    uci_jobs = [job for job in jobs if job.params.desc.uci_en]
    assert any(job.params.uci.ack_mode == 1 and job.params.uci.q_ack for job in uci_jobs)
    assert any(job.params.desc.fh for job in uci_jobs)
    await bench.run(jobs)


@cocotb.test()
async def uci_short_packet_rejected_and_skipped(dut):
    """A short UCI packet gives zero LLRs in the padded UCI regions, and a
    rejected UCI job and a skipped one get no tags and drop their packets."""
    bench = Bench(dut, 19)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    short_desc = uci_descriptor(draw, layers_minus_1=1)
    rejected_desc = uci_descriptor(draw)
    rejected_desc.q_csi1 = rejected_desc.n_re + 1
    jobs = [bench.job(uci_descriptor(draw)),
            bench.job(short_desc, sent=short_desc.n_re // 2),
            bench.job(rejected_desc, rejected=True),
            bench.job(uci_descriptor(draw)),
            bench.job(uci_descriptor(draw), rejected=True),
            bench.job(uci_descriptor(draw))]
    assert jobs[2].params.param_err and jobs[1].short
    await bench.run(jobs, skipped={jobs[4].number})


# =============================================================================
# Transform precoding: pi/2-BPSK, padding marks and the symbol gain
# =============================================================================

def bpsk_descriptor(draw, make, mrb, symbols, scr_offset, **change):
    """A one-layer pi/2-BPSK job of whole DFT-s-OFDM symbols."""
    return make(draw, mod=0, layers_minus_1=0, n_re=12 * mrb * symbols, scr_offset=scr_offset,
                tp_en=1, tp_mrb=mrb, **change)


@cocotb.test()
async def pi2_bpsk_with_even_and_odd_offsets(dut):
    """pi/2-BPSK with even and odd SCR_OFFSET, one and eight CBs, every clip
    class, and jobs with an odd symbol count ahead, so the symbol parity must
    restart at every packet."""
    bench = Bench(dut, 20)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for scr_offset in (0, 1, 2, 3, 40_001, 0xFFFFFE, 0xFFFFFF):
        jobs.append(bench.job(bpsk_descriptor(draw, small_descriptor, draw.choice((1, 2, 5)),
                                              draw.randint(1, 4), scr_offset), kind=BpskJob))
        jobs.append(bench.job(small_descriptor(draw, n_re=2 * draw.randint(1, 20) + 1,
                                               layers_minus_1=draw.choice((0, 2)))))
    for mrb, clip in ((4, 127), (9, 37), (3, 1), (2, 0)):
        desc = bpsk_descriptor(draw, segmented_descriptor, mrb, 3, draw.getrandbits(24))
        jobs.append(bench.job(desc, kind=BpskJob, clip=clip))
    assert {job.scr_offset % 2 for job in jobs if isinstance(job, BpskJob)} == {0, 1}
    await bench.run(jobs)


@cocotb.test()
async def pi2_bpsk_back_to_back_without_gaps(dut):
    """pi/2-BPSK jobs between QPSK and 256-QAM jobs at one beat per cycle, then
    with heavy backpressure."""
    bench = Bench(dut, 21, gap=0.0, stall=0.0)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for n in range(6):
        jobs.append(bench.job(bpsk_descriptor(draw, small_descriptor, 1, draw.randint(1, 3),
                                              draw.getrandbits(24)), kind=BpskJob))
        jobs.append(bench.job(small_descriptor(draw, mod=(1, 4)[n % 2], n_re=draw.randint(1, 25),
                                               layers_minus_1=draw.randint(0, 3))))
    await bench.run(jobs)
    bench.sink.stall = 0.7
    jobs = [bench.job(bpsk_descriptor(draw, segmented_descriptor, 2, 4, scr_offset), kind=BpskJob)
            for scr_offset in (5, 6)]
    await bench.run(jobs)


@cocotb.test()
async def padding_marks_and_gain(dut):
    """Short packets on one to four layers mark their padding beats, inside a
    pi/2-BPSK symbol as well, and one-layer beats carry TUSER 15:8 as scale[1]."""
    bench = Bench(dut, 22)
    await bench.start(cycles=WATCHDOG_FOUR_LAYERS)
    draw = bench.draw
    jobs = []
    for sent in (1, 13, 24, 30):
        desc = bpsk_descriptor(draw, small_descriptor, 1, 3, draw.getrandbits(24))
        jobs.append(bench.job(desc, kind=BpskJob, sent=sent))
    jobs.append(bench.job(bpsk_descriptor(draw, small_descriptor, 1, 2, 7), kind=BpskJob, sent=25))
    for layers in (1, 2, 3, 4):
        n_re = draw.randint(4, 40)
        per_re = 2 if layers > 2 else 1
        for sent_beats in (per_re * n_re - 1, per_re * (n_re // 2), per_re * n_re + 1):
            desc = small_descriptor(draw, n_re=n_re, layers_minus_1=layers - 1)
            jobs.append(bench.job(desc, sent_beats=sent_beats))
    assert sum(job.short for job in jobs) == 12 and sum(job.long for job in jobs) == 5
    await bench.run(jobs)
    padded = [job for job in jobs if job.short]
    assert all(any(b["pad"] for b in job.expected_symbol_beats()) for job in padded)
