# =============================================================================
# test_ram_1rw_stage.py : alm_ram_1rw with registered controls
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
    await FallingEdge(dut.clk)


async def issue(dut, ce, we, addr, wdata_of_previous):
    """Controls of one access with the write data of the access before it."""
    dut.ce.value = ce
    dut.we.value = we
    dut.addr.value = addr
    dut.wdata.value = wdata_of_previous
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_access(dut):
    """Random reads and writes with controls one cycle ahead of the data."""
    assert param("CONTROL_STAGE") == 1, "this test needs CONTROL_STAGE=1"
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(1)
    contents = {}
    checked = 0
    previous = None

    for _ in range(6001):
        op = draw.random()
        access = (op < 0.8, op < 0.4, draw.randrange(words), draw.getrandbits(width))
        await issue(dut, int(access[0]), int(access[1]), access[2],
                    previous[3] if previous else 0)

        # The access of the previous cycle has now reached the array
        if previous and previous[0]:
            _, write, address, word = previous
            if write:
                contents[address] = word
            elif address in contents:
                assert int(dut.rdata.value) == contents[address], f"word {address} read wrong"
                checked += 1
            elif FOUR_STATE:
                assert not dut.rdata.value.is_resolvable, f"unwritten word {address} reads as known"
        previous = access
    assert checked > 1000


@cocotb.test()
async def read_holds(dut):
    """Read data appears two cycles after ce and holds until the next access."""
    await start(dut)
    words, width = param("WORDS"), param("WIDTH")
    draw = rng(2)
    for address in (0, words - 1, words // 2):
        word = draw.getrandbits(width)
        await issue(dut, 1, 1, address, 0)
        await issue(dut, 1, 0, address, word)
        await issue(dut, 0, 0, draw.randrange(words), 0)
        assert int(dut.rdata.value) == word, f"word {address} read wrong"
        for _ in range(4):
            await issue(dut, 0, 0, draw.randrange(words), draw.getrandbits(width))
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
