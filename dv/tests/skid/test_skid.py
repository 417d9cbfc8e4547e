# =============================================================================
# test_skid.py : alm_skid ordering, stability and throughput
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.clock_reset import reset, start_clock
from tb.seeds import param, rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 1_000


async def run_traffic(dut, cycles, in_rate, out_rate, salt):
    width = param("WIDTH", 8)
    draw = rng(salt)
    sent = deque()
    moved = 0
    held = None

    for _ in range(cycles):
        await FallingEdge(dut.clk)
        in_valid = draw.random() < in_rate
        word = draw.getrandbits(width)
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = word
        dut.out_ready.value = int(draw.random() < out_rate)
        await ReadOnly()

        out_valid = int(dut.out_valid.value)
        assert len(sent) <= 2, "more than two words inside"
        if held is not None:
            assert out_valid and int(dut.out_data.value) == held, "output changed under backpressure"
        if out_valid:
            assert sent, "word offered that was never sent"
            assert int(dut.out_data.value) == sent[0], "word out of order"
        if not sent:
            assert not out_valid, "empty buffer offers a word"

        held = None
        if in_valid and int(dut.in_ready.value):
            sent.append(word)
        if out_valid:
            if int(dut.out_ready.value):
                sent.popleft()
                moved += 1
            else:
                held = int(dut.out_data.value)

    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    return moved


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
    """Random valid and ready keep order and hold the output under backpressure."""
    await start(dut)
    moved = 0
    for salt, rates in enumerate([(0.5, 0.5), (0.9, 0.4), (0.4, 0.9), (1.0, 0.7)]):
        moved += await run_traffic(dut, 2000, *rates, salt)
        await reset(dut.clk, dut.rst_n)
    assert moved > 3000


@cocotb.test()
async def full_throughput(dut):
    """With both sides always willing, a word moves every cycle after the first."""
    await start(dut)
    moved = await run_traffic(dut, 400, 1.0, 1.0, 10)
    assert moved == 399, f"{moved} words in 400 cycles"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic empties the buffer and the first cycle after it accepts."""
    await start(dut)
    await run_traffic(dut, 23, 0.9, 0.1, 20)
    await reset(dut.clk, dut.rst_n, cycles=1)
    await ReadOnly()
    assert int(dut.out_valid.value) == 0
    assert int(dut.in_ready.value) == 1
    await run_traffic(dut, 300, 0.7, 0.7, 21)
