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


class StopWatch:
    """Grants of a CB's bursts after the error response that stops the CB.

    The unit bench has no write sharing, so the unit's B port and AW grant are
    the ports seen here. In the block the response slice shows a response one
    cycle after the port, and the sharing's address register raises AWVALID one
    cycle after the grant. The 2 cycles from the error response to the last
    AWVALID of the CB therefore leave no grant of the CB after the cycle that
    the unit takes the response. A response shown at B and not yet taken is
    logged with its wait, which the interface specification allows only
    behind an earlier response.
    """

    def __init__(self, dut, job):
        self.dut = dut
        self.job = job
        self.cycle = 0
        self.sent = deque()
        self.stops = []
        self.late = []
        self.pending_at_stop = []
        self.shown = None
        self.waits = []
        self.task = cocotb.start_soon(self._run())

    def cb_start(self, address):
        stride = self.job.stride
        base = self.job.params.desc.softbuf_addr
        if address < base or address >= base + stride * self.job.params.c:
            return None
        return base + (address - base) // stride * stride

    async def _run(self):
        dut = self.dut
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
            if aw_valid and int(dut.m_axi_awready.value):
                cb = self.cb_start(aw_address)
                for cycle, stopped in self.stops:
                    if cb is not None and cb == stopped:
                        self.late.append((aw_address, self.cycle - cycle))
                self.sent.append(aw_address)
            if b_valid and int(dut.m_axi_bready.value):
                address = self.sent.popleft()
                if error:
                    cb = self.cb_start(address)
                    self.stops.append((self.cycle, cb))
                    self.waits.append(self.cycle - self.shown)
                    if aw_valid and not int(dut.m_axi_awready.value) and \
                            self.cb_start(aw_address) == cb:
                        self.pending_at_stop.append(aw_address)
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
        watch = StopWatch(dut, failing)
        await bench.run([failing, after])
        dut._log.info("format %d: error responses at cycles %s, requests waiting then %s, "
                      "cycles shown before taken %s", fmt, watch.stops,
                      [hex(a) for a in watch.pending_at_stop], watch.waits)
        assert watch.stops, "no write-back error response was seen"
        assert watch.pending_at_stop, \
            "no later burst of the CB was waiting for the queue when the error response came"
        assert not watch.late, \
            "bursts of a stopped CB granted after its error response was taken, as " \
            f"(address, cycles after): {[(hex(a), c) for a, c in watch.late]}"
        assert after.as_new and after.lost
