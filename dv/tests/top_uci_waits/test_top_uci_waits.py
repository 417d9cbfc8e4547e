# =============================================================================
# test_top_uci_waits.py : first-beat and record waits of UCI jobs at the ports
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from alm_model.scenario import tb_job
from tb import uci
from tb.driver import Block

P = 64

# Interface specification, sections 5 and 6.9
FIRST_BEAT_AFTER_TLAST = 1
FIRST_BEAT_SET_UP = 0
RECORD_AFTER_UCI = 6

# Extra cycles on every UCI write response, so that each job's last UCI
# response comes long after its payload and write-back responses
UCI_RESPONSE_DELAY = 3000

OUTPUT_ID = 3


# =============================================================================
# Jobs
# =============================================================================

def uci_job(number, mod=2, layers=2, dmrs=(0,), res=36):
    section = uci.sized(7, dmrs, res, 0, 0, uci.ACK_FULL, (0, 0, 0), ack=0.3, csi1=0.3,
                        csi2=0.4)
    tbs = uci.tbs_for(section, layers, 2 * mod, 0.5, 0)
    return uci.uci_job(tbs, section, mod=mod, layers=layers, seed=7700 + 10 * number,
                       ctx=number, iter_max=4, et_en=1, rnti=0x3700 + number, n_id=number, p=P)


def plain_job(number, n_re=600):
    return tb_job(600, zc=None, mod=2, layers=2, n_re=n_re, seed=7700 + 10 * number, ctx=number,
                  iter_max=4, et_en=1, rnti=0x3700 + number, n_id=number)


# =============================================================================
# Input waits
# =============================================================================

class PacketStarts:
    """For each packet, the cycle its first beat was first offered, the cycle
    it was taken, and whether the TLAST before it was taken in the cycle just
    before the offer."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.starts = []
        self.open = None
        self.last_end = None

    def start(self):
        cocotb.start_soon(self._run())
        return self

    async def _run(self):
        dut = self.dut
        in_packet = False
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            valid = int(dut.s_axis_tvalid.value)
            ready = int(dut.s_axis_tready.value)
            if valid and not in_packet and self.open is None:
                follows = self.last_end is not None and self.last_end == self.cycle - 1
                self.open = [self.cycle, None, follows]
                self.starts.append(self.open)
            if valid and ready:
                if self.open is not None:
                    self.open[1] = self.cycle
                    self.open = None
                in_packet = True
                if int(dut.s_axis_tlast.value):
                    in_packet = False
                    self.last_end = self.cycle


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def first_beat_after_job_ahead(dut):
    """A UCI job whose packet waits for its set-up, logged only. Then packets
    back to back, each job set up while the packet before streams: the first
    beat of each UCI packet waits the one cycle after the TLAST before it.
    Last a UCI job set up with the input idle: its first beat is taken in the
    cycle it is offered."""
    block = Block(dut, P, read_latency=40, write_latency=40)
    await block.start(600_000)
    await block.configure()
    starts = PacketStarts(dut).start()
    stalls = uci.StreamStalls(dut).start()

    jobs = [uci_job(0), plain_job(1), uci_job(2), uci_job(3, mod=4, layers=4),
            plain_job(4, n_re=300), uci_job(5, mod=1, layers=1, dmrs=(0, 3), res=48)]
    for job in jobs:
        uci.place(block, job)
    await block.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(len(jobs))

    # a UCI job set up long before its packet is offered
    alone = uci_job(6, mod=3, layers=3)
    uci.place(block, alone)
    await block.post()
    await ClockCycles(dut.clk, 600)
    await block.send(alone)
    await block.wait_completed(len(jobs) + 1)
    jobs.append(alone)
    for job in jobs:
        job.extra["retired"] = True
    failures = uci.check_jobs(block, jobs)

    assert len(starts.starts) == len(jobs), f"{len(starts.starts)} packets seen"
    for number, (job, (offered, taken, follows), packet) in enumerate(
            zip(jobs, starts.starts, stalls.packets)):
        wait = taken - offered
        has_uci = "section" in job.extra
        dut._log.info("job %d (%s): first beat offered %s, taken %d cycles later; %d input "
                      "stall cycles in the packet, at beat x cycles: %s", number,
                      "UCI" if has_uci else "no UCI",
                      "after the TLAST before" if follows else "into an idle input", wait,
                      packet[2], uci.stall_summary(packet[4]))
        if not has_uci or number == 0:
            continue
        allowed = FIRST_BEAT_AFTER_TLAST if follows else FIRST_BEAT_SET_UP
        if wait > allowed:
            failures.append(f"job {number}: first beat taken {wait} cycles after it was offered, "
                            f"{allowed} allowed")
    assert starts.starts[-1][2] is False, "the last packet was meant to meet an idle input"
    assert not failures, "\n".join(failures)


@cocotb.test()
async def record_after_last_uci_response(dut):
    """Three UCI jobs behind one without UCI, their UCI write responses held
    3,000 cycles: each record's AW rises at most six cycles after the job's
    last UCI write response, and never before it."""
    block = Block(dut, P, read_latency=40, write_latency=40)
    await block.start(600_000)
    block.memory.write_delay = lambda awid: UCI_RESPONSE_DELAY if awid == uci.UCI_ID else 0
    await block.configure()
    capture = uci.UciCapture(dut).start()

    jobs = [plain_job(0, n_re=300), uci_job(1), uci_job(2, mod=4, layers=4),
            uci_job(3, mod=1, layers=1, dmrs=(0, 3), res=48)]
    for job in jobs:
        uci.place(block, job)
    await block.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(len(jobs))
    for job in jobs:
        job.extra["retired"] = True
    failures = uci.check_jobs(block, jobs, capture)

    records = {}
    for cycle, address in capture.outputs:
        records.setdefault(address, cycle)
    # the port monitor counts from the block's start, the capture from its own
    shift = block.monitor.cycle - capture.cycle
    payload_responses = {address: cycle - shift for address, cycle in block.monitor.responses.items()}
    for job in jobs[1:]:
        bursts = capture.of_job(job)
        assert bursts and all(burst.answered is not None for burst in bursts), \
            f"job {job.number}: UCI bursts without a response"
        last = max(burst.answered for burst in bursts)
        record_aw = records[job.desc.record_addr & ~0xFF]
        out_address = job.desc.out_addr
        payload = [cycle for address, cycle in payload_responses.items()
                   if out_address <= address < out_address + 4096]
        assert payload and max(payload) < last, \
            f"job {job.number}: payload responses not all ahead of the last UCI response"
        wait = record_aw - last
        dut._log.info("job %d: %d UCI bursts, last response at cycle %d, record AW %d cycles "
                      "later", job.number, len(bursts), last, wait)
        if not 0 < wait <= RECORD_AFTER_UCI:
            failures.append(f"job {job.number}: record AW {wait} cycles after the last UCI write "
                            f"response, at most {RECORD_AFTER_UCI} allowed")
    assert not failures, "\n".join(failures)
