# =============================================================================
# softbuf_memory.py : seeded soft-buffer regions and their compare
# =============================================================================

from alm_model.ratematch import cb_address, writeback_length
from alm_model.recovery import TrackedMemory

from .seeds import rng

LINE = 32
SEED_SALT = 700
SEEDED_BYTES = 3 * 4608
REPORTS = 4


class SoftbufMirror:
    """Random bytes in every context's soft-buffer region, in the AXI memory and the model's.

    seed() must run after Block.start and before the first job is placed. From
    then on the Block places jobs without its stale pattern, and the model's
    memory is a TrackedMemory. A CB whose write-back the model was told fails
    (write_errors) may then hold, beat by beat, its old bytes or its new image.
    Aborted jobs are not handled here (see the recovery harness).

    check() compares the whole of every seeded region, bytes past each CB's
    last line included. The model runs a job when it is placed, so check() is
    exact only when every job placed has retired.
    """

    def __init__(self, block, contexts=range(64), length=SEEDED_BYTES, salt=SEED_SALT):
        assert length % LINE == 0, "seeded length must be whole beats"
        self.block = block
        self.contexts = list(contexts)
        self.length = length
        self.salt = salt
        self.last = {}
        self.problems = []

    def region(self, ctx):
        return self.block.layout.softbuf(ctx)

    def seed(self):
        block = self.block
        if not isinstance(block.model.memory, TrackedMemory):
            tracked = TrackedMemory()
            tracked.pages = block.model.memory.pages
            block.model.memory = tracked
        block.stale = False
        if self.note not in block.placed_hooks:
            block.placed_hooks.append(self.note)
        draw = rng(self.salt)
        for ctx in self.contexts:
            data = draw.randbytes(self.length)
            block.memory.write(self.region(ctx), data)
            block.model.memory.write(self.region(ctx), data)
        return self

    # Placement hook
    def note(self, job):
        params = job.result.params
        if params.param_err:
            return
        for address, image in job.result.softbuf_cut:
            self.block.model.memory.allow(address, image)
        start = job.desc.softbuf_addr
        end = cb_address(params, params.c - 1) + writeback_length(params, params.hw_new)
        home = next((ctx for ctx in self.contexts if self.region(ctx) == start), None)
        if home is None:
            self.problems.append(f"job {job.number}: soft buffer at {start:#x} is not a seeded "
                                 f"region")
        elif end > start + self.length:
            self.problems.append(f"job {job.number}: soft buffer reaches {end - start} bytes into "
                                 f"its region, {self.length} are seeded")
        else:
            self.last[home] = job

    # Compare
    def describe(self, ctx, offset):
        """Where a byte of context ctx's region lies for the last job placed on it."""
        job = self.last.get(ctx)
        if job is None:
            return f"context {ctx} byte {offset:#x}"
        params = job.result.params
        cb, inside = divmod(offset, params.cb_stride)
        length = writeback_length(params, params.hw_new)
        if cb >= params.c:
            where = "past the last CB"
        elif inside >= length:
            where = f"past line K - 1 = {length // (4 * params.sb_bits) - 1}"
        else:
            where = f"line {inside // (4 * params.sb_bits)}"
        return f"context {ctx} byte {offset:#x} (CB {cb}, {where}, job {job.number})"

    def check(self):
        """Each difference between the two memories, at most REPORTS per context."""
        errors = list(self.problems)
        model = self.block.model.memory
        for ctx in self.contexts:
            start = self.region(ctx)
            seen = self.block.memory.read(start, self.length)
            want = model.read(start, self.length)
            if seen == want:
                continue
            found = 0
            for offset in range(0, self.length, LINE):
                got, line = seen[offset:offset + LINE], want[offset:offset + LINE]
                if got == line or model.alternatives.get(start + offset) == got:
                    continue
                first = offset + next(n for n in range(LINE) if got[n] != line[n])
                if found == REPORTS:
                    errors.append(f"context {ctx}: more soft-buffer lines differ")
                    break
                errors.append(f"soft buffer {self.describe(ctx, first)} at {start + first:#x}: "
                              f"expected {want[first:first + 8].hex()}, seen "
                              f"{seen[first:first + 8].hex()}")
                found += 1
        return errors
