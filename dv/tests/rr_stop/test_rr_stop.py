# =============================================================================
# test_rr_stop.py : write-back errors that stop a compressed CB's reads
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from alm_model import params as P
from alm_model.recovery import response_error
from rr.test_rr import Bench, descriptor
from tb.seeds import rng


@cocotb.test()
async def write_back_error_while_reading(dut):
    """A write-back error returns while the CB's lines are still read, in 6 and 4 bits.

    The write responses come back in 20 cycles, so the error on the second burst
    stops the CB's reads before its last bursts are started.
    """
    bench = Bench(dut, 25, formats=True, seed_memory=True, memory_stall=0.0, latency=20)
    await bench.start()
    draw = bench.draw
    for index, fmt in enumerate((1, 2)):
        desc = descriptor(draw, tbs=8000, bg2=0, zc=384, mod=2, n_re=3000, ctx=56 + index,
                          softbuf_addr=0x100_0000 * (57 + index))
        first = bench.add(desc, fmt=fmt, shift=1)
        assert first.length(first.params.hw_new) > 4 * 512
        await bench.run([first])
        failing = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), wr_error_cbs={0},
                            wr_error_span=(512, 1024))
        after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
        await bench.run([failing, after])
        assert after.as_new and after.lost


# =============================================================================
# Write sharing stand-in
# =============================================================================

class SharedQueue:
    """The write sharing's four-entry burst queue, with two other requesters.

    The other requesters always want a 16-beat burst, and grants go round robin
    in the sharing's order (write-back, output, UCI). W serves the oldest burst
    in the queue and is open in a cycle with probability w_open, so with a slow
    W the queue stays full and a write-back request waits for room. AWREADY and
    WREADY follow the queue up to one cycle late, because the memory model
    applies a new pause at its next edge, so the queue can briefly hold a fifth
    burst.
    """

    DEPTH = 4
    OTHER_BEATS = 16

    def __init__(self, dut, memory, w_open, salt):
        self.dut = dut
        self.aw = memory.write_if.aw_channel
        self.w = memory.write_if.w_channel
        self.w_open = w_open
        self.draw = rng(salt)
        self.queue = deque()
        self.last = "uci"
        self.aw.pause = True
        self.w.pause = True
        self.task = cocotb.start_soon(self._run())

    def _turns(self):
        order = ("harq", "out", "uci")
        start = (order.index(self.last) + 1) % len(order)
        return order[start:] + order[:start]

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.queue.clear()
                continue
            requesting = int(dut.m_axi_awvalid.value)
            granted = requesting and int(dut.m_axi_awready.value)
            open_cycle = self.draw.random() < self.w_open

            # W of the oldest burst
            if self.queue and self.queue[0] == "harq":
                if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and \
                        int(dut.m_axi_wlast.value):
                    self.queue.popleft()
            elif self.queue and open_cycle:
                self.queue[0] -= 1
                if self.queue[0] == 0:
                    self.queue.popleft()

            # Address grant
            if granted:
                self.queue.append("harq")
                self.last = "harq"
            elif len(self.queue) < self.DEPTH:
                turn = next(t for t in self._turns() if t != "harq" or requesting)
                if turn != "harq":
                    self.queue.append(self.OTHER_BEATS)
                    self.last = turn

            room = len(self.queue) < self.DEPTH
            harq_first = next(t for t in self._turns() if t != "harq" or requesting) == "harq"
            self.aw.pause = not (room and harq_first)
            self.w.pause = not (self.queue and self.queue[0] == "harq"
                                and self.draw.random() < self.w_open)


class ShownWatch:
    """Grants of a CB's bursts from the first cycle its error response is shown at B.

    The unit's B port and AW grant are the ports seen here. The response of the
    oldest burst without one is the one shown, because the unit writes with one
    ID. In the block a response is shown at the unit one cycle after the port,
    and AWVALID rises at the port one cycle after the grant, so the 2 cycles
    allowed from the error response to the last AWVALID of its CB leave no
    grant of the CB in or after the cycle the response is shown at the unit.
    """

    def __init__(self, dut, job):
        self.dut = dut
        self.job = job
        self.cycle = 0
        self.sent = deque()
        self.stops = []
        self.late = []
        self.waits = []
        self.waiting_before = []
        self.shown = None
        self.task = cocotb.start_soon(self._run())

    def cb_start(self, address):
        stride = self.job.stride
        base = self.job.params.desc.softbuf_addr
        if address < base or address >= base + stride * self.job.params.c:
            return None
        return base + (address - base) // stride * stride

    async def _run(self):
        dut = self.dut
        request = None
        while self.job.wb_failed is None:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            aw_valid = int(dut.m_axi_awvalid.value)
            aw_address = int(dut.m_axi_awaddr.value)
            b_valid = int(dut.m_axi_bvalid.value)
            error = b_valid and response_error(int(dut.m_axi_bresp.value))
            if error and self.shown is None:
                self.shown = self.cycle
                cb = self.cb_start(self.sent[0])
                self.stops.append((self.cycle, cb))
                if request is not None and self.cb_start(request) == cb:
                    self.waiting_before.append(request)
            if aw_valid and int(dut.m_axi_awready.value):
                cb = self.cb_start(aw_address)
                for cycle, stopped in self.stops:
                    if cb is not None and cb == stopped:
                        self.late.append((aw_address, self.cycle - cycle))
                self.sent.append(aw_address)
            request = aw_address if aw_valid and not int(dut.m_axi_awready.value) else None
            if b_valid and int(dut.m_axi_bready.value):
                self.sent.popleft()
                if error:
                    self.waits.append(self.cycle - self.shown)
                self.shown = None


@cocotb.test()
async def write_back_error_behind_a_full_queue(dut):
    """An error response arrives while a later burst of the CB waits for a full queue.

    W is open in a quarter of the cycles and the sharing's queue is full of
    other requesters' bursts, so the CB's third burst is requested and waits
    when the error on its second burst returns. That request must be withdrawn
    with its data, and the rest of the CB dropped, in 8 and 6 bits.
    """
    bench = Bench(dut, 26, formats=True, seed_memory=True, memory_stall=0.0, latency=20)
    await bench.start()
    SharedQueue(dut, bench.memory, w_open=0.25, salt=bench.draw.randint(0, 10_000))
    draw = bench.draw
    for index, fmt in enumerate((0, 1)):
        desc = descriptor(draw, tbs=8000, bg2=0, zc=384, mod=2, n_re=3000, ctx=60 + index,
                          softbuf_addr=0x100_0000 * (61 + index))
        first = bench.add(desc, fmt=fmt, shift=1)
        assert first.length(first.params.hw_new) > 6 * 512
        await bench.run([first])
        failing = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), wr_error_cbs={0},
                            wr_error_span=(512, 1024))
        after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
        watch = ShownWatch(dut, failing)
        await bench.run([failing, after])
        dut._log.info("format %d: error responses shown at cycles %s, requests of the CB "
                      "waiting the cycle before %s, cycles shown before taken %s", fmt,
                      watch.stops, [hex(a) for a in watch.waiting_before], watch.waits)
        assert watch.stops, "no write-back error response was seen"
        assert watch.waiting_before, \
            "no later burst of the CB was waiting for the queue when the error response came"
        assert not watch.late, \
            "bursts of a stopped CB granted from the cycle its error response was shown, as " \
            f"(address, cycles after): {[(hex(a), c) for a, c in watch.late]}"
        assert after.as_new and after.lost


# =============================================================================
# Error response taken late
# =============================================================================

class LateTake:
    """Holds B and AW so that an error response is shown a cycle before it is taken.

    B is held from the start, with no limit on the memory model's queue of
    responses, and AW is closed after the first grant of the failing CB, so a
    later burst of the CB waits at AW. Once every granted burst has its
    response queued, B is released and the responses of the job before
    come back to back. The failing CB's first response then follows the end
    marker of the job before at the head of the unit's response queue, so it is
    shown a cycle before it is taken. AW opens when the response before it is
    taken, because the memory model applies a new pause at its next edge or the
    one after, which is the cycle the error is shown or the one it is taken.
    """

    def __init__(self, dut, memory, failing):
        self.dut = dut
        self.b = memory.write_if.b_channel
        self.aw = memory.write_if.aw_channel
        self.base = failing.params.desc.softbuf_addr
        self.end = self.base + failing.stride
        self.limit = self.b.queue_occupancy_limit
        self.b.queue_occupancy_limit = 0
        self.b.pause = True
        self.task = cocotb.start_soon(self._run())

    def inside(self, address):
        return self.base <= address < self.end

    async def _run(self):
        dut = self.dut
        sent = deque()
        released = False
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            aw_valid = int(dut.m_axi_awvalid.value)
            address = int(dut.m_axi_awaddr.value)
            if aw_valid and int(dut.m_axi_awready.value):
                sent.append(address)
                if self.inside(address):
                    self.aw.pause = True
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                sent.popleft()
                if released and sent and sent[0] == self.base:
                    self.aw.pause = False
                    self.b.queue_occupancy_limit = self.limit
                    return
            if not released and aw_valid and self.inside(address) and address != self.base \
                    and self.b.count() == len(sent):
                self.b.pause = False
                released = True


@cocotb.test()
async def write_back_error_taken_late(dut):
    """An error response waits at B behind the end marker of the job before, in 8 and 6 bits.

    The failing CB's first burst answers an error directly after the last
    response of the job before, while a later burst of the CB waits at AW.
    No burst of the CB may be granted from the cycle the response is shown,
    and the CB is left unwritten.
    """
    bench = Bench(dut, 27, formats=True, seed_memory=True, memory_stall=0.0, latency=20)
    await bench.start()
    draw = bench.draw
    for index, fmt in enumerate((0, 1)):
        before = bench.add(descriptor(draw, tbs=1000, bg2=1, zc=104, mod=1, n_re=700,
                                      ctx=40 + 2 * index,
                                      softbuf_addr=0x100_0000 * (41 + 2 * index)), fmt=fmt)
        desc = descriptor(draw, tbs=8000, bg2=0, zc=384, mod=2, n_re=3000, ctx=41 + 2 * index,
                          softbuf_addr=0x100_0000 * (42 + 2 * index))
        failing = bench.add(desc, fmt=fmt, shift=1, wr_error_cbs={0}, wr_error_span=(0, 512))
        assert failing.length(failing.params.hw_new) > 2 * 512
        LateTake(dut, bench.memory, failing)
        watch = ShownWatch(dut, failing)
        try:
            await bench.run([before, failing])
        finally:
            dut._log.info("format %d: error responses shown at cycles %s, requests of the CB "
                          "waiting the cycle before %s, cycles shown before taken %s, late "
                          "grants %s", fmt, watch.stops, [hex(a) for a in watch.waiting_before],
                          watch.waits, [(hex(a), c) for a, c in watch.late])
        assert watch.stops, "no write-back error response was seen"
        assert watch.waiting_before, \
            "no later burst of the CB was waiting at AW when the error response was shown"
        assert max(watch.waits) >= 1, "the error response was taken in the cycle it was shown"
        assert not watch.late, \
            "bursts of a stopped CB granted from the cycle its error response was shown, as " \
            f"(address, cycles after): {[(hex(a), c) for a, c in watch.late]}"


# =============================================================================
# Error response of an earlier CB
# =============================================================================

class ResumeWatch:
    """Write-back requests paused by an error response at B, from the port.

    A request that falls without a grant in a cycle an error response is
    shown is paused. It is resumed if the next request raised has the same
    address and length, and withdrawn otherwise. A request that falls without
    a grant and with no error response shown is recorded as a fault.
    """

    def __init__(self, dut):
        self.dut = dut
        self.paused = None
        self.resumed = []
        self.withdrawn = []
        self.faults = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            aw_valid = int(dut.m_axi_awvalid.value)
            request = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value))
            error = int(dut.m_axi_bvalid.value) and response_error(int(dut.m_axi_bresp.value))
            if self.paused is not None and aw_valid:
                (self.resumed if request == self.paused else self.withdrawn).append(self.paused)
                self.paused = None
            if waiting is not None and not aw_valid:
                if error:
                    self.paused = waiting
                else:
                    self.faults.append(waiting)
            waiting = request if aw_valid and not int(dut.m_axi_awready.value) else None


@cocotb.test()
async def write_back_error_while_next_cb_waits(dut):
    """CB 0's last burst answers an error while CB 1's first burst waits, in 8, 6 and 4 bits.

    W is open in a quarter of the cycles, so CB 1's first request waits for
    room in the sharing's queue when the error response comes. The request is
    lowered while the response is shown and raised again once it is taken,
    because the error is not of its own CB. CB 0's failing burst is left
    unwritten and CB 1 is written in full over seeded memory, so a lost
    burst shows.
    """
    bench = Bench(dut, 28, formats=True, seed_memory=True, memory_stall=0.0, latency=20)
    await bench.start()
    SharedQueue(dut, bench.memory, w_open=0.25, salt=bench.draw.randint(0, 10_000))
    draw = bench.draw
    for index, fmt in enumerate((0, 1, 2)):
        desc = descriptor(draw, tbs=16000, bg2=0, zc=384, mod=2, n_re=6000, ctx=30 + index,
                          softbuf_addr=0x100_0000 * (31 + index))
        failing = bench.add(desc, fmt=fmt, shift=1, wr_error_cbs={0})
        length = failing.length(failing.params.hw_new)
        assert failing.params.c == 2 and length > 2 * 512
        failing.wr_error_span = ((length - 1) // 512 * 512, failing.stride)
        after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}))
        watch = ShownWatch(dut, failing)
        resume = ResumeWatch(dut)
        await bench.run([failing, after])
        resume.task.cancel()
        dut._log.info("format %d: error responses shown at cycles %s, requests resumed %s, "
                      "withdrawn %s", fmt, watch.stops,
                      [(hex(a), n) for a, n in resume.resumed],
                      [(hex(a), n) for a, n in resume.withdrawn])

        next_cb = bench.cb_address(failing, 1)
        assert watch.stops, "no write-back error response was seen"
        assert not resume.faults, \
            f"requests fell without a grant or an error response: {resume.faults}"
        assert len(resume.resumed) >= 1, "no request was paused by an error response and resumed"
        assert any(address == next_cb for address, _ in resume.resumed), \
            "CB 1's first request was not the one resumed"
        assert failing.image(failing.expected[1])[:512] != failing.before[1][:512], \
            "CB 1's first burst writes what memory held, so its loss would not show"
        assert not watch.late, \
            "bursts of a stopped CB granted from the cycle its error response was shown, as " \
            f"(address, cycles after): {[(hex(a), c) for a, c in watch.late]}"
        assert after.as_new and after.lost
