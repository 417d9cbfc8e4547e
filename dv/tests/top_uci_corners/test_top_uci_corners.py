# =============================================================================
# test_top_uci_corners.py : UCI corner cases at the top level
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

from alm_model import record, vectors
from alm_model.scenario import tb_job
from tb import uci
from tb.axi import PortLog, long_pauses
from tb.driver import ABORT, ID, ID_VALUE, Block
from tb.harq_capture import HarqCapture
from tb.recovery import Harness
from tb.seeds import rng

P = 64
PAGE = 4096
SLOTS = 8

# Cycles after the ABORT write response, and after an error response, in which
# AWVALID of a later UCI burst of the job may still rise (Interface
# specification, section 6.9)
ABORT_STOP_CYCLES = 4
ERROR_STOP_CYCLES = 2

CORNER_BASE = 0x0500_0000
CORNER_STRIDE = 0x0004_0000
ABOVE_4G = 0x00_FFFF_FFA0
HIGH_BITS = 0xA7_1234_5FE0


# =============================================================================
# Corner sections
# =============================================================================


def table(entries):
    """(REs, DMRS) per symbol from "12", "d6" style entries; d marks a DMRS symbol."""
    out = []
    for entry in entries:
        dmrs = entry.startswith("d")
        out.append((int(entry[1:] if dmrs else entry), int(dmrs)))
    return out


def corner(name, section, mod, layers, where=None, check=None, once=False):
    """One corner: where places the buffer, check asserts the shape it was built for.

    A corner marked once is long and runs in the first pass only.
    """
    return dict(name=name, section=section, mod=mod, layers=layers, where=where, check=check,
                once=once)


def last_re_class(cls):
    def check(classes, punct, section):
        assert classes[-1] == cls, f"last RE is class {classes[-1]}, not {cls}"
    return check


def last_re_punctured_sch(classes, punct, section):
    assert classes[-1] == uci.SCH and punct[-1], "last RE is not a punctured UL-SCH RE"


def whole_symbols_punctured(symbols, cls=None):
    def check(classes, punct, section):
        start = 0
        for l, (res, _) in enumerate(section.symbols[:section.n_symb]):
            if l in symbols:
                assert res and punct[start:start + res].all(), f"symbol {l} not wholly punctured"
                if cls is not None:
                    assert (classes[start:start + res] == cls).all(), f"symbol {l} not all {cls}"
            start += res
    return check


def corners():
    out = []

    # one RE per class; with FH the odd count puts it in the second hop only
    out.append(corner(
        "one RE of each class, all in the second hop, ACK ending a page",
        uci.Section(fh=1, n_symb=14, ack_mode=uci.ACK_FULL, csi1_kind=1, csi2_kind=2, q_ack=1,
                    q_csi1=1, q_csi2=1, symbols=uci.symbol_table(14, {2, 9}, 12)),
        1, 1, where=("page_end", 32)))

    # 32 bytes per RE, so the regions follow each other without a gap
    out.append(corner(
        "one-RE ACK and CSI1 and two-RE CSI2 at 32 bytes per RE, back to back across a page",
        uci.Section(n_symb=7, ack_mode=uci.ACK_FULL, q_ack=1, q_csi1=1, q_csi2=2,
                    symbols=uci.symbol_table(7, {0}, 24, 6)),
        4, 4, where=("page_end", 64)))

    out.append(corner(
        "CSI2 over every reserved RE of symbol 1, all punctured, CSI2 on the last RE",
        uci.Section(n_symb=4, ack_mode=uci.ACK_RESERVED, ack_kind=2, csi1_kind=1, q_rvd=12,
                    q_ack=12, q_csi1=6, q_csi2=30, symbols=table(["d12", "12", "12", "12"])),
        2, 4, check=lambda c, p, s: (last_re_class(uci.CSI2)(c, p, s),
                                     whole_symbols_punctured({1}, uci.CSI2)(c, p, s))))

    out.append(corner(
        "Q'_ACK = Q'_RVD puncturing every RE of symbols 1 and 5, no CSI2",
        uci.Section(fh=1, n_symb=8, ack_mode=uci.ACK_RESERVED, ack_kind=1, q_rvd=24, q_ack=24,
                    q_csi1=5, symbols=uci.symbol_table(8, {0, 4}, 12, 6)),
        3, 2, check=lambda c, p, s: whole_symbols_punctured({1, 5}, uci.SCH)(c, p, s)))

    out.append(corner(
        "CSI1 alone at UCI_ADDR, CSI2 of zero REs, crossing a page",
        uci.Section(n_symb=12, ack_mode=uci.ACK_NONE, q_csi1=7,
                    symbols=uci.symbol_table(12, {3}, 36, 18)),
        3, 3, where=("page_end", 96)))

    out.append(corner(
        "reserved REs only, every class empty",
        uci.Section(n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=1, q_rvd=10,
                    symbols=uci.symbol_table(14, {2, 11}, 24)),
        2, 2))

    out.append(corner(
        "one symbol without DMRS, CSI1 and CSI2 only",
        uci.Section(n_symb=1, ack_mode=uci.ACK_NONE, csi2_kind=1, q_csi1=4, q_csi2=5,
                    symbols=table(["48"])),
        1, 2))

    out.append(corner(
        "fourteen symbols with FH, empty symbols at l_CSI and l_ACK, uneven sizes",
        uci.Section(fh=1, n_symb=14, ack_mode=uci.ACK_FULL, q_ack=13, q_csi1=20, q_csi2=25,
                    symbols=table(["d0", "0", "5", "17", "1", "30", "9",
                                   "d0", "0", "3", "40", "2", "11", "7"])),
        2, 1))

    out.append(corner(
        "a symbol of 4,095 REs, one CSI1 RE spaced by 4,092",
        uci.Section(n_symb=3, ack_mode=uci.ACK_FULL, csi1_kind=2, csi2_kind=1, q_ack=3, q_csi1=1,
                    q_csi2=7, symbols=table(["d0", "4095", "100"])),
        1, 1))

    out.append(corner(
        "ACK ending on the last RE of hop 0 and of the packet, CSI2 on the hop's first symbol",
        uci.Section(fh=1, n_symb=6, ack_mode=uci.ACK_FULL, q_ack=20, q_csi1=10, q_csi2=10,
                    symbols=uci.symbol_table(6, {1, 4}, 10, 6)),
        1, 3, check=last_re_class(uci.ACK)))

    out.append(corner(
        "UCI buffer across the 4 GB boundary",
        uci.Section(fh=1, n_symb=10, ack_mode=uci.ACK_FULL, q_ack=5, q_csi1=6, q_csi2=9,
                    symbols=uci.symbol_table(10, {0, 5}, 24, 12)),
        2, 2, where=("at", ABOVE_4G)))

    out.append(corner(
        "UCI buffer with address bits 39:32 set, one line below a page",
        uci.Section(n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=2, q_rvd=8, q_ack=5,
                    q_csi1=10, q_csi2=20, symbols=uci.symbol_table(14, {2, 11}, 24)),
        4, 1, where=("at", HIGH_BITS)))

    out.append(corner(
        "CSI2 of 9,600 bytes over three pages",
        uci.Section(n_symb=14, ack_mode=uci.ACK_FULL, q_ack=20, q_csi1=30, q_csi2=300,
                    symbols=uci.symbol_table(14, {2, 11}, 48)),
        4, 4, where=("page_end", 2048)))

    out.append(corner(
        "last RE a punctured UL-SCH RE, symbol 2 wholly punctured, CSI2 over reserved REs",
        uci.Section(n_symb=3, ack_mode=uci.ACK_RESERVED, ack_kind=1, csi2_kind=2, q_rvd=24,
                    q_ack=24, q_csi2=5, symbols=table(["d12", "12", "12"])),
        1, 2, check=lambda c, p, s: (last_re_punctured_sch(c, p, s),
                                     whole_symbols_punctured({2}, uci.SCH)(c, p, s))))

    # the CSI2 region passes 64 KB in length and crosses a 64 KB boundary
    out.append(corner(
        "CSI2 of 67,200 bytes",
        uci.Section(n_symb=3, ack_mode=uci.ACK_NONE, q_csi1=50, q_csi2=2100,
                    symbols=table(["d100", "1100", "1100"])),
        4, 4, where=("page_end", 1024), once=True))
    return out


def corner_job(spec, number, seed, rate=0.45):
    section = spec["section"]
    reasons = uci.rejections(section, section.n_re)
    assert not reasons, f"{spec['name']}: section rejected ({reasons})"
    if spec["check"] is not None:
        classes, punct = uci.classify(section)
        spec["check"](classes, punct, section)
    layers, mod = spec["layers"], spec["mod"]
    bg2 = number % 2
    tbs = uci.tbs_for(section, layers, 2 * mod, rate, bg2)
    job = uci.uci_job(tbs, section, bg2=bg2, mod=mod, layers=layers, rv=number % 4, seed=seed,
                      ctx=number % 64, iter_max=8, et_en=1, rnti=0x5A00 + number,
                      n_id=(29 * number) % 1024, scr_offset=0 if number % 3 else 77 * number, p=P)
    job.name = f"{spec['name']}; Qm={2 * mod} NL={layers} A={job.desc.tbs}"
    job.extra["where"] = spec["where"]
    return job


def rejected_jobs():
    """A section over its capacity, a valid section on a bad TB, and junk UCI words with UCI_EN clear."""
    over = uci.Section(fh=1, n_symb=8, ack_mode=uci.ACK_FULL, q_ack=10, q_csi1=20, q_csi2=43,
                       symbols=uci.symbol_table(8, {0, 4}, 12))
    assert uci.rejections(over, over.n_re) == ["STEP_C_HOP_1"], uci.rejections(over, over.n_re)
    first = uci.raw_uci_job(over, name="step C over its capacity in the second hop")
    good = uci.Section(n_symb=7, ack_mode=uci.ACK_FULL, q_ack=10, q_csi1=10, q_csi2=10,
                       symbols=uci.symbol_table(7, {0}, 24, 12))
    second = uci.raw_uci_job(good, name="valid UCI section, ITER_MAX 0", iter_max=0)
    third = tb_job(400, bg2=1, zc=48, mod=2, layers=2, rate=0.4, iter_max=4, et_en=1, ctx=61,
                   seed=6100, name="UCI_EN clear, words 17 to 31 invalid")
    junk = uci.Section(uci_en=0, fh=1, n_symb=0, ack_mode=3, q_ack=0xFFFF, q_csi2=0x0FFF,
                       symbols=[(0xFFF, 1)] * uci.SYMBOLS)
    third.desc = uci.with_section(third.desc, junk)
    third.extra["section"] = junk
    return [first, second, third]


# =============================================================================
# Placement
# =============================================================================


def corner_address(block, job):
    """UCI_ADDR of a corner job: its own area, a page end less some bytes, or a fixed address.

    A fixed address moves up by 4 GB with each job, so that no two jobs share it.
    """
    area = CORNER_BASE + block.number * CORNER_STRIDE
    where = job.extra.get("where")
    if where is None:
        return area
    kind, value = where
    if kind == "page_end":
        return area + PAGE - value
    return value + ((block.number % 64) << 32)


def place(block, job, placer=None):
    """Place a job with its UCI buffer where its corner wants it, guard bytes around."""
    placer = placer or block.place
    section = job.extra.get("section")
    if section is None:
        return placer(job)
    section.uci_addr = corner_address(block, job)
    job.extra["uci_addr"] = section.uci_addr
    job.desc = uci.with_section(job.desc, section)
    _, end = uci.region_span(section, job.desc.layers, job.desc.qm)
    block.memory.write(section.uci_addr, bytes([uci.UCI_GUARD]) * (end - section.uci_addr
                                                                   + uci.GUARD_AFTER))
    n_re = job.extra.get("n_re")
    if n_re is not None:
        job.desc.n_re = n_re
    return placer(job)


async def run(block, jobs, ahead=8):
    """Post jobs at most ahead in front of the last retired one and wait for them all."""
    ahead = min(ahead, block.ring_size - 1)
    base = block.retired
    posted = 0
    while block.retired < base + len(jobs):
        waiting = posted - (block.retired - base)
        if posted < len(jobs) and waiting < ahead:
            batch = jobs[posted:posted + min(len(jobs) - posted, ahead - waiting)]
            for job in batch:
                place(block, job)
            await block.post()
            for job in batch:
                await block.send(job)
            posted += len(batch)
        else:
            await block.completions()
    for job in jobs:
        job.extra["retired"] = True


def harq_pair(ctx, seed):
    """One TB on a context at RV0 with noise and at RV2 with another UCI section."""
    tb = vectors.encode_tb(800, 0, 40, seed=seed)
    first = uci.Section(fh=1, n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=2, q_rvd=30,
                        q_ack=30, q_csi1=20, q_csi2=40, symbols=uci.symbol_table(14, {2, 9}, 24))
    second = uci.Section(n_symb=14, ack_mode=uci.ACK_FULL, q_ack=7, q_csi1=1,
                         symbols=uci.symbol_table(14, {2, 9}, 24))
    jobs = []
    for step, (rv, section) in enumerate(((0, first), (2, second))):
        job = uci.uci_job(800, section, tb=tb, mod=2, layers=2, rv=rv, snr_db=3.0, seed=seed + step,
                          ctx=ctx, iter_max=10, et_en=1, new_ctx=int(step == 0), ndi=1,
                          rnti=0x3A00 + ctx, n_id=ctx, p=P)
        job.name = f"HARQ pair on context {ctx}, RV{rv}"
        job.noiseless = False
        jobs.append(job)
    return jobs


def full_checks(block, jobs, capture, harq=None):
    failures = uci.check_jobs(block, jobs, capture)
    for job in jobs:
        failures += [f"job {job.number}: {e}" for e in uci.model_classes_errors(job)]
    if harq is not None:
        failures += harq.check(jobs)
    return failures


# =============================================================================
# Sections at their corners on every slot
# =============================================================================


@cocotb.test()
async def corner_sections_on_every_slot(dut):
    """Every corner section twice over, so each lands on several job slots, with rejected
    jobs between UCI jobs and a HARQ pair; regions, records, payloads and soft buffers exact."""
    block = Block(dut, P, ring_size=16, read_latency=30, write_latency=60)
    await block.start(3_000_000)
    capture = uci.UciCapture(dut).start()
    harq = HarqCapture(dut).start()
    block.memory.backpressure(0.15, salt=71)
    await block.configure()

    specs = corners()
    jobs = [corner_job(spec, n, 7000 + n) for n, spec in enumerate(specs)]
    rejected = rejected_jobs()
    first, second = harq_pair(44, 7300)
    order = jobs[:3] + [rejected[0]] + jobs[3:6] + [first] + jobs[6:8] + [rejected[1]] \
        + jobs[8:10] + [rejected[2]] + jobs[10:] + [second]
    # the second pass shifts every corner by one slot against the first
    again = [corner_job(spec, len(specs) + n, 7500 + n) for n, spec in enumerate(specs)
             if not spec["once"]]
    order += again[1:] + again[:1]
    assert len(order) > 2 * SLOTS
    await run(block, order)
    failures = full_checks(block, order, capture, harq)
    for job in rejected:
        if not job.result.status & record.PARAM_ERR and job is not rejected[2]:
            failures.append(f"{job.name}: the model does not reject it")
    for job in order:
        if job.noiseless and not job.result.status & record.TB_CRC_OK:
            failures.append(f"job {job.number} ({job.name}): model TB CRC failed")
    dut._log.info("%d jobs, %d UCI bursts", len(order), len(capture.bursts))
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()


# =============================================================================
# Write responses out of order and long stalls
# =============================================================================


def interleaved_job(number, symbols, seed):
    """HARQ-ACK, CSI1 and CSI2 in turn on symbol 1 (two layers, 256-QAM)."""
    section = uci.Section(n_symb=symbols, ack_mode=uci.ACK_FULL, q_ack=40, q_csi1=40, q_csi2=120,
                          symbols=uci.symbol_table(symbols, {0}, 120, 0))
    tbs = uci.tbs_for(section, 2, 8, 0.45, 0)
    job = uci.uci_job(tbs, section, mod=4, layers=2, seed=seed, ctx=20 + number, iter_max=6,
                      et_en=1, rnti=0x5B00 + number, n_id=number, p=P)
    job.extra["where"] = ("page_end", 32 * (number % 5 + 1))
    return job


@cocotb.test()
async def reordered_responses_and_long_stalls(dut):
    """Write responses of IDs 2, 3 and 4 overtaking one another, with stalls of hundreds of
    cycles on AW, W and B; every job exact and each record after its UCI responses."""
    draw = rng(83)
    delays = {2: (0, 700), 3: (0, 900), 4: (0, 300)}

    def delay(awid):
        low, high = delays.get(awid, (0, 0))
        return draw.randint(low, high)

    block = Block(dut, P, ring_size=12, read_latency=40, write_latency=10, write_delay=delay)
    await block.start(4_000_000)
    capture = uci.UciCapture(dut).start()
    log = PortLog(dut).start()
    harq = HarqCapture(dut).start()
    channels = (block.memory.write_if.aw_channel, block.memory.write_if.w_channel,
                block.memory.write_if.b_channel)
    for index, channel in enumerate(channels):
        channel.set_pause_generator(long_pauses(1500, 800, 910 + index))
    await block.configure()

    specs = corners()
    jobs = [interleaved_job(0, 4, 8100), corner_job(specs[1], 1, 8110),
            tb_job(600, bg2=0, zc=32, mod=2, layers=2, rate=0.5, iter_max=6, et_en=1, ctx=31,
                   seed=8120, name="plain"),
            interleaved_job(3, 5, 8130), corner_job(specs[2], 4, 8140)]
    first, second = harq_pair(45, 8150)
    jobs += [first, corner_job(specs[4], 6, 8160), interleaved_job(7, 4, 8170), second,
             corner_job(specs[9], 9, 8180)]
    await run(block, jobs, ahead=6)
    failures = full_checks(block, jobs, capture, harq)

    overtaken = order_changes(log)
    dut._log.info("%d UCI bursts, %d of them answered out of AW order against another ID",
                  len(capture.bursts), overtaken)
    if not overtaken:
        failures.append("no UCI write response returned out of AW order against another ID")
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()


def order_changes(log):
    """UCI bursts whose response passed, or was passed by, that of a burst of another ID.

    Each ID answers in AW order, so the n-th response of an ID belongs to its
    n-th address.
    """
    pairs = {}
    for ident in {entry[1] for entry in log.aw}:
        taken = [entry[0] for entry in log.aw if entry[1] == ident]
        answered = [entry[0] for entry in log.b if entry[1] == ident]
        pairs[ident] = list(zip(taken, answered))
    others = [pair for ident, found in pairs.items() if ident != uci.UCI_ID for pair in found]
    count = 0
    for taken, answered in pairs.get(uci.UCI_ID, []):
        if any((other_taken > taken) != (other_answered > answered)
               for other_taken, other_answered in others):
            count += 1
    return count


# =============================================================================
# Abort of the job after a UCI job
# =============================================================================


def heavy_job(number, seed, reserved=False, layers=4, mod=4):
    if reserved:
        section = uci.Section(n_symb=4, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_ONE, q_rvd=60,
                              q_ack=40, q_csi1=40, q_csi2=150,
                              symbols=uci.symbol_table(4, {0}, 120, 0))
    else:
        section = uci.Section(n_symb=4, ack_mode=uci.ACK_FULL, q_ack=40, q_csi1=40, q_csi2=120,
                              symbols=uci.symbol_table(4, {0}, 120, 0))
    tbs = uci.tbs_for(section, layers, 2 * mod, 0.3, 0)
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=seed, ctx=number, iter_max=6,
                       et_en=1, rnti=0x5C00 + number, n_id=number, p=P, new_ctx=1, ndi=1,
                       name=f"heavy UCI job {number}{' reserved' if reserved else ''}")


def plain(number, seed):
    return tb_job(600, bg2=1, zc=64, mod=2, layers=2, rate=0.3, iter_max=4, et_en=1, ctx=number,
                  seed=seed, rnti=0x5D00 + number, new_ctx=1, ndi=1, name=f"plain job {number}")


async def harness_start(dut, salt, write_latency=60):
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=write_latency)
    await harness.start(3_000_000, salt=salt)
    capture = uci.UciCapture(dut).start()
    harness.memory.backpressure(0.2, salt=salt)
    return harness, capture


def harness_place(harness, jobs, faults=None):
    for position, job in enumerate(jobs):
        chosen = (faults or {}).get(position)
        place(harness.block, job, placer=lambda j, f=chosen: harness.place(j, f))


def exact_errors(harness, job):
    errors = harness.check_exact(job) + uci.region_errors(harness.block, job)
    return errors + uci.sign_check(harness.block, job)


async def settle(harness, capture, failures, complete):
    failures += harness.check_softbufs()
    failures += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    failures += uci.burst_errors(capture, harness.block.jobs, complete)
    assert not failures, "\n".join(failures[:40])


def victim_errors(harness, capture, victim, mark):
    block = harness.block
    errors, decoded = harness.check_aborted(victim)
    if harness.writeback_beats(victim) < harness.full_writeback_beats(victim):
        harness.uncertain_softbufs(victim)
    if "section" in victim.extra:
        errors += uci.partial_region_errors(block, victim, capture)
        late, _ = uci.late_bursts(capture, victim, mark, ABORT_STOP_CYCLES)
        errors += [f"UCI burst at {burst.address:#x} raised {burst.raised - mark} cycles after "
                   f"the ABORT response" for burst in late]
    return errors, decoded


@cocotb.test()
async def abort_of_the_job_after_a_uci_job(dut):
    """ABORT of the job that follows a UCI job while that job's UCI writes are in flight: the
    UCI job and the jobs after the victim exact, the victim within the stop bound."""
    harness, capture = await harness_start(dut, 61, write_latency=250)
    block = harness.block
    draw = rng(67)
    complete = []
    for trial in range(4):
        base = 10 * trial
        writer = heavy_job(base + 1, 9000 + base, reserved=trial % 2 == 1)
        victim = heavy_job(base + 2, 9050 + base, layers=2) if trial % 2 == 0 \
            else plain(base + 2, 9050 + base)
        after = corner_job(corners()[trial], base + 3, 9080 + base)
        jobs = [writer, victim, after, plain(base + 4, 9090 + base)]
        harness_place(harness, jobs)
        done = block.retired
        await harness.post()
        for job in jobs:
            await block.send(job)
        for _ in range(60_000):
            if capture.of_job(writer):
                break
            await harness.wait_cycles(1)
        else:
            raise AssertionError("the UCI job wrote no UCI burst")
        await harness.wait_cycles(draw.randrange(0, 40))
        open_bursts = sum(1 for burst in capture.of_job(writer) if burst.answered is None)
        await harness.abort(victim.index)
        mark = capture.last_write(ABORT)
        await block.wait_completed(done + len(jobs))

        failures = []
        for job in jobs:
            job.extra["retired"] = True
            if job is victim:
                continue
            complete.append(job)
            failures += [f"trial {trial} job {job.number} ({job.name}): {e}"
                         for e in exact_errors(harness, job)]
        errors, decoded = victim_errors(harness, capture, victim, mark)
        failures += [f"trial {trial} victim {victim.number}: {e}" for e in errors]
        cocotb.log.info("trial %d: abort at cycle %d with %d UCI bursts of the job before it "
                        "unanswered, %d of %d victim CBs decoded", trial, mark, open_bursts,
                        decoded, victim.result.params.c)
        if not open_bursts:
            failures.append(f"trial {trial}: the UCI job had no burst in flight at the abort")
        await settle(harness, capture, failures, complete)


# =============================================================================
# Error on the last UCI burst, then the slot reused
# =============================================================================


@cocotb.test()
async def error_on_the_last_uci_burst(dut):
    """SLVERR and DECERR on the last UCI burst of a job, another UCI job close behind, then
    enough UCI jobs to reuse the failing job's slot: UCI_WR_ERR on the failing job only."""
    harness, capture = await harness_start(dut, 71)
    block = harness.block
    complete = []
    specs = corners()
    for round_, (spec, response) in enumerate(((specs[2], AxiResp.SLVERR),
                                               (specs[9], AxiResp.DECERR))):
        base = 20 * round_
        failing = corner_job(spec, base + 1, 9500 + base)
        jobs = [corner_job(specs[4], base, 9400 + base), failing,
                interleaved_job(base + 2, 4, 9600 + base)]
        jobs += [corner_job(specs[(n + 5) % len(specs)], base + 3 + n, 9700 + base + n)
                 for n in range(SLOTS)]
        cls = last_uci_class(failing)
        lines = []

        def arm():
            if lines:
                return
            address, length = uci.job_regions(failing)[cls]
            lines.append(address + (length - 1) // 32 * 32)
            harness.memory.fail_writes(lines[0], lines[0] + 32, response, count=1)

        await harness_run(harness, jobs, {1: {"uci_error": (cls,)}}, arm)
        last_line = lines[0]
        harness.memory.clear_errors()

        failures = []
        failed = [burst for burst in capture.of_job(failing) if burst.resp not in (None, 0)]
        last = max((burst.taken, burst) for burst in capture.of_job(failing))[1] \
            if capture.of_job(failing) else None
        if len(failed) != 1 or failed[0] is not last:
            failures.append(f"round {round_}: failed UCI bursts {[hex(b.address) for b in failed]},"
                            f" expected only the job's last, at {last_line:#x}")
        for job in jobs:
            job.extra["retired"] = True
            if job is failing:
                errors = harness.check_exact(job) + uci.partial_region_errors(block, job, capture)
            else:
                complete.append(job)
                errors = exact_errors(harness, job)
            failures += [f"round {round_} job {job.number} ({job.name}): {e}" for e in errors]
        if not failing.result.status & record.UCI_WR_ERR:
            failures.append(f"round {round_}: the model does not flag UCI_WR_ERR")
        cocotb.log.info("round %d: error on the %s burst at %#x, the next UCI job's first burst "
                        "%d cycles after the error response", round_, uci.CLASS_NAMES[cls],
                        last_line, next_gap(capture, jobs[2], failed))
        await settle(harness, capture, failures, complete)


def last_uci_class(job):
    """Class of the job's last UCI LLRs in packet order; a punctured RE feeds HARQ-ACK."""
    tx = job.extra["uci"]
    last = None
    for cls, cut in zip(tx.classes, tx.punct):
        if cls != uci.SCH:
            last = cls
        elif cut:
            last = uci.ACK
    return last


async def harness_run(harness, jobs, faults=None, arm=None):
    """Place, post and send jobs in batches that the ring holds, and wait for them.

    arm is called after each batch is placed and before it is posted.
    """
    block = harness.block
    room = block.ring_size - 1
    for start in range(0, len(jobs), room):
        batch = jobs[start:start + room]
        chosen = {n - start: f for n, f in (faults or {}).items() if start <= n < start + room}
        harness_place(harness, batch, chosen)
        if arm is not None:
            arm()
        done = block.retired
        await harness.post()
        for job in batch:
            await block.send(job)
        await block.wait_completed(done + len(batch))


def next_gap(capture, job, failed):
    bursts = capture.of_job(job)
    if not bursts or not failed or failed[0].answered is None:
        return -1
    return bursts[0].raised - failed[0].answered


# =============================================================================
# Reset in the middle of a UCI burst
# =============================================================================


@cocotb.test()
async def reset_inside_a_uci_burst(dut):
    """A reset while a UCI burst is part way through W; a read in the first cycle after, and
    corner jobs after it exact, with nothing written into the discarded jobs' buffers."""
    block = Block(dut, P, read_latency=30, write_latency=80)
    await block.start(2_000_000)
    capture = uci.UciCapture(dut).start()
    block.memory.write_if.w_channel.set_pause_generator(long_pauses(3, 6, 1010))
    await block.configure()
    busy = [heavy_job(50 + n, 9900 + n, reserved=n % 2 == 1) for n in range(4)]
    for job in busy:
        place(block, job)
    await block.post()
    for job in busy:
        await block.send(job)
    for _ in range(60_000):
        await RisingEdge(dut.clk)
        if capture.waiting and capture.waiting[0][0] == uci.UCI_ID \
                and 0 < len(capture.waiting[0][1].beats) < capture.waiting[0][1].length:
            break
    else:
        raise AssertionError("no UCI burst seen part way through W")
    value = await block.reset(first_read=ID)
    writes_before = len(block.memory.writes)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    # clearing the generator leaves the channel's last pause value, which may hold WREADY low
    block.memory.write_if.w_channel.clear_pause_generator()
    block.memory.write_if.w_channel.pause = False
    capture.bursts.clear()

    await block.configure()
    specs = corners()
    after = [corner_job(specs[n], 60 + n, 9950 + n) for n in (0, 2, 3, 9)]
    await run(block, after)
    failures = full_checks(block, after, capture)
    areas = []
    for job in busy:
        start, end = uci.region_span(job.extra["section"], job.desc.layers, job.desc.qm)
        areas += [(job.desc.record_addr & ~0xFF, 256), (job.desc.out_addr, job.desc.tbs // 8),
                  (start, end - start)]
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            if address < start + size and start < address + 32 * length:
                failures.append(f"write to {address:#x} after the reset lands in a discarded "
                                f"job's output")
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()
