# =============================================================================
# softbuf_rounds.py : transmissions in rounds, soft buffers checked after each
# =============================================================================

from alm_model.params import cb_stride, line_bytes

from .axi import PortLog

PREFETCH_ID = 1
BEAT = 32

# bytes checked past the last CB of a context at its widest stride
MARGIN = 512


def span(desc, c):
    """[start, length) of every byte that a job on this context may touch.

    The length holds C CBs at the 8-bit stride, the widest of the formats, so
    a format change on the context is checked over both layouts.
    """
    columns = 50 if desc.bg2 else 66
    groups = -(-desc.zc // 32)
    return desc.softbuf_addr, max(c, 1) * cb_stride(columns, groups, 0) + MARGIN


def writeback_beats(params):
    """Beats and last-beat byte count of one CB's write-back, from the layout rule."""
    size = line_bytes(params.sb_fmt) * (params.hw_new - 1) * params.groups
    return -(-size // BEAT), size % BEAT


class SoftbufRounds:
    """Rounds of jobs on distinct contexts, each round run to completion.

    Before a round is posted the memory of every job's context is copied. The
    copy with the model's write-back images laid over it is the only content
    the context may hold after the round, so bytes past each CB's last line
    must keep what they held. seed(block, jobs), if given, is called after
    the jobs are placed and before the copy, to plant bytes of its own.
    Without stale the driver's fill of a new-data job's buffers is left out,
    so that the codes of an older TB stay in place.
    """

    def __init__(self, block, capture=None):
        self.block = block
        self.capture = capture
        self.log = PortLog(block.dut).start()
        self.windows = {}

    async def run(self, jobs, seed=None, stale=True):
        block = self.block
        contexts = [job.desc.ctx for job in jobs]
        assert len(set(contexts)) == len(contexts), f"one round holds contexts {contexts} twice"

        for job in jobs:
            block.place(job, stale=stale)
        if seed is not None:
            seed(block, jobs)
        before = {}
        for job in jobs:
            start, length = span(job.desc, job.result.params.c)
            before[job.number] = (start, block.memory.read(start, length))

        first_ar, first_aw = len(self.log.ar), len(self.log.aw)
        first_burst = len(self.capture.bursts) if self.capture else 0
        target = block.retired + len(jobs)
        await block.post()
        for job in jobs:
            await block.send(job)
        await block.wait_completed(target)
        for job in jobs:
            job.extra["retired"] = True
            self.windows[job.number] = (first_ar, len(self.log.ar), first_aw, len(self.log.aw),
                                        first_burst)

        errors = []
        for job in jobs:
            errors += [f"job {job.number} ({job.name}): {error}" for error in block.check(job)]
            errors += self.image_errors(job, *before[job.number])
            errors += self.strobe_errors(job)
        return errors

    # Memory
    def image_errors(self, job, start, old):
        want = bytearray(old)
        for address, image in job.result.softbuf_writes:
            offset = address - start
            want[offset:offset + len(image)] = image
        seen = self.block.memory.read(start, len(want))
        if seen == want:
            return []
        first = next(n for n in range(len(want)) if seen[n] != want[n])
        count = sum(seen[n] != want[n] for n in range(len(want)))
        params = job.result.params
        stride = params.cb_stride or 1
        cb, offset = divmod(first, stride)
        line = offset // line_bytes(params.sb_fmt)
        return [f"job {job.number} ({job.name}): {count} soft-buffer bytes differ, the first at "
                f"{start + first:#x} (CB {cb} byte {offset}, line {line}): expected "
                f"{bytes(want[first:first + 8]).hex()}, seen {seen[first:first + 8].hex()}"]

    # Ports
    def reads(self, job):
        """Prefetch ARs of a job's round that hit its context."""
        first, last = self.windows[job.number][:2]
        start, length = span(job.desc, job.result.params.c)
        return [entry for entry in self.log.ar[first:last]
                if entry[1] == PREFETCH_ID and start <= entry[2] < start + length]

    def writes(self, job):
        """Every AW of a job's round, with the context's write-backs marked."""
        first, last = self.windows[job.number][2:4]
        return self.log.aw[first:last]

    def strobe_errors(self, job):
        """Beat count and last strobes of every CB written back, from the capture.

        The capture's bursts of one CB follow each other from the CB base, so
        the CB's beats are gathered by address from the bursts of its round.
        """
        first = self.windows[job.number][4]
        if self.capture is None or not job.result.softbuf_writes:
            return []
        params = job.result.params
        beats, tail = writeback_beats(params)
        want_last = (1 << tail) - 1 if tail else (1 << BEAT) - 1
        errors = []
        for address, _ in job.result.softbuf_writes:
            seen = {}
            for burst in self.capture.bursts[first:]:
                if address <= burst.address < address + params.cb_stride:
                    for beat, (_, strobe) in enumerate(burst.beats):
                        seen[burst.address + BEAT * beat] = strobe
            if len(seen) != beats:
                errors.append(f"job {job.number} ({job.name}): CB at {address:#x} written in "
                              f"{len(seen)} beats, the layout gives {beats}")
                continue
            strobes = [seen.get(address + BEAT * n) for n in range(beats)]
            if any(s != (1 << BEAT) - 1 for s in strobes[:-1]) or strobes[-1] != want_last:
                errors.append(f"job {job.number} ({job.name}): CB at {address:#x} strobes "
                              f"{[hex(s) for s in strobes if s != (1 << BEAT) - 1][:3]}, "
                              f"last beat expected {want_last:#x}")
        return errors
