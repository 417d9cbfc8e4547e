# =============================================================================
# test_top_sb_harq.py : HARQ combining with 8-, 6- and 4-bit soft buffers
# =============================================================================

from dataclasses import dataclass, field

import cocotb

from alm_model import record, vectors
from alm_model.params import SB_FMT_4, SB_FMT_6, SB_FMT_8, SB_FMT_BAD, line_bytes
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture
from tb.softbuf_rounds import BEAT, SoftbufRounds

P = 64
BITS = {SB_FMT_8: 8, SB_FMT_6: 6, SB_FMT_4: 4, SB_FMT_BAD: "bad"}


# =============================================================================
# Transmissions
# =============================================================================

@dataclass
class Process:
    """One TB on one context, sent as transmissions in any stored format."""
    name: str
    ctx: int
    bg2: int
    zc: int
    tbs: int
    rate: float
    mod: int
    fmt: int
    shift: int
    snr_db: float = None
    seed: int = 1
    layers: int = 1
    iter_max: int = 4
    et_en: int = 1
    ndi: int = 0
    sent: int = 0
    cache: dict = field(default_factory=dict)

    @property
    def tb(self):
        if "tb" not in self.cache:
            self.cache["tb"] = vectors.encode_tb(self.tbs, self.bg2, self.zc, seed=self.seed)
        return self.cache["tb"]

    def job(self, rv, fmt=None, shift=None, new_ctx=None):
        fmt = self.fmt if fmt is None else fmt
        shift = self.shift if shift is None else shift
        tb = self.tb
        n_re = vectors.n_re_for_rate(tb, self.rate, self.mod, self.layers)

        # the encoder refuses SB_FMT = 3, so such a packet is built in 4 bits
        # and the descriptor field set afterwards
        tx = vectors.transmit(tb, n_re, self.mod, self.layers, rv, rnti=0x6A00 + self.ctx,
                              n_id=(29 * self.ctx) % 1024, snr_db=self.snr_db,
                              seed=self.seed * 100 + self.sent,
                              new_ctx=int(self.sent == 0) if new_ctx is None else new_ctx,
                              ndi=self.ndi, iter_max=self.iter_max, et_en=self.et_en,
                              ctx=self.ctx, sb_fmt=min(fmt, SB_FMT_4), sb_shift=shift)
        tx.desc.sb_fmt = fmt
        self.sent += 1
        return Job(tx.desc, tx.beats, f"{self.name} tx {self.sent} RV{rv} {BITS[fmt]} bits "
                   f"shift {shift}", tb=tb, noiseless=self.snr_db is None)

    def fresh(self, seed, rate):
        """A new TB on the same context with NDI toggled."""
        self.seed = seed
        self.rate = rate
        self.cache.clear()
        self.ndi ^= 1
        return self


async def start(dut, watchdog, busy=0.0, salt=0):
    block = Block(dut, P, ring_size=16, read_latency=80, write_latency=100)
    await block.start(watchdog)
    capture = HarqCapture(dut).start()
    if busy:
        block.memory.backpressure(busy, salt=salt + 1)
        block.stream.stall(busy, salt=salt + 2)
    await block.configure()
    return block, capture, SoftbufRounds(block, capture)


def class_errors(job, new_data, lost):
    """The model's class of a job against the one the test expects."""
    status = job.result.status
    seen_new, seen_lost = bool(status & record.NEW_DATA), bool(status & record.HARQ_LOST)
    if (seen_new, seen_lost) == (new_data, lost):
        return []
    return [f"model: job {job.number} ({job.name}) NEW_DATA {int(seen_new)} HARQ_LOST "
            f"{int(seen_lost)}, the specification gives {int(new_data)} and {int(lost)}"]


def finish(dut, capture, jobs, errors):
    errors = errors + capture.check(jobs)
    dut._log.info("%d write-back and %d prefetch bursts captured for %d jobs",
                  len(capture.bursts), len(capture.reads), len(jobs))
    assert not errors, "\n".join(errors[:30])


# =============================================================================
# RV sequences
# =============================================================================

SEQUENCES = [
    Process("8 bits BG1 Zc=32", 1, 0, 32, 560, 0.75, 2, SB_FMT_8, 0, snr_db=9.0, seed=11),
    Process("6 bits s0 BG1 Zc=32", 2, 0, 32, 560, 0.80, 2, SB_FMT_6, 0, snr_db=8.0, seed=12),
    Process("6 bits s1 BG2 Zc=16", 3, 1, 16, 120, 0.55, 1, SB_FMT_6, 1, snr_db=1.0, seed=13),
    Process("6 bits s2 BG2 Zc=64", 4, 1, 64, 520, 0.60, 3, SB_FMT_6, 2, snr_db=12.0, seed=14),
    Process("6 bits s3 BG1 Zc=56", 5, 0, 56, 960, 0.70, 2, SB_FMT_6, 3, snr_db=8.5, seed=15),
    Process("4 bits s0 BG2 Zc=40", 6, 1, 40, 320, 0.65, 1, SB_FMT_4, 0, snr_db=2.5, seed=16),
    Process("4 bits s1 BG2 Zc=20", 7, 1, 20, 152, 0.70, 2, SB_FMT_4, 1, snr_db=7.0, seed=17),
    Process("4 bits s2 BG1 Zc=24", 8, 0, 24, 400, 0.85, 4, SB_FMT_4, 2, snr_db=17.0, seed=18),
    Process("4 bits s3 BG1 Zc=64", 9, 0, 64, 1200, 0.75, 2, SB_FMT_4, 3, snr_db=9.0, seed=19),
]


@cocotb.test()
async def rv_sequences(dut):
    """RV 0, 2, 3, 1 on nine contexts in every format and shift, buffers checked each round."""
    block, capture, rounds = await start(dut, 3_000_000, busy=0.2, salt=40)
    errors, jobs = [], []
    for step, rv in enumerate((0, 2, 3, 1)):
        batch = [process.job(rv) for process in SEQUENCES]
        errors += await rounds.run(batch)
        for job in batch:
            errors += class_errors(job, new_data=step == 0, lost=False)
        jobs += batch
    grown = [job for job in jobs if not job.result.as_new
             and job.result.params.hw_old < job.result.params.hw_new]
    if len(grown) < len(SEQUENCES):
        errors.append(f"only {len(grown)} retransmissions raise hw_new above hw_old")
    for process in SEQUENCES:
        mine = [job for job in jobs if job.desc.ctx == process.ctx]
        dut._log.info("%s: hw_new %s, TB CRC %s", process.name,
                      [job.result.params.hw_new for job in mine],
                      ["pass" if job.result.tb_crc_ok else "fail" for job in mine])
    finish(dut, capture, jobs, errors)
    await block.check_idle()


# =============================================================================
# Failure at RV 0, pass after combining
# =============================================================================

# Each seed and SNR was chosen with the model so that the TB CRC fails at RV 0
# and passes after RV 2 in the stored format given; the test asserts that it
# still does.
COMBINES = [
    Process("combine 8 bits BG1", 20, 0, 64, 1000, 0.30, 1, SB_FMT_8, 0, snr_db=-3.0,
            seed=1, iter_max=10),
    Process("combine 6 bits BG1", 21, 0, 64, 1000, 0.30, 1, SB_FMT_6, 1, snr_db=-3.0,
            seed=1, iter_max=10),
    Process("combine 4 bits BG1", 22, 0, 64, 1000, 0.30, 1, SB_FMT_4, 2, snr_db=-3.0,
            seed=1, iter_max=10),
    Process("combine 6 bits BG2", 23, 1, 40, 352, 0.50, 2, SB_FMT_6, 2, snr_db=3.0,
            seed=2, iter_max=10),
    Process("combine 4 bits BG2", 24, 1, 40, 352, 0.50, 2, SB_FMT_4, 1, snr_db=3.0,
            seed=2, iter_max=10),
]


@cocotb.test()
async def fail_then_pass(dut):
    """A TB that fails at RV 0 and passes after RV 2 in each format."""
    block, capture, rounds = await start(dut, 3_000_000)
    errors, jobs = [], []
    for step, rv in enumerate((0, 2)):
        batch = [process.job(rv) for process in COMBINES]
        errors += await rounds.run(batch)
        for job in batch:
            errors += class_errors(job, new_data=step == 0, lost=False)
            seen = block.memory.read(job.desc.record_addr & ~0xFF, 2)
            if bool(int.from_bytes(seen, "little") & record.TB_CRC_OK) != bool(step):
                errors.append(f"job {job.number} ({job.name}): record TB_CRC_OK "
                              f"{int(not step)}, the case needs {step}")
        jobs += batch
    for process in COMBINES:
        outcome = [bool(job.result.tb_crc_ok) for job in jobs if job.desc.ctx == process.ctx]
        if outcome != [False, True]:
            errors.append(f"model: {process.name} TB CRC {outcome}, the case needs fail, pass")
    finish(dut, capture, jobs, errors)
    await block.check_idle()


# =============================================================================
# Stale bytes past the last stored line
# =============================================================================

STALE_BYTES = bytes(0x80 | (37 * n + 11) & 0x7F for n in range(BEAT))

GROWING = [
    Process("grow 8 bits G=1", 30, 0, 32, 560, 0.85, 2, SB_FMT_8, 0, snr_db=11.0, seed=31),
    Process("grow 6 bits s1 G=1", 31, 0, 32, 560, 0.85, 2, SB_FMT_6, 1, snr_db=11.0, seed=32),
    Process("grow 6 bits s2 G=1", 35, 0, 32, 560, 0.80, 2, SB_FMT_6, 2, snr_db=10.0, seed=36),
    Process("grow 6 bits s0 G=1", 36, 0, 20, 360, 0.90, 1, SB_FMT_6, 0, snr_db=6.0, seed=37),
    Process("grow 6 bits s3 G=2", 32, 1, 48, 360, 0.75, 2, SB_FMT_6, 3, snr_db=10.0, seed=33),
    Process("grow 4 bits s2 G=1", 33, 1, 24, 160, 0.75, 2, SB_FMT_4, 2, snr_db=11.0, seed=34),
    Process("grow 4 bits s0 G=2", 34, 0, 64, 1104, 0.85, 2, SB_FMT_4, 0, snr_db=11.0, seed=35),
]


def stale_tail(job, hw=None):
    """[start, end) of the bytes past line K - 1 in the last beat of CB 0, K from hw_old."""
    params = job.result.params
    hw = params.hw_old if hw is None else hw
    used = line_bytes(params.sb_fmt) * (hw - 1) * params.groups
    end = -(-used // BEAT) * BEAT
    return job.desc.softbuf_addr + used, job.desc.softbuf_addr + end


def plant_stale(block, jobs):
    """Nonzero bytes from line K_old to the end of each CB's stride."""
    for job in jobs:
        params = job.result.params
        used = line_bytes(params.sb_fmt) * (params.hw_old - 1) * params.groups
        for cb in range(params.c):
            base = job.desc.softbuf_addr + cb * params.cb_stride
            size = params.cb_stride - used
            block.memory.write(base + used, (STALE_BYTES * (size // BEAT + 1))[:size])


def growth_errors(job):
    params = job.result.params
    label = f"job {job.number} ({job.name})"
    if job.result.as_new or not params.hw_old < params.hw_new:
        return [f"model: {label} is not a retransmission with hw_old below hw_new "
                f"({params.hw_old}, {params.hw_new})"]
    begin, end = stale_tail(job)
    whole = line_bytes(params.sb_fmt) * params.groups % BEAT == 0
    if not whole and begin == end:
        return [f"{label}: line K_old - 1 ends on a beat boundary, no stale bytes are prefetched"]
    return []


@cocotb.test()
async def stale_bytes_read_as_zero(dut):
    """hw_old below hw_new, with nonzero bytes past line K_old - 1 in the last prefetched beat."""
    block, capture, rounds = await start(dut, 2_000_000)
    errors = []
    first = [process.job(0) for process in GROWING]
    errors += await rounds.run(first)
    again = [process.job(2) for process in GROWING]
    errors += await rounds.run(again, seed=plant_stale)
    for job in again:
        errors += growth_errors(job)
        begin, end = stale_tail(job)
        dut._log.info("%s: hw_old %d, hw_new %d, %d stale bytes in the last prefetched beat",
                      job.name, job.result.params.hw_old, job.result.params.hw_new, end - begin)
    finish(dut, capture, first + again, errors)
    await block.check_idle()


# a process and the rate of its second, shorter TB
OLDER = [
    (Process("older TB 6 bits s2", 40, 0, 32, 560, 0.35, 2, SB_FMT_6, 2, snr_db=6.0, seed=41), 0.85),
    (Process("older TB 4 bits s1", 41, 1, 24, 160, 0.35, 2, SB_FMT_4, 1, snr_db=6.0, seed=42), 0.75),
]


@cocotb.test()
async def older_tb_codes_read_as_zero(dut):
    """A long TB, a short one with NDI toggled over its codes, then the short one's RV 2."""
    block, capture, rounds = await start(dut, 2_000_000)
    errors = await rounds.run([process.job(0) for process, _ in OLDER])
    short = [process.fresh(seed=process.seed + 50, rate=rate).job(0, new_ctx=0)
             for process, rate in OLDER]
    errors += await rounds.run(short, stale=False)
    for job in short:
        errors += class_errors(job, new_data=True, lost=False)
        begin, end = stale_tail(job, job.result.params.hw_new)
        if not any(block.memory.read(begin, end - begin)):
            errors.append(f"job {job.number} ({job.name}): no codes of the older TB past "
                          f"its last line")
    again = [process.job(2) for process, _ in OLDER]
    errors += await rounds.run(again)
    for job in again:
        errors += growth_errors(job)
    finish(dut, capture, list(block.jobs), errors)
    await block.check_idle()


# =============================================================================
# Format and shift changes
# =============================================================================

# first (format, shift), then the retransmissions' (format, shift)
CHANGES = [
    ("6 to 4 bits",          (SB_FMT_6, 1), (SB_FMT_4, 1)),
    ("4 to 6 bits",          (SB_FMT_4, 2), (SB_FMT_6, 2)),
    ("8 to 6 bits",          (SB_FMT_8, 0), (SB_FMT_6, 0)),
    ("6 to 8 bits",          (SB_FMT_6, 0), (SB_FMT_8, 0)),
    ("4 to 8 bits",          (SB_FMT_4, 0), (SB_FMT_8, 2)),
    ("6 bits shift 1 to 2",  (SB_FMT_6, 1), (SB_FMT_6, 2)),
    ("4 bits shift 3 to 0",  (SB_FMT_4, 3), (SB_FMT_4, 0)),
    ("8 bits shift 0 to 3",  (SB_FMT_8, 0), (SB_FMT_8, 3)),
    ("8 bits shift 2 to 1",  (SB_FMT_8, 2), (SB_FMT_8, 1)),
]


def changed(before, after):
    """The stored format of section 6.3: SB_FMT, and SB_SHIFT only when compressed."""
    if before[0] != after[0]:
        return True
    return before[0] != SB_FMT_8 and before[1] != after[1]


@cocotb.test()
async def format_and_shift_changes(dut):
    """Another format or compressed shift loses the context, 8-bit shifts do not."""
    block, capture, rounds = await start(dut, 3_000_000, busy=0.2, salt=60)
    processes = []
    for number, (name, before, _) in enumerate(CHANGES):
        bg2, zc = (number % 2, (32, 64, 24)[number % 3])
        tbs = 8 * (((10 if bg2 else 22) * zc - 16) // 16)
        processes.append(Process(name, 45 + number, bg2, zc, tbs, 0.6, 2, before[0], before[1],
                                 snr_db=8.0, seed=60 + number))
    errors = []
    jobs = [process.job(0) for process in processes]
    errors += await rounds.run(jobs)

    second = [process.job(2, fmt=after[0], shift=after[1])
              for process, (_, _, after) in zip(processes, CHANGES)]
    errors += await rounds.run(second)
    for job, (name, before, after) in zip(second, CHANGES):
        lost = changed(before, after)
        errors += class_errors(job, new_data=lost, lost=lost)
        reads = rounds.reads(job)
        if lost and reads:
            errors.append(f"job {job.number} ({job.name}): {len(reads)} prefetch bursts on a "
                          f"lost context, the first at {reads[0][2]:#x}")
        if not lost and not reads:
            errors.append(f"job {job.number} ({job.name}): no prefetch for a retransmission")

    third = [process.job(3, fmt=after[0], shift=after[1])
             for process, (_, _, after) in zip(processes, CHANGES)]
    errors += await rounds.run(third)
    for job in third:
        errors += class_errors(job, new_data=False, lost=False)
        if not rounds.reads(job):
            errors.append(f"job {job.number} ({job.name}): no prefetch for a retransmission")
    finish(dut, capture, jobs + second + third, errors)
    await block.check_idle()


# =============================================================================
# Rejected format
# =============================================================================

@cocotb.test()
async def rejected_format(dut):
    """SB_FMT = 3 gives PARAM_ERR, writes only its record and leaves its context alone."""
    block, capture, rounds = await start(dut, 2_000_000)
    processes = [
        Process("held 6 bits s2", 56, 0, 32, 560, 0.6, 2, SB_FMT_6, 2, snr_db=8.0, seed=71),
        Process("held 4 bits s1", 57, 1, 40, 320, 0.6, 1, SB_FMT_4, 1, snr_db=4.0, seed=72),
        Process("held 8 bits", 58, 0, 64, 1000, 0.6, 2, SB_FMT_8, 0, snr_db=8.0, seed=73),
    ]
    errors = []
    jobs = [process.job(0) for process in processes]
    errors += await rounds.run(jobs)

    rejected = [processes[0].job(2, fmt=SB_FMT_BAD),
                processes[1].job(2, fmt=SB_FMT_BAD, shift=3, new_ctx=1),
                processes[2].job(2, fmt=SB_FMT_BAD, shift=0)]
    errors += await rounds.run(rejected)
    records = [(job.desc.record_addr & ~0xFF, (job.desc.record_addr & ~0xFF) + 256)
               for job in rejected]
    for job in rejected:
        if job.result.status != record.PARAM_ERR:
            errors.append(f"model: job {job.number} ({job.name}) status "
                          f"{job.result.status:#x}, the specification gives PARAM_ERR alone")
        if rounds.reads(job):
            errors.append(f"job {job.number} ({job.name}): prefetch by a rejected job")
    stray = [entry for entry in rounds.writes(rejected[0])
             if not any(low <= entry[2] < high for low, high in records)]
    if stray:
        errors.append(f"{len(stray)} bursts of the rejected jobs' round outside their records, "
                      f"the first at {stray[0][2]:#x} (ID {stray[0][1]})")

    again = [process.job(3) for process in processes]
    errors += await rounds.run(again)
    for job in again:
        errors += class_errors(job, new_data=False, lost=False)
        if not rounds.reads(job):
            errors.append(f"job {job.number} ({job.name}): no prefetch after the rejected job")
    finish(dut, capture, jobs + rejected + again, errors)
    await block.check_idle()
