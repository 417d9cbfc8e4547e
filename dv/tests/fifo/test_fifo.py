# =============================================================================
# test_fifo.py : alm_fifo ordering, occupancy and backpressure
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.clock_reset import reset, start_clock
from tb.seeds import param, rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 1_000


async def run_traffic(dut, cycles, in_rate, out_rate, salt, queue=None):
    width = param("WIDTH", 8)
    depth = param("DEPTH", 4)
    fall_through = bool(param("FALL_THROUGH", 0))
    draw = rng(salt)
    queue = deque() if queue is None else queue
    accepted = 0
    delivered = 0

    for _ in range(cycles):
        await FallingEdge(dut.clk)
        in_valid = draw.random() < in_rate
        word = draw.getrandbits(width)
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = word
        dut.out_ready.value = int(draw.random() < out_rate)
        await ReadOnly()

        # Outputs against the reference queue
        assert int(dut.count.value) == len(queue), "count differs from occupancy"
        assert int(dut.in_ready.value) == int(len(queue) < depth), "in_ready wrong"
        out_valid = int(dut.out_valid.value)
        if queue:
            assert out_valid == 1, "stored word not offered"
            assert int(dut.out_data.value) == queue[0], "word out of order"
        elif fall_through and in_valid:
            assert out_valid == 1, "fall-through word not offered"
            assert int(dut.out_data.value) == word, "fall-through word wrong"
        else:
            assert out_valid == 0, "empty FIFO offers a word"

        # Transfers at the coming edge
        if in_valid and int(dut.in_ready.value):
            queue.append(word)
            accepted += 1
        if out_valid and int(dut.out_ready.value):
            queue.popleft()
            delivered += 1

    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    return accepted, delivered, len(queue)


async def start(dut):
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 50_000).start()
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await reset(dut.clk, dut.rst_n)
    ProgressCheck(dut.clk, handshakes(dut, "in_", "out_"), PROGRESS_LIMIT, log=dut._log).start()


@cocotb.test()
async def random_traffic(dut):
    """Random valid and ready on both sides keep order and count."""
    await start(dut)
    total = 0
    for salt, (in_rate, out_rate) in enumerate([(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)]):
        accepted, delivered, left = await run_traffic(dut, 2000, in_rate, out_rate, salt)
        total += delivered
        await reset(dut.clk, dut.rst_n)
    assert total > 2000, "too little traffic to mean anything"


@cocotb.test()
async def full_throughput(dut):
    """With both sides always willing, one word moves every cycle."""
    await start(dut)
    accepted, delivered, _ = await run_traffic(dut, 500, 1.0, 1.0, 10)
    fall_through = bool(param("FALL_THROUGH", 0))
    assert delivered >= 500 - (0 if fall_through else 1), f"only {delivered} of 500 cycles moved a word"


@cocotb.test()
async def fill_and_drain(dut):
    """Fill to the depth, check backpressure, then drain in order."""
    await start(dut)
    depth = param("DEPTH", 4)
    queue = deque()
    await run_traffic(dut, 4 * depth, 1.0, 0.0, 20, queue)
    await ReadOnly()
    assert int(dut.count.value) == depth
    assert int(dut.in_ready.value) == 0
    await run_traffic(dut, 4 * depth, 0.0, 1.0, 21, queue)
    await ReadOnly()
    assert int(dut.count.value) == 0


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic empties the FIFO and it works in the first cycle after."""
    await start(dut)
    await run_traffic(dut, 37, 0.8, 0.2, 30)
    await reset(dut.clk, dut.rst_n, cycles=1)
    await ReadOnly()
    assert int(dut.count.value) == 0
    assert int(dut.in_ready.value) == 1
    await run_traffic(dut, 500, 0.6, 0.6, 31)
