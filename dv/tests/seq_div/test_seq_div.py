# =============================================================================
# test_seq_div.py : alm_seq_div results, latency and divide by zero
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from tb.clock_reset import reset, start_clock
from tb.seeds import param, rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 1_000


def expected(dividend, divisor, dividend_w, divisor_w):
    if divisor == 0:
        return (1 << dividend_w) - 1, dividend & ((1 << divisor_w) - 1)
    return dividend // divisor, dividend % divisor


async def divide(dut, dividend, divisor):
    dividend_w = param("DIVIDEND_W")
    await FallingEdge(dut.clk)
    dut.start.value = 1
    dut.dividend.value = dividend
    dut.divisor.value = divisor
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.dividend.value = 0
    dut.divisor.value = 0
    cycles = 1
    while True:
        await ReadOnly()
        if int(dut.done.value):
            break
        assert int(dut.busy.value) == 1, "busy dropped before done"
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= dividend_w + 2, "no done"
    assert cycles == dividend_w + 1, f"done after {cycles} cycles"
    return int(dut.quotient.value), int(dut.remainder.value)


async def start(dut):
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 200_000).start()
    dut.start.value = 0
    dut.dividend.value = 0
    dut.divisor.value = 0
    await reset(dut.clk, dut.rst_n)
    ProgressCheck(dut.clk, [dut.start, dut.done], PROGRESS_LIMIT, log=dut._log).start()


@cocotb.test()
async def random_operands(dut):
    """Random and corner operands against Python's integer division."""
    await start(dut)
    dividend_w, divisor_w = param("DIVIDEND_W"), param("DIVISOR_W")
    top_dividend, top_divisor = (1 << dividend_w) - 1, (1 << divisor_w) - 1
    draw = rng(1)
    cases = [(0, 1), (top_dividend, 1), (top_dividend, top_divisor), (1, top_divisor),
             (top_divisor, top_divisor), (top_divisor - 1, top_divisor), (12345 & top_dividend, 0),
             (0, 0), (top_dividend, 0)]
    cases += [(draw.getrandbits(dividend_w), draw.getrandbits(divisor_w)) for _ in range(400)]
    cases += [(draw.getrandbits(dividend_w), draw.randint(1, 7)) for _ in range(50)]
    for dividend, divisor in cases:
        got = await divide(dut, dividend, divisor)
        want = expected(dividend, divisor, dividend_w, divisor_w)
        assert got == want, f"{dividend} / {divisor}: got {got}, want {want}"


@cocotb.test()
async def back_to_back(dut):
    """A start in the cycle of done is taken, and results hold until the next start."""
    await start(dut)
    dividend_w, divisor_w = param("DIVIDEND_W"), param("DIVISOR_W")
    got = await divide(dut, 1000, 7)
    assert got == expected(1000, 7, dividend_w, divisor_w)
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert (int(dut.quotient.value), int(dut.remainder.value)) == got, "results not held"
    got = await divide(dut, 999, 10)
    assert got == expected(999, 10, dividend_w, divisor_w)


@cocotb.test()
async def operands_free_while_busy(dut):
    """Operands may change while busy; the division uses those taken at start."""
    await start(dut)
    dividend_w, divisor_w = param("DIVIDEND_W"), param("DIVISOR_W")
    await FallingEdge(dut.clk)
    dut.start.value = 1
    dut.dividend.value = 5000
    dut.divisor.value = 3
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.dividend.value = 77
    dut.divisor.value = 5
    while True:
        await ReadOnly()
        if int(dut.done.value):
            break
        await FallingEdge(dut.clk)
    got = int(dut.quotient.value), int(dut.remainder.value)
    assert got == expected(5000, 3, dividend_w, divisor_w)


@cocotb.test()
async def reset_while_busy(dut):
    """A reset in mid-division returns to idle and a start right after works."""
    await start(dut)
    await FallingEdge(dut.clk)
    dut.start.value = 1
    dut.dividend.value = 4321
    dut.divisor.value = 9
    await FallingEdge(dut.clk)
    dut.start.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
    await reset(dut.clk, dut.rst_n, cycles=1)
    await ReadOnly()
    assert int(dut.busy.value) == 0 and int(dut.done.value) == 0
    dividend_w, divisor_w = param("DIVIDEND_W"), param("DIVISOR_W")
    got = await divide(dut, 4321, 9)
    assert got == expected(4321, 9, dividend_w, divisor_w)
