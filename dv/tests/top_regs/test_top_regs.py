# =============================================================================
# test_top_regs.py : register file through the top-level AXI4-Lite port
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from alm_model import record
from alm_model.params import DESC_BYTES, Descriptor
from tb.axi import AxiMemory, RegisterMaster, StreamSource
from tb.clock_reset import reset, start_clock
from tb.cores import build_cores, config_cores
from tb.watchdog import Watchdog

# =============================================================================
# Register map
# =============================================================================

ID              = 0x000
CTRL            = 0x004
STATUS          = 0x008
IRQ_STATUS      = 0x00C
IRQ_ENABLE      = 0x010
RING_BASE_LO    = 0x014
RING_BASE_HI    = 0x018
RING_SIZE       = 0x01C
RING_TAIL       = 0x020
RING_HEAD       = 0x024
COMPLETED_COUNT = 0x028
ABORT           = 0x02C
LLR_CLIP        = 0x030
MS_OFFSET       = 0x034
CONFIG          = 0x038

ID_VALUE = 0x414C4D02
ENABLE, RESUME, SKIP = 1, 2, 4
BUSY, HALTED, DESC_ERR, RECORD_ERR = 1, 2, 4, 8
IRQ_DONE, IRQ_DESC_ERR, IRQ_RECORD_ERR = 1, 2, 4

RESET_VALUES = {
    ID: ID_VALUE, CTRL: 0, STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, RING_BASE_LO: 0,
    RING_BASE_HI: 0, RING_SIZE: 0, RING_TAIL: 0, RING_HEAD: 0, COMPLETED_COUNT: 0,
    LLR_CLIP: 127, MS_OFFSET: 1,
}

# read-write fields: (offset, mask)
RW_FIELDS = [
    (CTRL, 0x1), (IRQ_ENABLE, 0x7), (RING_BASE_LO, 0xFFFFFF80), (RING_BASE_HI, 0xFF),
    (RING_SIZE, 0xFFFF), (RING_TAIL, 0xFFFF), (RING_HEAD, 0xFFFF), (LLR_CLIP, 0x7F),
    (MS_OFFSET, 0xF),
]

RING = 0x10_0000
RECORDS = 0x20_0000


def config_value(p):
    return p | 8 << 12 | 64 << 16


# =============================================================================
# Raw AXI4-Lite driving, for accesses tied to a given cycle
# =============================================================================


AXIL_INPUTS = ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
               "araddr", "arprot", "arvalid", "rready")


def idle_axil(dut):
    for name in AXIL_INPUTS:
        getattr(dut, f"s_axil_{name}").value = 0


def idle_inputs(dut):
    idle_axil(dut)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tdata.value = 0
    dut.s_axis_tuser.value = 0
    dut.s_axis_tlast.value = 0
    for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid",
                 "rdata", "rresp", "rlast"):
        getattr(dut, f"m_axi_{name}").value = 0


async def raw_access(dut, read=None, write=None, limit=50):
    """Offer a read, a write or both in the current cycle; return edges and data.

    Must be called just after a falling edge. Returns a dict with the edge of
    each address handshake, the read data and both response codes.
    """
    edge = 0
    result = {}
    if read is not None:
        dut.s_axil_araddr.value = read
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
    if write is not None:
        address, value = write
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
    waiting = {"ar": read is not None, "aw": write is not None, "w": write is not None,
               "r": read is not None, "b": write is not None}
    while any(waiting.values()) and edge < limit:
        await ReadOnly()
        edge += 1
        for channel in ("ar", "aw", "w"):
            if waiting[channel] and int(getattr(dut, f"s_axil_{channel}valid").value) and \
                    int(getattr(dut, f"s_axil_{channel}ready").value):
                waiting[channel] = False
                result[channel] = edge
        if waiting["r"] and int(dut.s_axil_rvalid.value):
            waiting["r"] = False
            result["r"] = edge
            result["data"] = int(dut.s_axil_rdata.value)
            result["rresp"] = int(dut.s_axil_rresp.value)
        if waiting["b"] and int(dut.s_axil_bvalid.value):
            waiting["b"] = False
            result["b"] = edge
            result["bresp"] = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.clk)
        for channel in ("ar", "aw", "w"):
            if channel in result:
                getattr(dut, f"s_axil_{channel}valid").value = 0
        if "r" in result:
            dut.s_axil_rready.value = 0
        if "b" in result:
            dut.s_axil_bready.value = 0
    assert not any(waiting.values()), f"register access unfinished after {limit} cycles: {waiting}"
    return result


# =============================================================================
# Tests on raw signals
# =============================================================================


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """A read and a write offered as reset ends are taken at the second edge.

    The register port's ready outputs come from registers, so they rise one
    cycle after reset ends.
    """
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 20_000).start()
    idle_inputs(dut)
    for _ in range(5):
        await FallingEdge(dut.clk)

    # read offered in the cycle reset is released
    dut.rst_n.value = 1
    result = await raw_access(dut, read=ID)
    assert result["ar"] == 2, f"AR taken at cycle {result['ar']} after reset"
    assert result["data"] == ID_VALUE and result["rresp"] == 0

    # write offered in the first cycle after a second reset
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    result = await raw_access(dut, write=(LLR_CLIP, 0x33))
    assert result["aw"] == 2 and result["w"] == 2, f"write taken at {result} after reset"
    assert result["bresp"] == 0
    result = await raw_access(dut, read=LLR_CLIP)
    assert result["data"] == 0x33


@cocotb.test()
async def reset_during_access(dut):
    """A reset in the middle of register traffic returns every register to its reset value."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 20_000).start()
    idle_inputs(dut)
    await reset(dut.clk, dut.rst_n)
    await raw_access(dut, write=(MS_OFFSET, 9))
    await raw_access(dut, write=(IRQ_ENABLE, 7))

    # reset while a write is offered and unanswered
    dut.s_axil_awaddr.value = LLR_CLIP
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    idle_axil(dut)

    # Outputs are registered, so they are checked from the first edge in reset on.
    for _ in range(3):
        await FallingEdge(dut.clk)
        await ReadOnly()
        outputs = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                   "s_axil_rvalid", "s_axis_tready", "m_axi_arvalid", "m_axi_awvalid",
                   "m_axi_wvalid", "m_axi_rready", "m_axi_bready", "irq")
        high = [name for name in outputs if str(getattr(dut, name).value) != "0"]
        assert not high, f"valid, ready or irq outputs not low in reset: {high}"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    first = await raw_access(dut, read=MS_OFFSET)
    assert first["ar"] == 2 and first["data"] == 1, f"MS_OFFSET after reset {first}"
    for offset, value in RESET_VALUES.items():
        seen = (await raw_access(dut, read=offset))["data"]
        assert seen == value, f"register {offset:#x} reads {seen:#x} after reset, expected {value:#x}"


@cocotb.test()
async def read_and_write_in_one_cycle(dut):
    """A read in the cycle of a write to the same register returns the old value."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 20_000).start()
    idle_inputs(dut)
    await reset(dut.clk, dut.rst_n)
    for offset, old, new in ((LLR_CLIP, 127, 40), (MS_OFFSET, 1, 6), (IRQ_ENABLE, 0, 5)):
        result = await raw_access(dut, read=offset, write=(offset, new))
        if result["ar"] == result["aw"] == result["w"]:
            assert result["data"] == old, f"{offset:#x}: read in the write's cycle gave {result['data']}"
        elif result["ar"] < result["aw"]:
            assert result["data"] == old
        else:
            assert result["data"] == new
        assert (await raw_access(dut, read=offset))["data"] == new


# =============================================================================
# Tests through the register master
# =============================================================================


class Top:
    def __init__(self, dut):
        self.dut = dut

    async def start(self, watchdog=200_000, memory=True):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, watchdog).start()
        idle_inputs(dut)
        self.regs = RegisterMaster(dut)
        await reset(dut.clk, dut.rst_n)
        if memory:
            await FallingEdge(dut.clk)
            await ReadOnly()
            unknown = [n for n in ("m_axi_rready", "m_axi_bready", "m_axi_arvalid",
                                   "m_axi_awvalid", "m_axi_wvalid", "s_axis_tready")
                       if not getattr(dut, n).value.is_resolvable]
            assert not unknown, f"control outputs unknown after reset: {unknown}"
            await FallingEdge(dut.clk)
            self.memory = AxiMemory(dut, read_latency=20, write_latency=20)
            self.stream = StreamSource(dut)

            # The models start their idle data lines at X. Drive them to zero,
            # because the block's rready and bready follow the ID lines even
            # while valid is low, and an X there stops the models.
            for name in ("m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp",
                         "m_axi_rlast", "s_axis_tdata", "s_axis_tuser", "s_axis_tlast"):
                getattr(dut, name).value = 0

    async def poll(self, offset, mask, value, limit=200):
        for _ in range(limit):
            seen = await self.regs.read_ok(offset)
            if seen & mask == value:
                return seen
            for _ in range(20):
                await RisingEdge(self.dut.clk)
        raise AssertionError(f"register {offset:#x} never reached {value:#x} under {mask:#x}, "
                             f"last {seen:#x}")


@cocotb.test()
async def reset_values_and_fields(dut):
    """Reset values, read-write masks, read-only and unmapped addresses, byte strobes."""
    top = Top(dut)
    await top.start(memory=False)
    regs = top.regs
    for offset, value in RESET_VALUES.items():
        seen = await regs.read_ok(offset)
        assert seen == value, f"register {offset:#x} resets to {seen:#x}, expected {value:#x}"
    config = await regs.read_ok(CONFIG)
    assert config >> 12 & 0xF == 8 and config >> 16 & 0xFF == 64 and config & 0x3FF in (64, 384), \
        f"CONFIG {config:#x}"
    assert config_cores(config) == build_cores(), \
        f"CONFIG.DEC_CORES {config_cores(config)}, the build has {build_cores()} cores"

    # read-write fields keep exactly their bits
    for offset, mask in RW_FIELDS:
        if offset == CTRL:
            continue
        for value in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
            await regs.write_ok(offset, value)
            seen = await regs.read_ok(offset)
            assert seen == value & mask, f"{offset:#x}: wrote {value:#x}, read {seen:#x}"

    # read-only registers ignore writes
    for offset in (ID, STATUS, COMPLETED_COUNT, CONFIG):
        before = await regs.read_ok(offset)
        await regs.write_ok(offset, 0xFFFFFFF0 if offset == STATUS else 0xFFFFFFFF)
        assert await regs.read_ok(offset) == before, f"read-only {offset:#x} changed"

    # a write with partial strobes is answered OKAY and ignored
    await regs.write_ok(LLR_CLIP, 99)
    result = await regs.master.write(LLR_CLIP, bytes([5, 0]))
    assert int(result.resp) == 0
    result = await regs.master.write(LLR_CLIP + 1, bytes([7]))
    assert int(result.resp) == 0
    assert await regs.read_ok(LLR_CLIP) == 99

    # unmapped addresses read zero and ignore writes
    for offset in (0x03C, 0x040, 0x100, 0x7FC, 0xFFC):
        await regs.write_ok(offset, 0xFFFFFFFF)
        assert await regs.read_ok(offset) == 0, f"unmapped {offset:#x} reads nonzero"
    for offset, value in ((LLR_CLIP, 99), (MS_OFFSET, 0), (RING_SIZE, 0)):
        assert await regs.read_ok(offset) == value

    # the ring position is fixed while fetching is enabled (an empty ring fetches nothing)
    await regs.write_ok(RING_HEAD, 3)
    await regs.write_ok(CTRL, ENABLE)
    assert await regs.read_ok(CTRL) & ENABLE
    await regs.write_ok(RING_HEAD, 9)
    await regs.write_ok(RING_SIZE, 0)
    await regs.write_ok(RING_BASE_LO, 0xFFFFFF80)
    await regs.write_ok(RING_BASE_HI, 0xFF)
    assert await regs.read_ok(RING_HEAD) == 3, "RING_HEAD written while ENABLE was set"
    assert await regs.read_ok(RING_BASE_LO) == 0, "RING_BASE_LO written while ENABLE was set"
    assert await regs.read_ok(RING_BASE_HI) == 0, "RING_BASE_HI written while ENABLE was set"
    await regs.write_ok(CTRL, 0)
    await regs.write_ok(RING_HEAD, 0)
    assert await regs.read_ok(RING_HEAD) == 0
    assert await regs.read_ok(STATUS) == 0
    assert not int(dut.irq.value)
    top.watchdog.stop()


def descriptor_bytes(tbs=0, record_addr=RECORDS, user_tag=0x1234ABCD):
    desc = Descriptor(tbs=tbs, n_re=12, mod=1, zc=384, iter_max=4, record_addr=record_addr,
                      out_addr=0x30_0000, softbuf_addr=0x40_0000, user_tag=user_tag)
    return desc.pack()


@cocotb.test()
async def descriptor_error_w1c_resume_and_skip(dut):
    """A descriptor read error halts the ring; W1C flags, RESUME and SKIP, DONE and the count."""
    top = Top(dut)
    await top.start(watchdog=400_000)
    regs, memory = top.regs, top.memory

    memory.write(RING, descriptor_bytes(tbs=0, user_tag=0xCAFE0001))
    memory.write(RING + DESC_BYTES, descriptor_bytes(tbs=0, user_tag=0xCAFE0002))
    memory.write(RECORDS, bytes([0xEE]) * 256)
    memory.fail_reads(RING, RING + DESC_BYTES)
    await regs.write_ok(RING_BASE_LO, RING)
    await regs.write_ok(RING_BASE_HI, 0)
    await regs.write_ok(RING_SIZE, 4)
    await regs.write_ok(RING_TAIL, 1)
    await regs.write_ok(CTRL, ENABLE)

    # the failed read halts the ring at index 0
    await top.poll(STATUS, HALTED | DESC_ERR, HALTED | DESC_ERR)
    assert await regs.read_ok(IRQ_STATUS) == IRQ_DESC_ERR
    assert await regs.read_ok(RING_HEAD) == 0
    assert not int(dut.irq.value), "irq without an enable"
    await regs.write_ok(IRQ_ENABLE, IRQ_DESC_ERR)
    await RisingEdge(dut.clk)
    assert int(dut.irq.value), "irq low with DESC_ERR enabled and pending"

    # write-one-to-clear: zeros change nothing, ones clear their flag only
    await regs.write_ok(IRQ_STATUS, 0)
    assert await regs.read_ok(IRQ_STATUS) == IRQ_DESC_ERR
    await regs.write_ok(IRQ_STATUS, IRQ_DONE | IRQ_RECORD_ERR)
    assert await regs.read_ok(IRQ_STATUS) == IRQ_DESC_ERR
    await regs.write_ok(IRQ_STATUS, IRQ_DESC_ERR)
    assert await regs.read_ok(IRQ_STATUS) == 0
    await RisingEdge(dut.clk)
    assert not int(dut.irq.value)
    await regs.write_ok(STATUS, DESC_ERR)
    status = await regs.read_ok(STATUS)
    assert status & (HALTED | DESC_ERR) == HALTED, f"STATUS {status:#x} after clearing DESC_ERR"

    # RESUME refetches index 0; the rejected job writes only its record
    memory.clear_errors()
    await regs.write_ok(IRQ_ENABLE, IRQ_DONE)
    await regs.write_ok(CTRL, ENABLE | RESUME)
    await top.stream.send([0x1111], [0x0101])
    await top.poll(IRQ_STATUS, IRQ_DONE, IRQ_DONE)
    assert int(dut.irq.value)
    assert await regs.read_ok(COMPLETED_COUNT) == 1
    assert await regs.read_ok(RING_HEAD) == 1
    expected = record.Record(record.PARAM_ERR, 0, 0, 0xCAFE0001, []).to_bytes()
    seen = memory.read(RECORDS, 32)
    assert seen == expected, f"record {record.describe_difference(expected, seen)}"
    await regs.write_ok(IRQ_STATUS, IRQ_DONE)
    assert not await regs.read_ok(IRQ_STATUS) & IRQ_DONE

    # SKIP writes the failed descriptor off: its packet is consumed and no record written
    memory.write(RECORDS, bytes([0xEE]) * 256)
    memory.fail_reads(RING + DESC_BYTES, RING + 2 * DESC_BYTES)
    await regs.write_ok(RING_TAIL, 2)
    await top.poll(STATUS, HALTED, HALTED)
    assert await regs.read_ok(RING_HEAD) == 1
    await regs.write_ok(CTRL, ENABLE | SKIP)
    await top.stream.send([0x2222, 0x3333], [0x0101, 0x0101])
    await top.poll(IRQ_STATUS, IRQ_DONE, IRQ_DONE)
    assert await regs.read_ok(COMPLETED_COUNT) == 2
    assert await regs.read_ok(RING_HEAD) == 2
    assert memory.read(RECORDS, 256) == bytes([0xEE]) * 256, "a skipped descriptor wrote a record"
    status = await top.poll(STATUS, BUSY | HALTED, 0)
    assert status >> 8 & 0xF == 0, f"STATUS.JOBS {status >> 8 & 0xF} when idle"

    # RESUME and SKIP without a halt change nothing
    await regs.write_ok(CTRL, ENABLE | RESUME | SKIP)
    assert await regs.read_ok(RING_HEAD) == 2
    assert await regs.read_ok(COMPLETED_COUNT) == 2
    top.watchdog.stop()
