# =============================================================================
# test_ram_1r1w_stage.py : alm_ram_1r1w with registered controls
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
    await FallingEdge(dut.clk)


async def issue(dut, re, raddr, we, waddr, wdata_of_previous):
    """Controls of one cycle's accesses with the write data of the cycle before."""
    dut.re.value = re
    dut.raddr.value = raddr
    dut.we.value = we
    dut.waddr.value = waddr
    dut.wdata.value = wdata_of_previous
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes in the same cycle, never to the same word."""
    assert param("CONTROL_STAGE") == 1, "this test needs CONTROL_STAGE=1"
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0
    previous = None

    for _ in range(6001):
        read = draw.random() < 0.6
        write = draw.random() < 0.5
        raddr = draw.randrange(words)
        waddr = draw.randrange(words)
        if read and write and raddr == waddr:
            waddr = (waddr + 1) % words
        word = draw.getrandbits(width)
        await issue(dut, int(read), raddr, int(write), waddr, previous[4] if previous else 0)

        # The accesses of the previous cycle have now reached the array
        if previous:
            was_read, was_raddr, was_write, was_waddr, was_word = previous
            if was_read and was_raddr in contents:
                assert int(dut.rdata.value) == contents[was_raddr], f"word {was_raddr} read wrong"
                checked += 1
            elif was_read and FOUR_STATE:
                assert not dut.rdata.value.is_resolvable, f"unwritten word {was_raddr} reads as known"
            if was_write:
                contents[was_waddr] = was_word
        previous = (read, raddr, write, waddr, word)
    assert checked > 1000


@cocotb.test()
async def read_after_write(dut):
    """A word written is read back by a read issued the next cycle, and held."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in [0, words - 1] + [draw.randrange(words) for _ in range(50)]:
        word = draw.getrandbits(width)
        await issue(dut, 0, 0, 1, address, 0)
        await issue(dut, 1, address, 0, 0, word)
        await issue(dut, 0, draw.randrange(words), 0, 0, 0)
        assert int(dut.rdata.value) == word, f"word {address} read wrong"
        await issue(dut, 0, draw.randrange(words), 0, 0, 0)
        assert int(dut.rdata.value) == word, f"word {address} not held"


@cocotb.test()
async def build_kind(dut):
    """Macro builds register one set of controls per tile group."""
    words, width = param("WORDS"), param("WIDTH")
    branch = "g_macros" if words * width > 4096 else "g_flops"
    built = dut._id(branch, extended=False)
    assert built is not None, f"{branch} not built for {words} x {width}"
    if branch == "g_macros":
        group = built._id("g_row[0]", extended=False)._id("g_group[0]", extended=False)
        assert group._id("g_stage", extended=False) is not None
