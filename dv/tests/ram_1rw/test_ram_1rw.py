# =============================================================================
# test_ram_1rw.py : alm_ram_1rw reads and writes against a dictionary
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
    dut.ce.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    for _ in range(1 + OFFSET):
        await FallingEdge(dut.clk)
    ProgressCheck(dut.clk, [dut.ce], PROGRESS_LIMIT, log=dut._log).start()


async def issue(dut, ce, we, addr, wdata):
    """Controls of one access, with the write data of the access that reaches the array."""
    dut.ce.value = ce
    dut.we.value = we
    dut.addr.value = addr
    dut.wdata.value = wdata
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes; every read of a written word returns it."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0
    pending = deque()

    for _ in range(6000 + OFFSET):
        op = draw.random()
        access = (op < 0.8, op < 0.4, draw.randrange(words), draw.getrandbits(width))
        pending.append(access)
        arriving = pending.popleft() if len(pending) > OFFSET else None
        await issue(dut, int(access[0]), int(access[1]), access[2], arriving[3] if arriving else 0)

        # Registered output of the access that reached the array at this edge
        if arriving and arriving[0]:
            _, write, address, word = arriving
            if write:
                contents[address] = word
            elif address in contents:
                assert int(dut.rdata.value) == contents[address], f"word {address} read wrong"
                checked += 1
            elif FOUR_STATE:
                assert not dut.rdata.value.is_resolvable, f"unwritten word {address} reads as known"
    assert checked > 1000


@cocotb.test()
async def read_holds(dut):
    """A word written is read back and holds through idle cycles until the next access."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in (0, words - 1, words // 2):
        word = draw.getrandbits(width)
        await issue(dut, 1, 1, address, 0 if OFFSET else word)
        await issue(dut, 1, 0, address, word if OFFSET else 0)
        for _ in range(OFFSET):
            await issue(dut, 0, 0, draw.randrange(words), 0)
        assert int(dut.rdata.value) == word, f"word {address} read wrong"
        for _ in range(4):
            await issue(dut, 0, 0, draw.randrange(words), draw.getrandbits(width))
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
