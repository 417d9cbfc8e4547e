# =============================================================================
# raw_regs.py : edge-timed register accesses on the AXI4-Lite port
# =============================================================================

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# The register master of tb.driver is left idle while these run, because it
# would take their responses as its own.


class Edges:
    """Rising edges since the start, read in the ReadOnly phase of a cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.count += 1


async def raw_write(dut, edges, address, value, limit=50):
    """Offer AW and W together after a falling edge; return the edge that takes them."""
    dut.s_axil_awaddr.value = address
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    taken = None
    for _ in range(limit):
        await ReadOnly()
        address_taken = int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value)
        data_taken = int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
        response = int(dut.s_axil_bvalid.value)
        now = edges.count
        await FallingEdge(dut.clk)
        if address_taken and data_taken and taken is None:
            taken = now + 1
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
        elif (address_taken or data_taken) and taken is None:
            raise AssertionError("write address and data taken at different edges")
        if response and taken is not None:
            return taken
    raise AssertionError("register write unfinished")


async def raw_read(dut, address, limit=50):
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    for _ in range(limit):
        await ReadOnly()
        address_taken = int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value)
        valid = int(dut.s_axil_rvalid.value)
        data = int(dut.s_axil_rdata.value) if valid else None
        await FallingEdge(dut.clk)
        if address_taken:
            dut.s_axil_arvalid.value = 0
        if valid and not int(dut.s_axil_arvalid.value):
            return data
    raise AssertionError("register read unfinished")
