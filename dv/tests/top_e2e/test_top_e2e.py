# =============================================================================
# test_top_e2e.py : transport blocks from the encoder chain through the top
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from alm_model import record, top, vectors
from alm_model.ratematch import cb_address
from tb.axi import AxiMemory, RegisterMaster, StreamSource
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import Watchdog

CTRL, STATUS, IRQ_STATUS = 0x004, 0x008, 0x00C
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_TAIL = 0x014, 0x018, 0x01C, 0x020
COMPLETED_COUNT, CONFIG = 0x028, 0x038

RING = 0x0010_0000
SOFTBUF = 0x0100_0000
OUTPUT = 0x0200_0000
RECORDS = 0x0300_0000
FILL = 0xEE


class Bench:
    def __init__(self, dut, salt, latency=200, busy=0.2):
        self.dut = dut
        self.draw = rng(salt)
        self.latency = latency
        self.busy = busy

    async def start(self, watchdog):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, watchdog).start()
        for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid",
                     "rdata", "rresp", "rlast"):
            getattr(dut, f"m_axi_{name}").value = 0
        for name in ("tvalid", "tdata", "tuser", "tlast"):
            getattr(dut, f"s_axis_{name}").value = 0
        self.regs = RegisterMaster(dut)
        await reset(dut.clk, dut.rst_n)
        await FallingEdge(dut.clk)
        self.memory = AxiMemory(dut, read_latency=self.latency, write_latency=self.latency)
        self.stream = StreamSource(dut)

        # The models start their idle data lines at X; the block's rready and
        # bready follow the ID lines even while valid is low.
        for name in ("m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp",
                     "m_axi_rlast", "s_axis_tdata", "s_axis_tuser", "s_axis_tlast"):
            getattr(dut, name).value = 0
        self.memory.backpressure(self.busy, salt=self.draw.getrandbits(16))
        if self.busy:
            self.stream.stall(self.busy, salt=self.draw.getrandbits(16))
        self.p = (await self.regs.read_ok(CONFIG)) & 0x3FF
        self.model = top.DecoderModel(p=self.p)

    async def run(self, transmissions, ring_size=16):
        """Post every job, stream its packet, and compare memory with the model."""
        regs, memory = self.regs, self.memory
        expected = []
        for index, tx in enumerate(transmissions):
            desc = tx.desc
            desc.ctx = index % 64
            desc.softbuf_addr = SOFTBUF + index * 0x10_0000
            desc.out_addr = OUTPUT + index * 0x1_0000 + 32 * (index % 5)
            desc.record_addr = RECORDS + index * 0x1000
            desc.user_tag = 0x5EED0000 + index
            slot = index % ring_size
            memory.write(RING + 64 * slot, desc.pack())
            memory.write(desc.out_addr - 64, bytes([FILL]) * (desc.tbs // 8 + 128))
            memory.write(desc.record_addr, bytes([FILL]) * 256)
            expected.append(self.model.run_job(desc, tx.beats, desc_index=slot))

        await regs.write_ok(RING_BASE_LO, RING & 0xFFFFFFFF)
        await regs.write_ok(RING_BASE_HI, RING >> 32)
        await regs.write_ok(RING_SIZE, ring_size)
        await regs.write_ok(CTRL, 1)
        await regs.write_ok(RING_TAIL, len(transmissions) % ring_size)
        for tx in transmissions:
            await self.stream.send([b.tdata() for b in tx.beats], [b.tuser() for b in tx.beats])

        for _ in range(100_000):
            if await regs.read_ok(COMPLETED_COUNT) >= len(transmissions):
                break
            for _ in range(200):
                await RisingEdge(self.dut.clk)
        done = await regs.read_ok(COMPLETED_COUNT)
        assert done == len(transmissions), f"{done} of {len(transmissions)} jobs completed"
        return expected

    def check(self, transmissions, expected):
        for index, result in enumerate(expected):
            self.dut._log.info("job %d: %s, iterations %s", index,
                               record.flag_names(result.status), result.iterations)
        errors = []
        for index, (tx, result) in enumerate(zip(transmissions, expected)):
            desc = tx.desc
            params = result.params
            name = (f"job {index} (TBS {desc.tbs}, BG{2 if desc.bg2 else 1}, Zc {desc.zc}, "
                    f"Qm {desc.qm}, {desc.layers} layers, RV {desc.rv})")
            size = desc.tbs // 8
            payload = self.memory.read(desc.out_addr, size)
            if payload != result.payload:
                first = next(i for i in range(size) if payload[i] != result.payload[i])
                errors.append(f"{name}: payload differs from byte {first}")
            if self.memory.read(desc.out_addr + size, 64) != bytes([FILL]) * 64:
                errors.append(f"{name}: bytes written past the payload")
            want = result.record_bytes
            got = self.memory.read(desc.record_addr, len(want))
            if got != want:
                errors.append(f"{name}: record {record.describe_difference(want, got)}")
            for address, image in result.softbuf_writes:
                seen = self.memory.read(address, len(image))
                if seen != image:
                    diff = int(np.count_nonzero(np.frombuffer(seen, np.int8) != np.frombuffer(image, np.int8)))
                    errors.append(f"{name}: soft buffer at {address:#x} differs in {diff} bytes")
        return errors


def noiseless_set(p, draw):
    """Both graphs, every modulation, one and two layers, every RV, the smallest sizes."""
    cases = [
        # tbs, bg2, zc, mod, layers, rv, rate
        (8, 1, 3, 1, 1, 0, 0.3),
        (8, 1, 3, 2, 2, 2, 0.1),
        (24, 1, 5, 3, 1, 1, 0.2),
        (256, 1, None, 4, 2, 3, 0.2),
        (400, 1, 64, 1, 2, 0, 0.5),
        (24, 0, 2, 2, 1, 0, 0.3),
        (800, 0, None, 1, 1, 1, 0.3),
        (1200, 0, 64, 2, 2, 0, 0.8),
        (1000, 0, 48, 3, 2, 2, 0.3),
        (1368, 0, None, 4, 1, 3, 0.3),
    ]
    out = []
    for n, (tbs, bg2, zc, mod, layers, rv, rate) in enumerate(cases):
        tb = vectors.encode_tb(tbs, bg2, zc, seed=int(draw.integers(1 << 30)))
        if tb.zc > p:
            continue
        n_re = vectors.n_re_for_rate(tb, rate, mod, layers)
        out.append((tb, vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x4000 + n, n_id=n * 37,
                                         iter_max=8 if n % 2 else 1, et_en=n % 2, new_ctx=1)))
    return out


@cocotb.test()
async def noiseless_transport_blocks(dut):
    """Noiseless TBs decode bit-exact with TB CRC passing, in one iteration where early termination is off."""
    bench = Bench(dut, 1)
    await bench.start(watchdog=3_000_000)
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    cases = noiseless_set(bench.p, draw)
    transmissions = [tx for _, tx in cases]
    expected = await bench.run(transmissions)
    errors = bench.check(transmissions, expected)
    for (tb, tx), result in zip(cases, expected):
        if not result.tb_crc_ok or result.payload != tb.payload:
            errors.append(f"model: TBS {tb.tbs} Zc {tb.zc} does not decode noiseless")
        if not tx.desc.et_en and result.iterations != [1] * tb.c:
            errors.append(f"model: iterations {result.iterations}")
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def noisy_transport_blocks(dut):
    """AWGN TBs near threshold, with early termination: bit-exact records and payloads."""
    bench = Bench(dut, 2)
    await bench.start(watchdog=4_000_000)
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    transmissions = []
    for n, (tbs, bg2, mod, layers, snr) in enumerate([
            (400, 1, 2, 1, 6.0), (400, 1, 2, 1, 4.0), (1000, 0, 1, 2, 1.5),
            (600, 1, 3, 2, 11.0), (1200, 0, 2, 1, 7.0), (200, 1, 1, 1, -1.0)]):
        tb = vectors.encode_tb(tbs, bg2, None, seed=int(draw.integers(1 << 30)))
        if tb.zc > bench.p:
            tb = vectors.encode_tb(tbs, bg2, bench.p if bg2 == 0 else 64, seed=n)
        n_re = vectors.n_re_for_rate(tb, 0.5, mod, layers)
        transmissions.append(vectors.transmit(tb, n_re, mod, layers, 0, snr_db=snr, seed=n + 10,
                                              iter_max=12, et_en=1, new_ctx=1))
    expected = await bench.run(transmissions)
    errors = bench.check(transmissions, expected)
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])
