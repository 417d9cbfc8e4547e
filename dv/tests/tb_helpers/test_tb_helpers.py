# =============================================================================
# test_tb_helpers.py : checks of the shared AXI memory and stream helpers
# =============================================================================

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, gather
from cocotbext.axi import AxiBus, AxiMaster, AxiResp, AxiStreamBus, AxiStreamSink

from tb.axi import AxiMemory, ResponseIds, StreamSource
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, ProgressStalled, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 2_000


def progress_check(dut):
    channels = handshakes(dut, "m_axi_ar", "m_axi_r", "m_axi_aw", "m_axi_w", "m_axi_b", "s_axis_t")
    return ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()


async def start(dut, latency=200):
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 200_000).start()
    memory = AxiMemory(dut, read_latency=latency, write_latency=latency)
    master = AxiMaster(AxiBus.from_prefix(dut, "tm_axi"), dut.clk, dut.rst_n, reset_active_level=False)
    await reset(dut.clk, dut.rst_n)
    ResponseIds(dut).start()
    progress_check(dut)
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
async def response_ranges(dut):
    """EXOKAY ranges carry data both ways, and one read burst can mix responses per beat."""
    memory, master = await start(dut, latency=20)
    data = bytes(rng(3).getrandbits(8) for _ in range(128))
    memory.write(0x5000, data)
    memory.fail_reads(0x5000, 0x5080, AxiResp.EXOKAY)
    memory.fail_writes(0x6000, 0x6040, AxiResp.EXOKAY)
    result = await master.read(0x5000, 128)
    assert result.resp == AxiResp.EXOKAY and result.data == data
    assert (await master.write(0x6000, data[:64])).resp == AxiResp.EXOKAY
    assert memory.read(0x6000, 64) == data[:64]
    memory.clear_errors()

    # the third beat fails, the others keep their data
    beats = []
    memory.fail_reads(0x5040, 0x5060, AxiResp.DECERR, count=1)
    memory.fail_reads(0x5000, 0x5080, AxiResp.EXOKAY, count=1)
    task = cocotb.start_soon(master.read(0x5000, 128))
    while len(beats) < 4:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            beats.append((int(dut.m_axi_rresp.value), int(dut.m_axi_rdata.value)))
    result = await task
    assert [resp for resp, _ in beats] == [AxiResp.EXOKAY, AxiResp.EXOKAY, AxiResp.DECERR,
                                           AxiResp.EXOKAY]
    assert beats[2][1] == 0
    for n in (0, 1, 3):
        assert beats[n][1] == int.from_bytes(data[32 * n:32 * n + 32], "little")
    assert (await master.read(0x5000, 128)).resp == AxiResp.OKAY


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


async def handshake(dut, valid, ready):
    """Raise valid at a falling edge and hold it until a rising edge takes it."""
    await FallingEdge(dut.clk)
    valid.value = 1
    while True:
        await ReadOnly()
        taken = int(ready.value)
        await RisingEdge(dut.clk)
        if taken:
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    valid.value = 0


@cocotb.test()
async def wrong_response_ids(dut):
    """A read or write answered with another ID than its request's fails the ID check."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 10_000).start()
    memory = AxiMemory(dut, read_latency=20, write_latency=20)
    for name in ("arvalid", "awvalid", "wvalid", "arburst", "awburst", "arsize", "awsize",
                 "arlen", "awlen", "wlast", "wstrb", "wdata"):
        getattr(dut, f"tm_axi_{name}").value = 0
    dut.tm_axi_rready.value = 1
    dut.tm_axi_bready.value = 1
    await reset(dut.clk, dut.rst_n)
    progress_check(dut)

    # Right IDs pass, with the check counting their beats
    check = ResponseIds(dut).start()
    for name, value in (("arid", 2), ("araddr", 0x6000), ("arlen", 1), ("arsize", 5), ("arburst", 1),
                        ("awid", 5), ("awaddr", 0x7000), ("awlen", 0), ("awsize", 5), ("awburst", 1),
                        ("wstrb", (1 << 32) - 1), ("wlast", 1)):
        getattr(dut, f"tm_axi_{name}").value = value
    await handshake(dut, dut.tm_axi_arvalid, dut.tm_axi_arready)
    await handshake(dut, dut.tm_axi_awvalid, dut.tm_axi_awready)
    await handshake(dut, dut.tm_axi_wvalid, dut.tm_axi_wready)
    await ClockCycles(dut.clk, 40)
    assert check.beats == 3, f"the check saw {check.beats} response beats, not 3"

    # A wrong R ID
    memory.answer_wrong_ids(1)
    await handshake(dut, dut.tm_axi_arvalid, dut.tm_axi_arready)
    with pytest.raises(AssertionError, match="R beat with ID 3 answers a read burst with ID 2"):
        await check.task

    # A wrong B ID
    await ClockCycles(dut.clk, 40)
    check = ResponseIds(dut, read=False).start()
    await handshake(dut, dut.tm_axi_awvalid, dut.tm_axi_awready)
    await handshake(dut, dut.tm_axi_wvalid, dut.tm_axi_wready)
    with pytest.raises(AssertionError, match="B with ID 4 answers a write burst with ID 5"):
        await check.task


@cocotb.test()
async def progress_check_stops_a_hang(dut):
    """The progress check fails a run whose channels stop moving, at its cycle limit."""
    memory, master = await start(dut, latency=20)
    check = ProgressCheck(dut.clk, handshakes(dut, "m_axi_ar", "m_axi_r"), 100).start()
    assert (await master.read(0x8000, 64)).resp == AxiResp.OKAY
    begin = memory.cycle
    with pytest.raises(ProgressStalled, match="no handshake on any channel for 100 cycles"):
        await check.task
    assert 95 <= memory.cycle - begin <= 105, f"stopped {memory.cycle - begin} cycles after the read"


@cocotb.test()
async def stream_pace_and_user(dut):
    """The stream source paces beats and carries one TUSER value per beat."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 50_000).start()
    source = StreamSource(dut)
    sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "ts_axis"), dut.clk, dut.rst_n, reset_active_level=False)
    await reset(dut.clk, dut.rst_n)
    progress_check(dut)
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
