# =============================================================================
# harq.py : HARQ context table classification
# =============================================================================

from dataclasses import dataclass

from .params import SB_FMT_8, rows_for

HARQ_CTX = 64


@dataclass
class Context:
    valid: bool = False
    rnti: int = 0
    ndi: int = 0
    bg2: int = 0
    zc: int = 0
    c: int = 0
    ncb: int = 0
    hw: int = 0
    sb_fmt: int = 0
    sb_shift: int = 0
    owner: object = None
    readable: bool = False
    last_filler: object = None


class HarqTable:
    """Setup-time and fill-time classification of jobs against their contexts.

    Setup and fill are called in job order. A job's fill must be called after
    the write-back result of every earlier job on the same context.
    """

    def __init__(self, contexts=HARQ_CTX):
        self.entries = [Context() for _ in range(contexts)]

    def reset(self):
        self.entries = [Context() for _ in self.entries]

    # Setup, in job order
    def setup(self, params, job):
        if params.param_err or params.no_record:
            return params
        desc = params.desc
        entry = self.entries[desc.ctx]
        # the 8-bit format stores no shift, so it compares on the format alone
        sb_shift = 0 if desc.sb_fmt == SB_FMT_8 else desc.sb_shift
        same_geometry = (entry.rnti == desc.rnti and entry.bg2 == desc.bg2 and entry.zc == desc.zc
                         and entry.c == params.c and entry.ncb == params.ncb
                         and entry.sb_fmt == desc.sb_fmt and entry.sb_shift == sb_shift)
        retx = entry.valid and not desc.new_ctx and entry.ndi == desc.ndi
        params.harq_lost = int(retx and not same_geometry)
        params.harq_retx = int(retx and same_geometry)
        if params.harq_retx:
            params.hw_old_valid = 1
            params.hw_old = entry.hw
            params.hw_new = max(entry.hw, params.hw_col)
        else:
            params.hw_old_valid = 0
            params.hw_old = 0
            params.hw_new = params.hw_col
        params.rows = rows_for(desc.bg2, params.hw_new)
        entry.valid = True
        entry.rnti, entry.ndi, entry.bg2, entry.zc = desc.rnti, desc.ndi, desc.bg2, desc.zc
        entry.c, entry.ncb, entry.hw = params.c, params.ncb, params.hw_new
        entry.sb_fmt, entry.sb_shift = desc.sb_fmt, sb_shift
        entry.owner = job
        return params

    # First fill, in job order
    def fill(self, params, job):
        """Final class: (as_new, lost)."""
        entry = self.entries[params.desc.ctx]
        if params.harq_retx:
            as_new = not entry.readable
            lost = as_new
        else:
            as_new, lost = True, bool(params.harq_lost)
        entry.readable = False
        entry.last_filler = job
        return as_new, lost

    # Write-back of a job ended, complete or stopped
    def writeback_done(self, params, job, complete):
        """A failed write-back leaves the setup-time entry valid.

        A later retransmission is then set up as one and becomes new data with
        HARQ_LOST at its fill, because the context is not readable.
        """
        entry = self.entries[params.desc.ctx]
        if entry.last_filler == job:
            entry.readable = complete
