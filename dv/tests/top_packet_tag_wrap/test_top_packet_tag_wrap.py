# =============================================================================
# test_top_packet_tag_wrap.py : short and long packets sixteen jobs apart
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model import record
from alm_model.scenario import resize_packet, tb_job
from tb.driver import Block
from tb.tp import tp_job

P = 64

# Job tags wrap at 16, so jobs 0 and 16 share a tag.
TAGS = 16

# tbs, bg2, zc, mod, layers, rate
BETWEEN = [
    (400, 1, 48, 2, 2, 0.6),
    (600, 1, 64, 1, 1, 0.5),
    (400, 1, 48, 4, 2, 0.7),
    (560, 1, 64, 2, 4, 0.6),
    (400, 1, 48, 2, 3, 0.5),
]

FLAGS = record.INPUT_SHORT | record.INPUT_LONG


def between(number, seed):
    tbs, bg2, zc, mod, layers, rate = BETWEEN[number % len(BETWEEN)]
    return tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=rate, iter_max=4, et_en=1,
                  ctx=number, seed=seed + number, rnti=0x7A00 + number)


def stream(first, last, seed):
    """first at tag 0, fifteen exact packets, last at tag 0 again, then one more."""
    jobs = [first] + [between(n, seed) for n in range(1, TAGS)] + [last]
    jobs.append(between(TAGS + 1, seed))
    return jobs


async def log_packet_ends(dut, jobs):
    """Log the edges that take each packet's last RE and its TLAST, to place
    a checker's failure."""
    ended = beats = 0
    while ended < len(jobs):
        await ReadOnly()
        taken = int(dut.rst_n.value) and int(dut.s_axis_tvalid.value) \
            and int(dut.s_axis_tready.value)
        last = taken and int(dut.s_axis_tlast.value)
        await RisingEdge(dut.clk)
        if not taken:
            continue
        beats += 1
        desc = jobs[ended].desc
        if beats == desc.n_re * (2 if desc.layers > 2 else 1):
            dut._log.info("last beat of the last RE of job %d taken", ended)
        if last:
            dut._log.info("TLAST of job %d taken after %d beats", ended, beats)
            ended += 1
            beats = 0


async def run_and_check(dut, jobs, cut):
    """Run every job, then check each record's input flags against the model."""
    block = Block(dut, P)
    await block.start(2_000_000)
    cocotb.start_soon(log_packet_ends(dut, jobs))
    await block.configure()
    await block.run(jobs, ahead=8)
    failures = []
    for number, job in enumerate(jobs):
        want = cut.get(number, 0)
        flags = job.result.status & FLAGS
        if flags != want:
            failures.append(f"job {number} ({job.name}): model flags "
                            f"{record.flag_names(flags)}, the packet calls for "
                            f"{record.flag_names(want)}")
    assert not failures, "\n".join(failures)
    await block.check_idle()


def three_layers(seed):
    return tb_job(1000, bg2=0, zc=64, mod=2, layers=3, rate=0.5, iter_max=4, et_en=1, ctx=0,
                  seed=seed, rnti=0x7B00)


def precoded(seed):
    return tp_job(400, 8, mod=1, bg2=1, zc=48, symbols=3, iter_max=4, et_en=1, ctx=16,
                  seed=seed, rnti=0x7B10)


@cocotb.test()
async def short_packets_on_one_tag(dut):
    """A three-layer packet 20 beats short as job 0 and a TP packet of 8 PRBs
    14 REs short as job 16, with exact packets between: every record and
    payload against the model."""
    first = three_layers(7800)
    resize_packet(first, len(first.beats) - 20, seed=1)
    last = precoded(7816)
    assert last.desc.n_re == 288
    resize_packet(last, 274, seed=2)
    first.name += f", packet of {len(first.beats)} beats"
    last.name += f", packet of {len(last.beats)} beats"
    jobs = stream(first, last, 7801)
    await run_and_check(dut, jobs, {0: record.INPUT_SHORT, TAGS: record.INPUT_SHORT})


@cocotb.test()
async def long_packets_on_one_tag(dut):
    """The same jobs with job 0 20 beats long and job 16 12 REs long."""
    first = three_layers(7900)
    resize_packet(first, len(first.beats) + 20, seed=3)
    last = precoded(7916)
    resize_packet(last, 300, seed=4)
    first.name += f", packet of {len(first.beats)} beats"
    last.name += f", packet of {len(last.beats)} beats"
    jobs = stream(first, last, 7901)
    await run_and_check(dut, jobs, {0: record.INPUT_LONG, TAGS: record.INPUT_LONG})
