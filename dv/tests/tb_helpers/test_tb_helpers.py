# =============================================================================
# test_tb_helpers.py : checks of the shared AXI memory and stream helpers
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, gather
from cocotbext.axi import AxiBus, AxiMaster, AxiResp, AxiStreamBus, AxiStreamSink

from tb.axi import AxiMemory, StreamSource
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import Watchdog


async def start(dut, latency=200):
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 200_000).start()
    memory = AxiMemory(dut, read_latency=latency, write_latency=latency)
    master = AxiMaster(AxiBus.from_prefix(dut, "tm_axi"), dut.clk, dut.rst_n, reset_active_level=False)
    await reset(dut.clk, dut.rst_n)
    return memory, master


@cocotb.test()
async def latency_and_data(dut):
    """A write answers after the write latency and reads back after the read latency."""
    memory, master = await start(dut)
    data = bytes(rng(1).getrandbits(8) for _ in range(128))
    begin = memory.cycle
    result = await master.write(0x1000, data)
    assert result.resp == AxiResp.OKAY
    assert memory.cycle - begin >= 200, f"write answered after {memory.cycle - begin} cycles"
    assert memory.read(0x1000, 128) == data
    begin = memory.cycle
    result = await master.read(0x1000, 128)
    assert result.resp == AxiResp.OKAY and result.data == data
    assert 200 <= memory.cycle - begin < 260, f"read answered after {memory.cycle - begin} cycles"


@cocotb.test()
async def reads_overlap(dut):
    """Eight reads in flight together take about one latency, not eight."""
    memory, master = await start(dut)
    for index in range(8):
        memory.write(0x2000 + 64 * index, bytes([index]) * 64)
    begin = memory.cycle
    results = await gather(*[master.read(0x2000 + 64 * index, 64) for index in range(8)])
    for index, result in enumerate(results):
        assert result.data == bytes([index]) * 64
    assert memory.cycle - begin < 300, f"eight reads took {memory.cycle - begin} cycles"


@cocotb.test()
async def error_ranges(dut):
    """Reads and writes that touch an error range answer SLVERR; failed writes change nothing."""
    memory, master = await start(dut, latency=20)
    memory.fail_reads(0x3000, 0x3040)
    memory.fail_writes(0x4000, 0x4020)
    memory.write(0x4000, bytes(64))
    assert (await master.read(0x3020, 32)).resp == AxiResp.SLVERR
    assert (await master.read(0x3040, 32)).resp == AxiResp.OKAY
    assert (await master.write(0x4000, b"\xff" * 64)).resp == AxiResp.SLVERR
    assert memory.read(0x4000, 64) == bytes(64)
    assert (await master.write(0x4020, b"\xff" * 32)).resp == AxiResp.OKAY
    memory.clear_errors()
    assert (await master.read(0x3020, 32)).resp == AxiResp.OKAY


@cocotb.test()
async def backpressure(dut):
    """Random stalls on every channel keep the data intact."""
    memory, master = await start(dut, latency=30)
    memory.backpressure(0.4)
    draw = rng(2)
    for index in range(6):
        data = bytes(draw.getrandbits(8) for _ in range(256))
        address = 0x10000 + 0x400 * index
        assert (await master.write(address, data)).resp == AxiResp.OKAY
        assert (await master.read(address, 256)).data == data


@cocotb.test()
async def reset_drops_responses(dut):
    """A reset in mid-burst drops the read in flight; no beat is offered after it."""
    memory, master = await start(dut, latency=50)
    cocotb.start_soon(master.read(0x5000, 64))
    await ClockCycles(dut.clk, 20)
    await reset(dut.clk, dut.rst_n, cycles=2)
    for _ in range(120):
        await RisingEdge(dut.clk)
        assert int(dut.m_axi_rvalid.value) == 0, "read beat offered after reset"


@cocotb.test()
async def stream_pace_and_user(dut):
    """The stream source paces beats and carries one TUSER value per beat."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 50_000).start()
    source = StreamSource(dut)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "ts_axis"), dut.clk, dut.rst_n, reset_active_level=False)
    await reset(dut.clk, dut.rst_n)
    draw = rng(3)
    beats = [draw.getrandbits(64) for _ in range(70)]
    users = [draw.getrandbits(16) for _ in range(70)]
    source.pace(3.5)
    counting = cocotb.start_soon(_count_valid(dut, 70))
    await source.send(beats, users)
    frame = await sink.recv()
    span = await counting
    assert bytes(frame.tdata) == b"".join(b.to_bytes(8, "little") for b in beats)
    assert [frame.tuser[8 * i] for i in range(70)] == users
    assert 230 <= span <= 260, f"70 beats at 3.5 cycles took {span} cycles"


async def _count_valid(dut, beats):
    seen = 0
    cycles = 0
    while seen < beats:
        await RisingEdge(dut.clk)
        if seen:
            cycles += 1
        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            seen += 1
    await FallingEdge(dut.clk)
    return cycles
