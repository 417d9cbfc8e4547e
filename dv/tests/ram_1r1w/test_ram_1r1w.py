# =============================================================================
# test_ram_1r1w.py : alm_ram_1r1w reads and writes against a dictionary
# =============================================================================

import os

import cocotb
from cocotb.triggers import FallingEdge

from tb.clock_reset import start_clock
from tb.seeds import param, rng
from tb.watchdog import Watchdog

# Unwritten words read as unknown only in a four-state run from an unknown start
FOUR_STATE = ("verilator" not in cocotb.SIM_NAME.lower()
              and os.environ.get("ALM_RANDOM_START", "0") != "1")


async def start(dut):
    start_clock(dut.clk)
    Watchdog(dut.clk, 100_000).start()
    dut.re.value = 0
    dut.we.value = 0
    dut.raddr.value = 0
    dut.waddr.value = 0
    dut.wdata.value = 0
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes in the same cycle, never to the same word."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0

    for _ in range(6000):
        read = draw.random() < 0.6
        write = draw.random() < 0.5
        raddr = draw.randrange(words)
        waddr = draw.randrange(words)
        if read and write and raddr == waddr:
            waddr = (waddr + 1) % words
        word = draw.getrandbits(width)
        dut.re.value = int(read)
        dut.raddr.value = raddr
        dut.we.value = int(write)
        dut.waddr.value = waddr
        dut.wdata.value = word
        await FallingEdge(dut.clk)

        # Registered output, stable since the rising edge
        if read and raddr in contents:
            assert int(dut.rdata.value) == contents[raddr], f"word {raddr} read wrong"
            checked += 1
        elif read and FOUR_STATE:
            assert not dut.rdata.value.is_resolvable, f"unwritten word {raddr} reads as known"
        if write:
            contents[waddr] = word
    assert checked > 1000


@cocotb.test()
async def read_after_write(dut):
    """A word written at one edge is read back at the next."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in [0, words - 1] + [draw.randrange(words) for _ in range(50)]:
        word = draw.getrandbits(width)
        dut.re.value, dut.we.value, dut.waddr.value, dut.wdata.value = 0, 1, address, word
        await FallingEdge(dut.clk)
        dut.we.value, dut.re.value, dut.raddr.value = 0, 1, address
        await FallingEdge(dut.clk)
        dut.re.value = 0
        assert int(dut.rdata.value) == word, f"word {address} read wrong"
        await FallingEdge(dut.clk)
        assert int(dut.rdata.value) == word, f"word {address} not held"


@cocotb.test()
async def build_kind(dut):
    """Arrays over 4,096 bits are built from macros, smaller ones from flops."""
    words, width = param("WORDS"), param("WIDTH")
    branch = "g_macros" if words * width > 4096 else "g_flops"
    try:
        dut._id(branch, extended=False)
    except AttributeError:
        raise AssertionError(f"{branch} not built for {words} x {width}")
    if branch == "g_macros":
        tile = dut._id("g_macros", extended=False)._id("g_row[0]", extended=False)
        assert tile is not None
