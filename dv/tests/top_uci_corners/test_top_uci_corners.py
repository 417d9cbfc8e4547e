# =============================================================================
# test_top_uci_corners.py : UCI corner cases at the top level
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

from alm_model import record, vectors
from alm_model.scenario import tb_job
from tb import uci
from tb.axi import PortLog, long_pauses, random_pauses
from tb.driver import (ABORT, ID, ID_VALUE, IRQ_DESC_ERR, IRQ_STATUS, RECORD_GUARD, Block,
                       ring_address)
from tb.harq_capture import HarqCapture
from tb.recovery import ABORT_ALL, CTRL, DESC_ERR, ENABLE, HALTED, SKIP, STATUS, Harness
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
ACROSS_4G = 0x00_FFFF_FFA0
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

    A corner marked once is long, and the soak leaves it out.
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
        2, 2, where=("at", ACROSS_4G)))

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
        1, 3, check=lambda c, p, s: (last_re_punctured_sch(c, p, s),
                                     whole_symbols_punctured({2}, uci.SCH)(c, p, s))))

    # 12 LLRs per RE, so the last beat of each class spills into a new line
    out.append(corner(
        "ACK and CSI2 without CSI1, each class's last beat spilling into a new line",
        uci.Section(n_symb=5, ack_mode=uci.ACK_FULL, q_ack=3, q_csi2=11,
                    symbols=table(["d0", "24", "24", "24", "24"])),
        3, 2))

    out.append(corner(
        "no REs on l_CSI = 0 nor on l_ACK, reserved REs, CSI1 spilling",
        uci.Section(n_symb=6, ack_mode=uci.ACK_RESERVED, ack_kind=2, q_rvd=6, q_ack=3, q_csi1=3,
                    q_csi2=8, symbols=table(["0", "d6", "0", "24", "24", "24"])),
        3, 2))

    # one UL-SCH RE, so E is NL * Qm and the CB splitter's last beat is first or last
    out.append(corner(
        "a single UL-SCH RE, first in the packet",
        uci.Section(n_symb=2, ack_mode=uci.ACK_NONE, q_csi1=24, symbols=table(["d1", "24"])),
        4, 4))
    out.append(corner(
        "a single UL-SCH RE, last in the packet",
        uci.Section(n_symb=2, ack_mode=uci.ACK_NONE, csi1_kind=1, q_csi1=24,
                    symbols=table(["24", "d1"])),
        2, 3, check=last_re_class(uci.SCH)))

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
    # some jobs cross 2^24 in the scrambling sequence
    scr_offset = (1 << 24) - 41 if number % 5 == 4 else 0 if number % 3 else 77 * number
    job = uci.uci_job(tbs, section, bg2=bg2, mod=mod, layers=layers, rv=number % 4, seed=seed,
                      ctx=number % 64, iter_max=8, et_en=1, rnti=0x5A00 + number,
                      n_id=(29 * number) % 1024, scr_offset=scr_offset, p=P)
    job.name = f"{spec['name']}; Qm={2 * mod} NL={layers} A={job.desc.tbs}"
    job.extra["where"] = spec["where"]

    # a TB above rate 1/2, or with most of its UL-SCH REs punctured, need not decode
    classes, punct = uci.classify(section)
    erased = int(((classes == uci.SCH) & (punct == 1)).sum())
    sch = uci.n_re_sch(section, section.n_re)
    if 3 * erased > sch or layers * 2 * mod * sch < 2 * (job.desc.tbs + 24):
        job.noiseless = False
    return job


def rejected_jobs():
    """A section over its capacity, a valid section on a bad TB, junk UCI words with UCI_EN
    clear, and sections whose capacity sums wrap in 16 bits."""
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
    return [first, second, third] + wrapping_jobs()


def wrapping_jobs():
    """Sections over capacity whose sums of counts wrap to a small value in 16 bits."""
    out = []
    symbols = table(["d0", "12"])
    for name, mode, q_ack, q_rvd, q_csi1, q_csi2, rule in (
            ("step B, Q'_ACK + Q'_CSI1 = 2^16", uci.ACK_FULL, 12, 0, (1 << 16) - 12, 0, "STEP_"),
            ("step C, Q'_ACK + Q'_CSI2 = 2^16", uci.ACK_FULL, 12, 0, 0, (1 << 16) - 12, "STEP_C"),
            ("step C over reserved REs, Q'_CSI1 + Q'_CSI2 = 2^16", uci.ACK_RESERVED, 1, 6, 6,
             (1 << 16) - 6, "STEP_C")):
        section = uci.Section(n_symb=2, ack_mode=mode, q_ack=q_ack, q_rvd=q_rvd, q_csi1=q_csi1,
                              q_csi2=q_csi2, symbols=symbols)
        reasons = uci.rejections(section, section.n_re)
        assert reasons and all(reason.startswith(rule) for reason in reasons), f"{name}: {reasons}"
        out.append(uci.raw_uci_job(section, name=f"{name}, rejected", mod=1))
    return out


# =============================================================================
# Placement
# =============================================================================

# Reserved bits of each descriptor word, and the low byte of RECORD_ADDR, which
# the block ignores (Interface specification, section 4)
RESERVED = {0: 0xFF00_0000, 2: 0xF0C0_FE00, 3: 0xFF00_0000, 4: 0xFC00_0000, 6: 0xFFFF_FF00,
            8: 0xFFFF_FF00, 9: 0x0000_00FF, 10: 0xFFFF_FF00, 12: 0xFF00_0000, 13: 0xFFFE_FE00,
            14: 0xFFFF_FFFF, 15: 0xFFFF_FFFF, 16: 0xFFFF_000C, 20: 0xFFFF_FF00,
            28: 0xFFFF_FFFF, 29: 0xFFFF_FFFF, 30: 0xFFFF_FFFF, 31: 0xFFFF_FFFF}
SYMBOL_RESERVED = 0x7000


def fill_reserved(desc, seed):
    """Make the descriptor pack with random reserved bits and random SYMBOL entries past N_SYMB.

    The fields keep their values, so the model sees the descriptor the block must act on.
    """
    draw = random.Random(seed)
    junk = {index: draw.getrandbits(32) & mask for index, mask in RESERVED.items()}
    entries = [draw.getrandbits(16) for _ in range(uci.SYMBOLS)]
    plain_pack = desc.pack

    def pack():
        data = bytearray(plain_pack())
        words = [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(32)]
        for index, bits in junk.items():
            words[index] |= bits
        n_symb = words[16] >> 4 & 15
        for l in range(uci.SYMBOLS):
            shift = 16 * (l % 2)
            if l >= n_symb:
                words[21 + l // 2] = words[21 + l // 2] & ~(0xFFFF << shift) | entries[l] << shift
            else:
                words[21 + l // 2] |= (entries[l] & SYMBOL_RESERVED) << shift
        return b"".join(word.to_bytes(4, "little") for word in words)

    desc.pack = pack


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
    if "reserved_bits" in job.extra:
        fill_reserved(job.desc, job.extra["reserved_bits"])
    _, end = uci.region_span(section, job.desc.layers, job.desc.qm)
    block.memory.write(section.uci_addr, bytes([uci.UCI_GUARD]) * (end - section.uci_addr
                                                                   + uci.GUARD_AFTER))
    n_re = job.extra.get("n_re")
    if n_re is not None:
        job.desc.n_re = n_re
    return placer(job)


async def run(block, jobs, ahead=8):
    """uci.run with each job placed where its corner wants it."""
    await uci.run(block, jobs, ahead, place_job=place)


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
    """Every corner section with rejected jobs between UCI jobs and a HARQ pair, more jobs
    than two rounds of the job slots, every other one with its reserved descriptor bits set
    at random; then UCI in the padding of short packets and LLR_CLIP = 0. Regions, records,
    payloads and soft buffers exact."""
    block = Block(dut, P, ring_size=16, read_latency=30, write_latency=60)
    await block.start(3_000_000)
    capture = uci.UciCapture(dut).start()
    block.memory.backpressure(0.15, salt=71)
    await block.configure()

    # the three-page CSI2 corner is written whole in reordered_responses_and_long_stalls
    specs = corners()
    jobs = [corner_job(spec, n, 7000 + n) for n, spec in enumerate(specs) if n != 12]
    for n, job in enumerate(jobs[1::2]):
        job.extra["reserved_bits"] = 7700 + n
    rejected = rejected_jobs()
    first, second = harq_pair(44, 7300)
    order = jobs[:3] + [rejected[0]] + jobs[3:6] + [first] + jobs[6:8] + [rejected[1]] \
        + jobs[8:10] + [rejected[2]] + jobs[10:13] + rejected[3:5] + jobs[13:16] \
        + [rejected[5]] + jobs[16:] + [second]
    assert len(order) > 2 * SLOTS
    await run(block, order)

    # packets ending inside the first RE and just before the first UCI RE, so UCI lies in
    # the padding; then LLR_CLIP = 0, which gives zero LLRs
    short = [corner_job(specs[2], 40, 7800), corner_job(specs[1], 41, 7801)]
    uci.resize(short[0], 1)
    classes, punct = uci.classify(short[1].extra["section"])
    first_uci = next(n for n in range(len(classes)) if classes[n] != uci.SCH or punct[n])
    uci.resize(short[1], first_uci * 2)
    await run(block, short)
    await block.set_llr(0, 1)
    zero = [corner_job(specs[0], 42, 7802), corner_job(specs[14], 43, 7803)]
    for job in zero:
        job.noiseless = False
        job.extra["clean"] = False
    await run(block, zero)
    await block.set_llr(127, 1)
    order += short + zero
    failures = full_checks(block, order, capture)
    for job in short:
        if not job.result.status & record.INPUT_SHORT:
            failures.append(f"job {job.number}: the model does not flag INPUT_SHORT")
    for job in zero:
        if any(region.data.count(0) != len(region.data) for region in job.result.uci_regions):
            failures.append(f"job {job.number}: the model gives UCI LLRs other than zero "
                            f"with LLR_CLIP = 0")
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
    cycles on AW, W and B and UCI responses held long enough to fill the block's queue of 16
    bursts; every job exact and each record after its UCI responses."""
    draw = rng(83)
    delays = {2: (0, 700), 3: (0, 900), 4: (0, 300)}

    def delay(awid):
        low, high = delays.get(awid, (0, 0))
        if awid == uci.UCI_ID and draw.random() < 0.08:
            return 2500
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
    jobs += [first, corner_job(specs[12], 6, 8160), interleaved_job(7, 4, 8170), second,
             corner_job(specs[9], 9, 8180), corner_job(specs[3], 10, 8190),
             corner_job(specs[13], 11, 8200)]
    await run(block, jobs, ahead=6)
    failures = full_checks(block, jobs, capture, harq)

    overtaken = order_changes(log)
    deepest = most_outstanding(capture)
    dut._log.info("%d UCI bursts, %d of them answered out of AW order against another ID, at "
                  "most %d awaiting a response", len(capture.bursts), overtaken, deepest)
    if not overtaken:
        failures.append("no UCI write response returned out of AW order against another ID")
    if deepest < 16:
        failures.append(f"at most {deepest} UCI bursts awaited a response, the case needs 16")
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()


@cocotb.test()
async def responses_held_across_nine_jobs(dut):
    """B held until the block stops issuing UCI bursts of several small UCI jobs, 16 of them
    awaiting a response, then W held for 12,000 cycles inside a UCI burst; every job exact."""
    block = Block(dut, P, ring_size=12, read_latency=30, write_latency=30)
    await block.start(2_000_000)
    capture = uci.UciCapture(dut).start()
    write_if = block.memory.write_if
    b_gate, w_gate = Gate(random_pauses(0.0, 1)), Gate(random_pauses(0.1, 2))
    write_if.b_channel.set_pause_generator(b_gate)
    write_if.w_channel.set_pause_generator(w_gate)
    await block.configure()
    specs = corners()
    jobs = [corner_job(specs[(0, 1, 6)[n % 3]], 70 + n, 9870 + n) for n in range(9)]
    b_gate.closed = True
    runner = cocotb.start_soon(run(block, jobs, ahead=8))

    # B held: the block must stop at 16 UCI bursts awaiting a response
    quiet = 0
    last = 0
    while quiet < 3000:
        await RisingEdge(dut.clk)
        quiet = quiet + 1 if len(capture.bursts) == last else 0
        last = len(capture.bursts)
    waiting = sum(1 for burst in capture.bursts if burst.answered is None)
    owners = {job.number for job in jobs for burst in capture.of_job(job)}
    b_gate.closed = False

    # W held inside a UCI burst
    held = False
    while not runner.done():
        await RisingEdge(dut.clk)
        if capture.waiting and capture.waiting[0][0] == uci.UCI_ID \
                and 0 < len(capture.waiting[0][1].beats) < capture.waiting[0][1].length:
            w_gate.closed = True
            for _ in range(12_000):
                await RisingEdge(dut.clk)
            w_gate.closed = False
            held = True
            break
    await runner
    failures = full_checks(block, jobs, capture)
    dut._log.info("B held: %d UCI bursts of %d jobs awaited a response when the block stopped; "
                  "W held inside a burst: %s", waiting, len(owners), held)
    if waiting < 16:
        failures.append(f"{waiting} UCI bursts awaited a response with B held, the case needs 16")
    if not held:
        failures.append("no UCI burst was part way through W after B was released")
    assert not failures, "\n".join(failures[:40])
    await block.check_idle()


@cocotb.test()
async def small_uci_jobs_back_to_back(dut):
    """Twenty small UCI jobs and rejected jobs back to back with fifteen in flight, a fast
    memory and a stream at full rate, so job turnover rather than data sets the pace."""
    block = Block(dut, P, ring_size=16, read_latency=4, write_latency=4)
    await block.start(1_000_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    specs = corners()
    jobs = []
    for n in range(20):
        if n % 7 == 3:
            jobs.append(wrapping_jobs()[n % 3])
        else:
            jobs.append(corner_job(specs[(0, 6, 16, 17, 13)[n % 5]], 100 + n, 9950 + n))
    await run(block, jobs, ahead=15)
    failures = full_checks(block, jobs, capture)
    assert not failures, "\n".join(failures[:40])
    await uci.drain(block, sum(len(job.beats) for job in block.jobs))
    await block.check_idle()


def most_outstanding(capture):
    """Most UCI bursts between their address handshake and their response at any cycle."""
    events = []
    for burst in capture.bursts:
        events.append((burst.taken, 1))
        if burst.answered is not None:
            events.append((burst.answered, -1))
    deepest = depth = 0
    for _, step in sorted(events, key=lambda event: (event[0], event[1])):
        depth += step
        deepest = max(deepest, depth)
    return deepest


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
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=seed, ctx=number % 64,
                       iter_max=6, et_en=1, rnti=0x5C00 + number, n_id=number, p=P, new_ctx=1,
                       ndi=1, name=f"heavy UCI job {number}{' reserved' if reserved else ''}")


def plain(number, seed):
    return tb_job(600, bg2=1, zc=64, mod=2, layers=2, rate=0.3, iter_max=4, et_en=1,
                  ctx=number % 64, seed=seed, rnti=0x5D00 + number, new_ctx=1, ndi=1,
                  name=f"plain job {number}")


class Gate:
    """Pause generator that holds its channel while closed and follows inner otherwise."""

    def __init__(self, inner):
        self.closed = False
        self.inner = inner

    def __iter__(self):
        return self

    def __next__(self):
        paused = next(self.inner)
        return self.closed or paused


async def harness_start(dut, salt, write_latency=60):
    """A harness with random backpressure, AW behind a gate that the test can close."""
    harness = Harness(dut, P, ring_size=8, read_latency=40, write_latency=write_latency)
    await harness.start(3_000_000, salt=salt)
    capture = uci.UciCapture(dut).start()
    harness.memory.backpressure(0.2, salt=salt)
    gate = Gate(random_pauses(0.2, salt + 2))
    harness.memory.write_if.aw_channel.set_pause_generator(gate)
    return harness, capture, gate


async def settle(harness, capture, failures, complete):
    failures += await uci.settle_errors(harness, capture, complete)
    assert not failures, "\n".join(failures[:40])


def victim_errors(harness, capture, victim, mark):
    block = harness.block
    errors, decoded = uci.aborted_errors(harness, victim)
    if "section" in victim.extra:
        errors += uci.partial_region_errors(block, victim, capture)
        late, _ = uci.late_bursts(capture, victim, mark, ABORT_STOP_CYCLES)
        errors += [f"UCI burst at {burst.address:#x} raised {burst.raised - mark} cycles after "
                   f"the ABORT response" for burst in late]
    return errors, decoded


@cocotb.test()
async def abort_of_the_job_after_a_uci_job(dut):
    """ABORT of the job that follows a UCI job while that job's UCI writes are in flight, in
    the last two trials with AW held so that its bursts wait in the block: the UCI job and
    the jobs after the victim exact, the victim within the stop bound. Then ABORT with ALL
    over three UCI jobs, each within the bound."""
    harness, capture, gate = await harness_start(dut, 61, write_latency=250)
    block = harness.block
    draw = rng(67)
    complete = []
    for trial in range(4):
        held = trial >= 2
        base = 10 * trial
        writer = heavy_job(base + 1, 9000 + base, reserved=trial % 2 == 1)
        victim = heavy_job(base + 2, 9050 + base, layers=2) if trial % 2 == 0 \
            else plain(base + 2, 9050 + base)
        after = corner_job(corners()[trial], base + 3, 9080 + base)
        jobs = [writer, victim, after, plain(base + 4, 9090 + base)]
        uci.place_all(harness, jobs, place_job=place)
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
        gate.closed = held
        await harness.wait_cycles(draw.randrange(0, 40))
        open_bursts = sum(1 for burst in capture.of_job(writer) if burst.answered is None)
        await harness.abort(victim.index)
        mark = capture.last_write(ABORT)
        if held:
            await harness.wait_cycles(200)
            gate.closed = False
        await block.wait_completed(done + len(jobs))

        failures = []
        for job in jobs:
            job.extra["retired"] = True
            if job is victim:
                continue
            complete.append(job)
            failures += [f"trial {trial} job {job.number} ({job.name}): {e}"
                         for e in uci.exact_errors(harness, job)]
        errors, decoded = victim_errors(harness, capture, victim, mark)
        failures += [f"trial {trial} victim {victim.number}: {e}" for e in errors]
        cocotb.log.info("trial %d: abort at cycle %d with %d UCI bursts of the job before it "
                        "unanswered%s, %d of %d victim CBs decoded", trial, mark, open_bursts,
                        " and AW held" if held else "", decoded, victim.result.params.c)
        if not open_bursts:
            failures.append(f"trial {trial}: the UCI job had no burst in flight at the abort")
        await settle(harness, capture, failures, complete)

    # ABORT with ALL while the first of three UCI jobs writes its UCI
    jobs = [heavy_job(90, 9190), heavy_job(91, 9191, reserved=True, layers=2),
            corner_job(corners()[12], 92, 9192)]
    uci.place_all(harness, jobs, place_job=place)
    done = block.retired
    await harness.post()
    for job in jobs:
        await block.send(job)
    for _ in range(60_000):
        if capture.of_job(jobs[0]):
            break
        await harness.wait_cycles(1)
    else:
        raise AssertionError("the first UCI job wrote no UCI burst")
    await harness.abort(ABORT_ALL)
    mark = capture.last_write(ABORT)
    await block.wait_completed(done + len(jobs))
    failures = []
    for job in jobs:
        job.extra["retired"] = True
        errors, decoded = victim_errors(harness, capture, job, mark)
        failures += [f"ABORT ALL, job {job.number} ({job.name}): {e}" for e in errors]
        cocotb.log.info("ABORT ALL at cycle %d: job %d decoded %d of %d CBs, wrote %d UCI beats",
                        mark, job.number, decoded, job.result.params.c,
                        sum(burst.length for burst in capture.of_job(job)))
    await settle(harness, capture, failures, complete)


# =============================================================================
# Error on the last UCI burst, then the slot reused
# =============================================================================


@cocotb.test()
async def error_on_the_last_uci_burst(dut):
    """SLVERR and DECERR on the last UCI burst of a job, another UCI job close behind, then
    enough UCI jobs to reuse the failing job's slot: UCI_WR_ERR on the failing job only. In
    the second round AW is held from the failing burst's address until after its response,
    so the next job's bursts wait in the block when the error arrives."""
    harness, capture, gate = await harness_start(dut, 71)
    block = harness.block
    complete = []
    specs = corners()
    for round_, (spec, response) in enumerate(((specs[2], AxiResp.SLVERR),
                                               (specs[9], AxiResp.DECERR))):
        base = 20 * round_
        failing = corner_job(spec, base + 1, 9500 + base)
        jobs = [corner_job(specs[4], base, 9400 + base), failing,
                interleaved_job(base + 2, 4, 9600 + base)]
        if round_ == 0:
            jobs += [corner_job(specs[(0, 6, 1, 14)[n % 4]], base + 3 + n, 9700 + base + n)
                     for n in range(SLOTS)]
        cls = last_uci_class(failing)
        lines = []

        def arm():
            if lines:
                return
            address, length = uci.job_regions(failing)[cls]
            lines.append(address + (length - 1) // 32 * 32)
            harness.memory.fail_writes(lines[0], lines[0] + 32, response, count=1)

        held = []
        holder = cocotb.start_soon(hold_after(harness, capture, gate, lines, 300, held)) \
            if round_ == 1 else None
        await harness_run(harness, jobs, {1: {"uci_error": (cls,)}}, arm)
        last_line = lines[0]
        failures_reach = []
        if holder is not None:
            if not held:
                failures_reach.append("round 1: AW was never held after the failing burst")
            holder.cancel()
            gate.closed = False
        harness.memory.clear_errors()

        failures = failures_reach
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
                errors = uci.exact_errors(harness, job)
            failures += [f"round {round_} job {job.number} ({job.name}): {e}" for e in errors]
        if not failing.result.status & record.UCI_WR_ERR:
            failures.append(f"round {round_}: the model does not flag UCI_WR_ERR")
        cocotb.log.info("round %d: error on the %s burst at %#x, the next UCI job's first burst "
                        "%d cycles after the error response", round_, uci.CLASS_NAMES[cls],
                        last_line, next_gap(capture, jobs[2], failed))
        await settle(harness, capture, failures, complete)


@cocotb.test()
async def exokay_and_an_early_error(dut):
    """EXOKAY on every UCI burst of two jobs, taken as OKAY; then SLVERR on the first CSI1
    line of a job with 9,600 bytes of CSI2, whose later bursts stop within the bound while
    its LLRs are still taken, and the UCI job behind it exact; then DECERR in two classes
    of one job."""
    harness, capture, _ = await harness_start(dut, 91)
    block = harness.block
    specs = corners()
    complete = []

    # EXOKAY
    jobs = [interleaved_job(60, 4, 9860), corner_job(specs[0], 61, 9861),
            corner_job(specs[11], 62, 9862)]
    ranges = []

    def arm_exokay():
        for job in jobs[:2]:
            for address, length in uci.job_regions(job).values():
                harness.memory.fail_writes(address, address + length, AxiResp.EXOKAY)
                ranges.append(address)

    await harness_run(harness, jobs, arm=arm_exokay)
    harness.memory.clear_errors()
    failures = []
    answered = [burst.resp for job in jobs[:2] for burst in capture.of_job(job)]
    if not answered or set(answered) != {AxiResp.EXOKAY}:
        failures.append(f"UCI responses {sorted(set(answered))}, expected EXOKAY only")
    for job in jobs:
        job.extra["retired"] = True
        complete.append(job)
        failures += [f"job {job.number} ({job.name}): {e}" for e in uci.exact_errors(harness, job)]
    await settle(harness, capture, failures, complete)

    # an early error in a long job
    failing = corner_job(specs[12], 63, 9863)
    jobs = [failing, interleaved_job(64, 4, 9864), corner_job(specs[7], 65, 9865)]
    lines = []

    def arm_error():
        address, _ = uci.job_regions(failing)[uci.CSI1]
        lines.append(address)
        harness.memory.fail_writes(address, address + 32, AxiResp.SLVERR, count=1)

    await harness_run(harness, jobs, {0: {"uci_error": (uci.CSI1,)}}, arm_error)
    harness.memory.clear_errors()
    failures = []
    failed = [burst for burst in capture.of_job(failing) if burst.resp not in (None, 0)]
    if len(failed) != 1 or failed[0].address != lines[0]:
        failures.append(f"failed UCI bursts {[hex(b.address) for b in failed]}, expected the one "
                        f"at {lines[0]:#x}")
    else:
        late, waited = uci.late_bursts(capture, failing, failed[0].answered, ERROR_STOP_CYCLES)
        failures += [f"UCI burst at {burst.address:#x} raised {burst.raised - failed[0].answered} "
                     f"cycles after the error response" for burst in late]
        written = sum(burst.length for burst in capture.of_job(failing))
        total = sum(-(-length // 32) for _, length in uci.job_regions(failing).values())
        cocotb.log.info("error answered at cycle %d, %d of %d UCI beats of the job issued, %d "
                        "later bursts waited behind other addresses", failed[0].answered,
                        written, total, len(waited))
        if written >= total:
            failures.append("every UCI burst of the failing job was issued")
    for job in jobs:
        job.extra["retired"] = True
        if job is failing:
            errors = harness.check_exact(job) + uci.partial_region_errors(block, job, capture)
        else:
            complete.append(job)
            errors = uci.exact_errors(harness, job)
        failures += [f"job {job.number} ({job.name}): {e}" for e in errors]
    await settle(harness, capture, failures, complete)

    # errors in two classes of one job, the second burst issued before the first error returns
    failing = interleaved_job(66, 4, 9866)
    failing.extra["where"] = None
    jobs = [failing, corner_job(specs[0], 67, 9867)]
    lines = []

    def arm_two():
        for cls in (uci.ACK, uci.CSI2):
            address, _ = uci.job_regions(failing)[cls]
            lines.append(address)
            harness.memory.fail_writes(address, address + 32, AxiResp.DECERR, count=1)

    await harness_run(harness, jobs, {0: {"uci_error": (uci.ACK, uci.CSI2)}}, arm_two)
    harness.memory.clear_errors()
    failures = []
    failed = sorted((burst for burst in capture.of_job(failing) if burst.resp not in (None, 0)),
                    key=lambda burst: burst.answered)
    if not failed or failed[0].address not in lines:
        failures.append(f"failed UCI bursts {[hex(b.address) for b in failed]}, expected those "
                        f"at {[hex(line) for line in lines]}")
    else:
        late, _ = uci.late_bursts(capture, failing, failed[0].answered, ERROR_STOP_CYCLES)
        failures += [f"UCI burst at {burst.address:#x} raised {burst.raised - failed[0].answered} "
                     f"cycles after the first error response" for burst in late]
        cocotb.log.info("two error ranges: %d bursts failed, the second raised %d cycles before "
                        "the first error response", len(failed),
                        failed[0].answered - failed[-1].raised if len(failed) > 1 else 0)
        if len(failed) < 2:
            failures.append("the second failing burst was not issued before the first error "
                            "response, so the case was not reached")
    for job in jobs:
        job.extra["retired"] = True
        if job is failing:
            errors = harness.check_exact(job) + uci.partial_region_errors(block, job, capture)
        else:
            complete.append(job)
            errors = uci.exact_errors(harness, job)
        failures += [f"job {job.number} ({job.name}): {e}" for e in errors]
    await settle(harness, capture, failures, complete)


async def hold_after(harness, capture, gate, lines, cycles, held):
    """Close the gate once a burst at lines[0] has its address taken, for cycles cycles."""
    while True:
        await RisingEdge(harness.dut.clk)
        if lines and any(burst.address <= lines[0] < burst.address + 32 * burst.length
                         for burst in capture.bursts):
            break
    gate.closed = True
    held.append(capture.cycle)
    await harness.wait_cycles(cycles)
    gate.closed = False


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
        uci.place_all(harness, batch, chosen, place_job=place)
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
    busy = [heavy_job(50 + n, 9900 + n, reserved=n % 2 == 1) for n in range(2)]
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
    after = [corner_job(specs[n], 60 + n, 9950 + n) for n in (0, 2, 9)]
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


# =============================================================================
# A descriptor written off between UCI jobs
# =============================================================================


@cocotb.test()
async def written_off_between_uci_jobs(dut):
    """A UCI descriptor whose read fails is written off with SKIP between two UCI jobs: it
    writes no UCI byte, record or payload, and the UCI jobs around it are exact."""
    harness, capture, _ = await harness_start(dut, 81)
    block = harness.block
    complete = []
    specs = corners()
    for round_, response in enumerate((AxiResp.SLVERR,)):
        base = 40 + 10 * round_
        before = heavy_job(base, 9800 + base, reserved=round_ == 1)
        skipped = corner_job(specs[3 + round_], base + 1, 9810 + base)
        after = [corner_job(specs[7 + round_], base + 2, 9820 + base),
                 interleaved_job(base + 3, 4, 9830 + base)]
        uci.place_all(harness, [before], place_job=place)
        harness.place_written_off(skipped)
        start, end = uci.region_span(skipped.extra["section"], skipped.desc.layers,
                                     skipped.desc.qm)
        start, end = skipped.desc.uci_addr, skipped.desc.uci_addr + (end - start)
        block.memory.write(start, bytes([uci.UCI_GUARD]) * (end - start + uci.GUARD_AFTER))
        uci.place_all(harness, after, place_job=place)
        ring = ring_address(block.layout, skipped.index)
        harness.memory.fail_reads(ring, ring + 128, response)
        done = block.retired
        await harness.post()
        for job in [before, skipped] + after:
            await block.send(job)
        await block.wait_completed(done + 1)
        for _ in range(400):
            if await harness.regs.read_ok(STATUS) & HALTED:
                break
            await harness.wait_cycles(20)
        else:
            raise AssertionError("the ring did not halt on the failed descriptor")
        harness.memory.clear_errors()
        await harness.regs.write_ok(CTRL, ENABLE | SKIP)
        await block.wait_completed(done + 4)
        await harness.regs.write_ok(STATUS, DESC_ERR)
        await harness.regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR)

        failures = []
        if block.memory.read(start, end - start + uci.GUARD_AFTER) \
                != bytes([uci.UCI_GUARD]) * (end - start + uci.GUARD_AFTER):
            failures.append(f"round {round_}: the written-off job wrote into its UCI buffer")
        if block.memory.read(skipped.desc.record_addr, 256) != bytes([RECORD_GUARD]) * 256:
            failures.append(f"round {round_}: the written-off job wrote a record")
        if capture.within(start, end):
            failures.append(f"round {round_}: UCI bursts into the written-off job's buffer")
        for job in [before] + after:
            job.extra["retired"] = True
            complete.append(job)
            failures += [f"round {round_} job {job.number} ({job.name}): {e}"
                         for e in uci.exact_errors(harness, job)]
        await settle(harness, capture, failures, complete)
