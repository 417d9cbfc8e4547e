# =============================================================================
# test_top_harq_random.py : random HARQ traffic over many contexts
# =============================================================================

import cocotb

from alm_model import record, vectors
from alm_model.basegraph import LIFTING_SIZES
from alm_model.params import SB_FMT_4, SB_FMT_6, SB_FMT_8, Descriptor, derive
from alm_model.scenario import Job
from tb.cores import CoreMonitor
from tb.driver import Block
from tb.harq_capture import HarqCapture
from tb.seeds import rng
from tb.softbuf_memory import SoftbufMirror

P = 64
CONTEXTS = 18
JOBS = 56
RV_ORDERS = ((0, 2, 3, 1), (0, 3, 0, 2), (0, 1, 2, 3), (2, 0, 3, 1), (0, 0, 2, 2), (3, 1, 0, 2))
FORMATS = (SB_FMT_8, SB_FMT_6, SB_FMT_4)
FORMAT_SALT = 4243


# =============================================================================
# Traffic
# =============================================================================


def decoder_mix(draw):
    """ITER_MAX and ET_EN of one transmission: slow, quick or plain.

    Slow jobs run every iteration and quick ones stop early, so that with the
    process's rate and noise a later CB often ends on one core before an
    earlier CB on the other.
    """
    roll = draw.random()
    if roll < 0.25:
        return draw.randint(6, 8), 0
    if roll < 0.5:
        return 8, 1
    return draw.randint(2, 8), draw.randint(0, 1)


class Process:
    """One HARQ process on one context: a TB, its RV order, its NDI and its stored format.

    The format and shift come from their own generator, so the rest of the
    traffic is what it was before the formats were drawn.
    """

    def __init__(self, draw, ctx, formats):
        self.draw = draw
        self.formats = formats
        self.ctx = ctx
        self.ndi = draw.randint(0, 1)
        self.rnti = draw.getrandbits(16)
        self.n_id = draw.getrandbits(10)
        self.sent = 0
        self.fresh_tb(first=True)

    def fresh_tb(self, first=False):
        draw = self.draw
        while True:
            bg2 = draw.randint(0, 1)
            zc = draw.choice([z for z in LIFTING_SIZES if 8 <= z <= P])
            k = (10 if bg2 else 22) * zc
            low = max(8, (2 * zc - 16 + 7) // 8 * 8)
            high = min(k - 16, 1200)
            if high >= low:
                break
        self.tb = vectors.encode_tb(8 * draw.randint(low // 8, high // 8), bg2, zc,
                                    seed=draw.getrandbits(24))
        self.mod = draw.randint(1, 4)
        self.layers = draw.randint(1, 4)
        self.rate = draw.uniform(0.2, 0.9)
        self.snr = None if draw.random() < 0.25 else draw.uniform(-2.0, 14.0) + 3 * self.mod
        self.tbs_lbrm = 0
        if draw.random() < 0.4:
            # limited buffer between the rejection limit and N
            k, n = (10 * zc, 50 * zc) if bg2 else (22 * zc, 66 * zc)
            self.tbs_lbrm = draw.randint((2 * (k - 2 * zc) + 2) // 3, 2 * n // 3 - 1)
        self.order = draw.choice(RV_ORDERS)
        self.step = 0
        self.new_ctx = first
        self.sb_fmt = self.formats.choice(FORMATS)
        self.sb_shift = self.formats.randint(0, 3)

    def stored_format(self):
        """The job's format and shift, now and then another one, which loses the context.

        The 8-bit format ignores its shift, so that shift is drawn afresh.
        """
        formats = self.formats
        roll = formats.random()
        if roll < 0.06:
            self.sb_fmt = formats.choice([f for f in FORMATS if f != self.sb_fmt])
        elif roll < 0.12:
            self.sb_shift = (self.sb_shift + formats.randint(1, 3)) % 4
        shift = formats.randint(0, 3) if self.sb_fmt == SB_FMT_8 else self.sb_shift
        return self.sb_fmt, shift

    def rejected(self, n_re, mod, layers):
        """More layers or a higher order raise E, which can break the E1 limit."""
        tb = self.tb
        desc = Descriptor(tbs=tb.tbs, n_re=n_re, bg2=tb.bg2, layers_minus_1=layers - 1, mod=mod,
                          zc=tb.zc, iter_max=1, tbs_lbrm=self.tbs_lbrm)
        return bool(derive(desc, p=P).param_err)

    def next_job(self, number):
        """The next transmission, and a new TB now and then."""
        draw = self.draw
        if self.step >= len(self.order) or (self.step and draw.random() < 0.2):
            roll = draw.random()
            self.fresh_tb()
            if roll < 0.5:
                self.ndi ^= 1
            elif roll < 0.75:
                self.new_ctx = True
            else:
                # same NDI and no NEW_CTX, but another geometry: HARQ_LOST
                pass
        rv = self.order[self.step]
        mod = self.mod if draw.random() < 0.8 else draw.randint(1, 4)
        layers = self.layers if draw.random() < 0.8 else draw.randint(1, 4)
        n_re = vectors.n_re_for_rate(self.tb, self.rate, self.mod, self.layers)
        if self.rejected(n_re, mod, layers):
            mod, layers = self.mod, self.layers
        iter_max, et_en = decoder_mix(draw)
        sb_fmt, sb_shift = self.stored_format()
        tx = vectors.transmit(self.tb, n_re, mod, layers, rv, rnti=self.rnti, n_id=self.n_id,
                              snr_db=self.snr, seed=draw.getrandbits(24),
                              tbs_lbrm=self.tbs_lbrm, ndi=self.ndi, new_ctx=int(self.new_ctx),
                              iter_max=iter_max, et_en=et_en, ctx=self.ctx, sb_fmt=sb_fmt,
                              sb_shift=sb_shift)
        self.step += 1
        self.new_ctx = False
        self.sent += 1
        tb = self.tb
        return Job(tx.desc, tx.beats, f"ctx {self.ctx} A={tb.tbs} BG{2 if tb.bg2 else 1} "
                   f"Zc={tb.zc} Qm={2 * mod} NL={layers} RV{rv} NDI{self.ndi}"
                   f"{' NEW_CTX' if tx.desc.new_ctx else ''} LBRM={self.tbs_lbrm} "
                   f"SB={8 - 2 * sb_fmt}/{sb_shift}", tb=tb)


def traffic(draw, formats):
    """Jobs over CONTEXTS processes, often several in a row on one context."""
    processes = [Process(draw, ctx, formats) for ctx in draw.sample(range(64), CONTEXTS)]
    jobs = []
    while len(jobs) < JOBS:
        process = draw.choice(processes)
        for _ in range(draw.choice((1, 1, 2, 3))):
            job = process.next_job(len(jobs))
            if derive(job.desc, p=P).param_err:
                process.fresh_tb(first=True)
                continue
            jobs.append(job)
    return jobs[:JOBS]


# =============================================================================
# Test
# =============================================================================

@cocotb.test()
async def random_harq_traffic(dut):
    """Random RV orders, NDI toggles, NEW_CTX reuse, limited buffers, eight jobs in flight."""
    draw = rng(4242)
    block = Block(dut, P, ring_size=draw.randint(9, 16), read_latency=draw.randint(1, 250),
                  write_latency=draw.randint(1, 250))
    await block.start(6_000_000)
    mirror = SoftbufMirror(block).seed()
    capture = HarqCapture(dut).start()
    monitor = CoreMonitor(dut).start()
    block.memory.backpressure(draw.uniform(0.1, 0.5), salt=draw.getrandbits(16))
    block.stream.stall(draw.uniform(0.0, 0.4), salt=draw.getrandbits(16))
    await block.configure()
    jobs = traffic(draw, rng(FORMAT_SALT))
    await block.run(jobs, ahead=8)
    errors = capture.check(jobs) + mirror.check()
    dut._log.info("%d write-back and %d prefetch bursts captured for %d jobs", len(capture.bursts),
                  len(capture.reads), len(jobs))
    assert not errors, "\n".join(errors[:30])

    # the mix the seed gave
    flags = [job.result.status for job in jobs]
    count = {name: sum(bool(f & bit) for f in flags) for bit, name in record.FLAG_NAMES.items()}
    retx = sum(not f & record.NEW_DATA for f in flags)
    lbrm = sum(bool(job.desc.tbs_lbrm) for job in jobs)
    reused = sum(bool(job.desc.new_ctx) and job.number > 0 for job in jobs)
    dut._log.info("%d jobs: %d retransmissions, %d with TB_CRC_OK, %d HARQ_LOST, %d limited "
                  "buffer, %d NEW_CTX", len(jobs), retx, count["TB_CRC_OK"], count["HARQ_LOST"],
                  lbrm, reused)
    assert retx >= len(jobs) // 3, f"only {retx} retransmissions"
    assert 0 < lbrm < len(jobs), "limited buffer must be both on and off"
    assert count["HARQ_LOST"] > 0, "no retransmission lost its context"
    combined = {job.desc.sb_fmt for job in jobs if not job.result.as_new}
    dut._log.info("formats of combined retransmissions: %s", sorted(combined))
    assert combined == set(FORMATS), f"retransmissions combine only in formats {sorted(combined)}"
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        assert monitor.out_of_order(), "no CB ended on one core before an older CB on the other"
    await block.check_idle()
