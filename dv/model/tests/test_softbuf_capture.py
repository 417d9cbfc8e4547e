# =============================================================================
# test_softbuf_capture.py : write-back capture and soft-buffer mirror offline
# =============================================================================

import sys
from pathlib import Path
from types import SimpleNamespace

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from alm_model import ratematch as R                       # noqa: E402
from alm_model.scenario import Layout, predict, tb_job     # noqa: E402
from alm_model.top import DecoderModel, SparseMemory       # noqa: E402
from tb.harq_capture import Burst, HarqCapture             # noqa: E402
from tb.softbuf_memory import SoftbufMirror                # noqa: E402

BEAT = 32


class Bench:
    """Block stand-in: an AXI memory, a model and the placement steps the mirror relies on."""

    def __init__(self):
        self.memory = SparseMemory()
        self.model = DecoderModel()
        self.layout = Layout()
        self.stale = True
        self.placed_hooks = []
        self.jobs = []

    def place(self, job, faults=None):
        job.number = len(self.jobs)
        job.desc.softbuf_addr = self.layout.softbuf(job.desc.ctx)
        job.result = predict(self.model, job.desc, job.beats, job.number, **(faults or {}))
        self.jobs.append(job)
        for hook in self.placed_hooks:
            hook(job)
        return job


def write_bursts(job, stop_after=None, junk=0xA5):
    """Bursts the block should issue for a job, with junk in unstrobed bytes."""
    images = dict(job.result.softbuf_writes + job.result.softbuf_cut)
    out = []
    for address, beats, end in HarqCapture.expected_writeback(job):
        base = next(a for a in images if a <= address < a + job.result.params.cb_stride)
        image = images[base]
        burst = Burst(address, length=beats)
        for beat in range(beats):
            offset = address - base + beat * BEAT
            data = image[offset:offset + BEAT]
            data += bytes([junk]) * (BEAT - len(data))
            burst.beats.append((data, R.beat_strobe(address + beat * BEAT, end)))
        out.append(burst)
    return out if stop_after is None else out[:stop_after]


def apply(memory, bursts):
    for burst in bursts:
        for beat, (data, strobe) in enumerate(burst.beats):
            for lane in range(BEAT):
                if strobe >> lane & 1:
                    memory.write(burst.address + beat * BEAT + lane, data[lane:lane + 1])


def job_pair(sb_fmt, shift, ctx=2):
    first = tb_job(800, bg2=1, zc=96, mod=1, rate=0.4, iter_max=4, ctx=ctx, seed=4, ndi=1)
    again = tb_job(800, bg2=1, zc=96, mod=1, rate=0.4, iter_max=4, ctx=ctx, seed=4, ndi=1,
                   rv=2, new_ctx=0, n_re=first.desc.n_re)
    for job in (first, again):
        job.desc.sb_fmt, job.desc.sb_shift = sb_fmt, shift
    return first, again


def captured(jobs):
    capture = HarqCapture(None)
    for job in jobs:
        capture.bursts += write_bursts(job)
    return capture


@pytest.mark.parametrize("sb_fmt", (0, 1, 2))
def test_capture_accepts_exact_bursts(sb_fmt):
    bench = Bench()
    jobs = [bench.place(job) for job in job_pair(sb_fmt, 1)]
    assert R.writeback_length(jobs[0].result.params, jobs[0].result.params.hw_new) % 32 \
        or sb_fmt != 1, "no partial beat in the 6-bit case"
    capture = captured(jobs)
    for job in jobs:
        capture.reads += [Burst(address, length=beats)
                          for address, beats in HarqCapture.expected_reads(job)]
    assert capture.check(jobs) == []
    reads = HarqCapture.expected_reads(jobs[1])
    params = jobs[1].result.params
    assert sum(beats for _, beats in reads) == params.c * R.writeback_beats(params, params.hw_old)


@pytest.mark.parametrize("sb_fmt", (1, 2))
def test_capture_flags_strobes_and_data(sb_fmt):
    bench = Bench()
    jobs = [bench.place(job) for job in job_pair(sb_fmt, 2)]
    params = jobs[0].result.params
    assert R.writeback_length(params, params.hw_new) % 32, "the case needs a partial last beat"

    # a strobe past line K - 1 on the last beat
    capture = captured(jobs)
    last = next(b for b in capture.bursts if b.address + 32 * b.length
                > R.cb_address(params, 0) + R.writeback_length(params, params.hw_new))
    data, strobe = last.beats[-1]
    last.beats[-1] = (data, strobe << 1 | 1)
    assert any("strobes" in error for error in capture.check(jobs))

    # a missing strobe inside a full beat
    capture = captured(jobs)
    data, strobe = capture.bursts[0].beats[3]
    capture.bursts[0].beats[3] = (data, strobe & ~(1 << 7))
    errors = capture.check(jobs)
    assert any("strobes" in error for error in errors)
    assert any("not written" in error for error in errors)

    # one wrong code
    capture = captured(jobs)
    data, strobe = capture.bursts[1].beats[0]
    capture.bursts[1].beats[0] = (bytes([data[0] ^ 0x10]) + data[1:], strobe)
    assert any("differs from line" in error for error in capture.check(jobs))


def test_capture_flags_burst_counted_in_bytes():
    bench = Bench()
    jobs = [bench.place(job) for job in job_pair(2, 0)]
    capture = captured(jobs)
    capture.bursts[-1].length += 1
    capture.bursts[-1].beats.append((bytes(BEAT), 0))
    assert any("expected" in error for error in capture.check(jobs))


@pytest.mark.parametrize("sb_fmt", (0, 1, 2))
def test_mirror_compares_whole_region(sb_fmt):
    bench = Bench()
    mirror = SoftbufMirror(bench, contexts=[2], length=4 * 4608).seed()
    assert bench.stale is False
    first, again = job_pair(sb_fmt, 1)
    bench.place(first)
    apply(bench.memory, write_bursts(first))
    assert mirror.check() == []
    bench.place(again)
    apply(bench.memory, write_bursts(again))
    assert mirror.check() == []

    # one byte past line K - 1 of CB 0 changed in the AXI memory
    params = again.result.params
    end = R.cb_address(params, 0) + R.writeback_length(params, params.hw_new)
    old = bench.memory.read(end, 1)
    bench.memory.write(end, bytes([old[0] ^ 1]))
    errors = mirror.check()
    assert len(errors) == 1 and "past line K - 1" in errors[0]


def test_mirror_allows_cut_write_back():
    bench = Bench()
    mirror = SoftbufMirror(bench, contexts=[2], length=4 * 4608).seed()
    first, _ = job_pair(1, 3)
    bench.place(first, faults={"write_errors": (0,)})
    assert first.result.softbuf_cut
    # the first burst lands, the failing one and those after it do not
    apply(bench.memory, write_bursts(first, stop_after=1))
    assert mirror.check() == []
    apply(bench.memory, write_bursts(first, stop_after=1, junk=0))
    burst = write_bursts(first)[1]
    data, strobe = burst.beats[0]
    burst.beats[0] = (bytes([data[0] ^ 0xFF]) + data[1:], strobe)
    apply(bench.memory, [burst])
    assert len(mirror.check()) == 1


def test_mirror_reports_unseeded_job():
    bench = Bench()
    mirror = SoftbufMirror(bench, contexts=[2], length=512).seed()
    first, _ = job_pair(0, 0)
    bench.place(first)
    assert any("seeded" in error for error in mirror.check())
    other = tb_job(800, bg2=1, zc=96, mod=1, rate=0.4, iter_max=4, ctx=5, seed=4)
    bench.place(other)
    assert any("not a seeded region" in error for error in mirror.check())


def test_placement_hook_of_block_is_additive():
    pytest.importorskip("cocotb")
    from tb.driver import Block
    block = Block.__new__(Block)
    Block.__init__(block, SimpleNamespace(), 64)
    assert block.stale is True and block.placed_hooks == []
