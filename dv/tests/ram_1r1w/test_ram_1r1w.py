# =============================================================================
# test_ram_1r1w.py : alm_ram_1r1w reads and writes against a dictionary
# =============================================================================

import os
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from tb.clock_reset import start_clock
from tb.seeds import param, rng
from tb.watchdog import ProgressCheck, Watchdog

# Unwritten words read as unknown only in a four-state run from an unknown start
FOUR_STATE = ("verilator" not in cocotb.SIM_NAME.lower()
              and os.environ.get("ALM_RANDOM_START", "0") != "1")

# Cycles from the controls to the array: one with CONTROL_STAGE, whose write
# data comes a cycle after its controls
OFFSET = param("CONTROL_STAGE", 0)

# A hang shows as a long run of cycles without an access
PROGRESS_LIMIT = 100


async def start(dut):
    start_clock(dut.clk)
    Watchdog(dut.clk, 100_000).start()
    dut.re.value = 0
    dut.we.value = 0
    dut.raddr.value = 0
    dut.waddr.value = 0
    dut.wdata.value = 0
    for _ in range(1 + OFFSET):
        await FallingEdge(dut.clk)
    ProgressCheck(dut.clk, [dut.re, dut.we], PROGRESS_LIMIT, log=dut._log).start()


async def issue(dut, re, raddr, we, waddr, wdata):
    """Controls of one cycle's accesses, with the write data of the write that reaches the array."""
    dut.re.value = re
    dut.raddr.value = raddr
    dut.we.value = we
    dut.waddr.value = waddr
    dut.wdata.value = wdata
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes in the same cycle, never to the same word."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0
    pending = deque()

    for _ in range(6000 + OFFSET):
        read = draw.random() < 0.6
        write = draw.random() < 0.5
        raddr = draw.randrange(words)
        waddr = draw.randrange(words)
        if read and write and raddr == waddr:
            waddr = (waddr + 1) % words
        word = draw.getrandbits(width)
        pending.append((read, raddr, write, waddr, word))
        arriving = pending.popleft() if len(pending) > OFFSET else None
        await issue(dut, int(read), raddr, int(write), waddr, arriving[4] if arriving else 0)

        # Registered output of the accesses that reached the array at this edge
        if arriving:
            was_read, was_raddr, was_write, was_waddr, was_word = arriving
            if was_read and was_raddr in contents:
                assert int(dut.rdata.value) == contents[was_raddr], f"word {was_raddr} read wrong"
                checked += 1
            elif was_read and FOUR_STATE:
                assert not dut.rdata.value.is_resolvable, f"unwritten word {was_raddr} reads as known"
            if was_write:
                contents[was_waddr] = was_word
    assert checked > 1000


@cocotb.test()
async def read_after_write(dut):
    """A word written at one edge is read back at the next, and held."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in [0, words - 1] + [draw.randrange(words) for _ in range(50)]:
        word = draw.getrandbits(width)
        await issue(dut, 0, 0, 1, address, 0 if OFFSET else word)
        await issue(dut, 1, address, 0, 0, word if OFFSET else 0)
        for _ in range(OFFSET):
            await issue(dut, 0, draw.randrange(words), 0, 0, 0)
        assert int(dut.rdata.value) == word, f"word {address} read wrong"
        await issue(dut, 0, draw.randrange(words), 0, 0, 0)
        assert int(dut.rdata.value) == word, f"word {address} not held"


@cocotb.test()
async def build_kind(dut):
    """Arrays over 4,096 bits are built from macros, smaller ones from flops.

    With CONTROL_STAGE, a macro build registers one set of controls per tile
    group.
    """
    words, width = param("WORDS"), param("WIDTH")
    branch = "g_macros" if words * width > 4096 else "g_flops"
    try:
        built = dut._id(branch, extended=False)
    except AttributeError:
        raise AssertionError(f"{branch} not built for {words} x {width}")
    if branch == "g_macros":
        tile = built._id("g_row[0]", extended=False)
        assert tile is not None
        if OFFSET:
            group = tile._id("g_group[0]", extended=False)
            assert group._id("g_stage", extended=False) is not None
