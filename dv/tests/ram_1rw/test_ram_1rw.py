# =============================================================================
# test_ram_1rw.py : alm_ram_1rw reads and writes against a dictionary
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
    dut.ce.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes; every read of a written word returns it."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0

    for _ in range(6000):
        op = draw.random()
        address = draw.randrange(words)
        word = draw.getrandbits(width)
        dut.ce.value = int(op < 0.8)
        dut.we.value = int(op < 0.4)
        dut.addr.value = address
        dut.wdata.value = word
        await FallingEdge(dut.clk)

        # Registered output, stable since the rising edge
        if op < 0.4:
            contents[address] = word
        elif op < 0.8:
            if address in contents:
                assert int(dut.rdata.value) == contents[address], f"word {address} read wrong"
                checked += 1
            elif FOUR_STATE:
                assert not dut.rdata.value.is_resolvable, f"unwritten word {address} reads as known"
    assert checked > 1000


@cocotb.test()
async def read_holds(dut):
    """Read data holds through idle cycles until the next access."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in (0, words - 1, words // 2):
        word = draw.getrandbits(width)
        dut.ce.value, dut.we.value, dut.addr.value, dut.wdata.value = 1, 1, address, word
        await FallingEdge(dut.clk)
        dut.we.value = 0
        await FallingEdge(dut.clk)
        dut.ce.value = 0
        dut.addr.value = draw.randrange(words)
        for _ in range(4):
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
