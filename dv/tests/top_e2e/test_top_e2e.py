# =============================================================================
# test_top_e2e.py : transport blocks from the encoder chain through the top
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from alm_model import record, top, vectors
from alm_model.params import DESC_BYTES
from alm_model.ratematch import cb_address
from tb.axi import AxiMemory, RegisterMaster, StreamSource
from tb.clock_reset import reset, start_clock
from tb.driver import IGNORED_SALT, bus_beats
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
        self.ignored_draw = rng(IGNORED_SALT + salt)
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

    async def run(self, transmissions, ring_size=16, contexts=None):
        """Post every job, stream its packet, and compare memory with the model.

        contexts gives each job's HARQ context; by default every job has its own.
        """
        regs, memory = self.regs, self.memory
        expected = []
        for index, tx in enumerate(transmissions):
            desc = tx.desc
            desc.ctx = index % 64 if contexts is None else contexts[index]
            desc.softbuf_addr = SOFTBUF + desc.ctx * 0x10_0000
            desc.out_addr = OUTPUT + index * 0x1_0000 + 32 * (index % 5)
            desc.record_addr = RECORDS + index * 0x1000
            desc.user_tag = 0x5EED0000 + index
            slot = index % ring_size
            memory.write(RING + DESC_BYTES * slot, desc.pack())
            memory.write(desc.out_addr - 64, bytes([FILL]) * (desc.tbs // 8 + 128))
            memory.write(desc.record_addr, bytes([FILL]) * 256)
            expected.append(self.model.run_job(desc, tx.beats, desc_index=slot))

        await regs.write_ok(RING_BASE_LO, RING & 0xFFFFFFFF)
        await regs.write_ok(RING_BASE_HI, RING >> 32)
        await regs.write_ok(RING_SIZE, ring_size)
        await regs.write_ok(CTRL, 1)
        await regs.write_ok(RING_TAIL, len(transmissions) % ring_size)
        for tx in transmissions:
            await self.stream.send(*bus_beats(tx.beats, tx.desc.layers, self.ignored_draw))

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
        # soft buffers end as the model's memory, later jobs on a context overwriting earlier ones
        ranges = sorted({(address, len(image)) for result in expected
                         for address, image in result.softbuf_writes})
        for address, length in ranges:
            seen = self.memory.read(address, length)
            want = self.model.memory.read(address, length)
            if seen != want:
                diff = int(np.count_nonzero(np.frombuffer(seen, np.int8) != np.frombuffer(want, np.int8)))
                errors.append(f"soft buffer at {address:#x} differs in {diff} of {length} bytes")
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


@cocotb.test()
async def retransmissions_and_corner_cases(dut):
    """HARQ combining over RVs and a modulation change, NDI toggle on a stale context,
    limited-buffer k0 wrap, and one layer at zero SINR."""
    bench = Bench(dut, 3)
    await bench.start(watchdog=4_000_000)
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    seed = lambda: int(draw.integers(1 << 30))
    jobs, contexts = [], []

    def post(tx, ctx):
        jobs.append(tx)
        contexts.append(ctx)

    # TB A on context 5: RV0 at high rate, then RV2 and RV3 (64-QAM), same NDI
    tb_a = vectors.encode_tb(1000, 0, 64, seed=seed())
    n_re = vectors.n_re_for_rate(tb_a, 0.85, 2, 1)
    for rv, mod, new_ctx in ((0, 2, 1), (2, 2, 0), (3, 3, 0)):
        post(vectors.transmit(tb_a, n_re if mod == 2 else n_re * 2 // 3, mod, 1, rv, snr_db=8.5,
                              seed=seed(), ndi=0, new_ctx=new_ctx, iter_max=8, et_en=1), 5)

    # TB B on context 5 with NDI toggled: new data over a stale buffer, then RV1
    tb_b = vectors.encode_tb(600, 0, 48, seed=seed())
    n_re = vectors.n_re_for_rate(tb_b, 0.7, 2, 2)
    post(vectors.transmit(tb_b, n_re, 2, 2, 0, snr_db=9.0, seed=seed(), ndi=1, iter_max=6), 5)
    post(vectors.transmit(tb_b, n_re, 2, 2, 1, snr_db=9.0, seed=seed(), ndi=1, iter_max=6), 5)

    # TB C on context 9: limited buffer, so k0 of RV2 and RV3 wraps the short buffer
    tb_c = vectors.encode_tb(600, 1, 64, seed=seed())
    lbrm = 600
    n_re = vectors.n_re_for_rate(tb_c, 0.5, 1, 1)
    for rv, new_ctx in ((0, 1), (2, 0), (3, 0)):
        post(vectors.transmit(tb_c, n_re, 1, 1, rv, snr_db=1.0, seed=seed(), tbs_lbrm=lbrm,
                              new_ctx=new_ctx, iter_max=8, et_en=1), 9)

    # TB D on context 12: two layers with layer 1 at zero scale
    tb_d = vectors.encode_tb(368, 1, 40, seed=seed())
    n_re = vectors.n_re_for_rate(tb_d, 0.2, 2, 2)
    tx = vectors.transmit(tb_d, n_re, 2, 2, 0, seed=seed(), new_ctx=1, iter_max=4, et_en=1)
    for beat in tx.beats:
        beat.scale1 = 0
    post(tx, 12)

    expected = await bench.run(jobs, contexts=contexts)
    errors = bench.check(jobs, expected)
    ncb = expected[-2].params.ncb
    if not ncb < expected[-2].params.n:
        errors.append("limited-buffer case does not limit the buffer")
    retx = [r for r in expected if not (r.status & record.NEW_DATA)]
    if len(retx) < 5:
        errors.append(f"only {len(retx)} jobs were combined as retransmissions")
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def q0_at_end_of_fillers(dut):
    """A limited buffer that ends with the fillers puts k0 of RV2 at ncb_free, so q0 wraps to 0."""
    bench = Bench(dut, 4)
    await bench.start(watchdog=2_000_000)
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    tb = vectors.encode_tb(560, 0, 48, seed=int(draw.integers(1 << 30)))
    n_re = vectors.n_re_for_rate(tb, 0.5, 1, 1)
    jobs = [vectors.transmit(tb, n_re, 1, 1, rv, snr_db=4.0, seed=int(draw.integers(1 << 30)),
                             tbs_lbrm=640, new_ctx=int(rv == 0), iter_max=8, et_en=1)
            for rv in (0, 2)]
    expected = await bench.run(jobs, contexts=[7, 7])
    errors = bench.check(jobs, expected)
    params = expected[1].params
    if not (params.k0 == params.fill_start == params.ncb_free and params.q0 == 0):
        errors.append(f"model: k0 {params.k0}, fill_start {params.fill_start}, "
                      f"ncb_free {params.ncb_free}, q0 {params.q0}: not the wrap case")
    if expected[1].status & record.NEW_DATA:
        errors.append("the RV2 job was not combined as a retransmission")
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])
