# =============================================================================
# test_job_ctrl.py : registers, ring fetch, setup and HARQ classes
# =============================================================================

import logging
import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiReadBus, AxiSlaveRead

from alm_model import params as P
from alm_model import uci as U
from alm_model.harq import HarqTable
from alm_model.tp import valid_mrb
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# A hang shows as a long run of cycles without a handshake on any channel
PROGRESS_LIMIT = 5_000

# =============================================================================
# Register map
# =============================================================================

ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C, 0x010
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_TAIL, RING_HEAD = 0x014, 0x018, 0x01C, 0x020, 0x024
COMPLETED_COUNT, ABORT, LLR_CLIP, MS_OFFSET, CONFIG = 0x028, 0x02C, 0x030, 0x034, 0x038

ENABLE, RESUME, SKIP = 1, 2, 4
BUSY, HALTED, DESC_ERR, RECORD_ERR = 1, 2, 4, 8
IRQ_DONE, IRQ_DESC_ERR, IRQ_RECORD_ERR = 1, 2, 4

ID_VALUE = 0x414C4D02
P_BUILD = 384
DESC_BYTES = P.DESC_BYTES
SLOTS = 8
# Decoder cores of the build: the ALM_DEC_CORES define, 2 without it
DEC_CORES = next((int(define.split("=", 1)[1]) for define in os.environ.get("ALM_DEFINES", "").split()
                  if define.startswith("ALM_DEC_CORES=")), 2)
RING_BASE = 0x12_3456_7000
DESCRIPTOR_FIELDS = ("desc_index", "tbs", "n_re", "bg2", "layers_minus_1", "rv", "ndi", "et_en",
                     "new_ctx", "qm", "iter_max", "zc", "ctx", "tbs_lbrm", "rnti", "n_id",
                     "scr_offset", "softbuf_addr", "out_addr", "record_addr", "user_tag",
                     "sb_fmt", "sb_shift", "tp_en", "tp_mrb", "llr_clip", "ms_offset",
                     "param_err", "no_record")

# Parameter read ports of the wrapper and their structs in the package
READ_PORTS = (("layer_demap", "layer_demap_slot_t"), ("soft_demap", "soft_demap_slot_t"),
              ("tp", "tp_slot_t"),
              ("descrambler", "descrambler_slot_t"), ("cb_split", "cb_split_slot_t"),
              ("rr", "rr_slot_t"), ("prefetch", "prefetch_slot_t"),
              ("writeback", "writeback_slot_t"), ("ldpc", "ldpc_slot_t"), ("crc", "crc_slot_t"),
              ("unpack", "unpack_slot_t"), ("pack", "pack_slot_t"), ("front", "out_front_slot_t"),
              ("burst", "out_burst_slot_t"), ("record", "out_record_slot_t"))
READ_PORT_SLOTS = tuple(f"{port}_slot" for port, _ in READ_PORTS) + ("uci_map_slot",
                                                                    "uci_out_slot")

# M_RB of the transform-precoding sizes in ascending order; tp_size is the index
TP_SIZES = tuple(mrb for mrb in range(1, 512) if valid_mrb(mrb))
assert len(TP_SIZES) == 53


# =============================================================================
# Descriptor memory with error injection
# =============================================================================

class DescriptorMemory:
    """Byte store behind the AXI read slave; reads of marked lines fail."""

    def __init__(self, clock, draw):
        self.clock = clock
        self.draw = draw
        self.bytes = {}
        self.errors = {}
        self.reads = []

    def write(self, address, data):
        for offset, value in enumerate(data):
            self.bytes[address + offset] = value

    def fail(self, address, times=None):
        self.errors[address & ~(DESC_BYTES - 1)] = times

    async def read(self, address, length):
        await ClockCycles(self.clock, self.draw.randint(0, 6))
        self.reads.append((address, length))
        line = address & ~(DESC_BYTES - 1)
        if line in self.errors:
            times = self.errors[line]
            if times is not None:
                if times <= 1:
                    del self.errors[line]
                else:
                    self.errors[line] = times - 1
            raise IOError("injected read error")
        return bytes(self.bytes.get(address + n, 0) for n in range(length))


def pause_generator(draw, rate):
    while True:
        yield draw.random() < rate


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut, salt=0):
        self.dut = dut
        self.draw = rng(salt)
        self.ring_size = 16
        self.tail = 0
        self.jobs = []
        self.harq = HarqTable()
        self.llr_clip = 127
        self.ms_offset = 1
        self.completed = 0

    async def start(self, watchdog_cycles=400_000):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        for bus in ("s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.WARNING)
        for name in ("slot_index", "fe_flag_valid", "fe_flag_job", "fe_flag_flags",
                     "harq_flag_valid", "harq_flag_job", "harq_flag_flags", "tp_flag_valid",
                     "tp_flag_job", "tp_flag_flags", "retire_valid",
                     "retire_job", "retire_record_err", "harq_fill_req", "harq_fill_job",
                     "harq_wb_valid", "harq_wb_job", "harq_wb_failed", "m_axi_rid",
                     "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid", "m_axi_arready",
                     "s_axil_awprot", "s_axil_arprot", "done_valid", "done_job") + READ_PORT_SLOTS:
            getattr(dut, name).value = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.memory = DescriptorMemory(dut.clk, self.draw)
        self.axi = AxiSlaveRead(AxiReadBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                                reset_active_level=False, target=self.memory)
        # The models start their data lines at X, and m_axi_rready follows m_axi_rid
        # even while m_axi_rvalid is low, so the lines are driven to zero here.
        for name in ("m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "s_axil_awaddr",
                     "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr"):
            getattr(dut, name).value = 0
        self.axi.ar_channel.set_pause_generator(pause_generator(self.draw, 0.3))
        self.axi.r_channel.set_pause_generator(pause_generator(self.draw, 0.3))
        await reset(dut.clk, dut.rst_n)
        Watchdog(dut.clk, watchdog_cycles).start()
        progress_check(dut)

    async def write(self, address, value):
        await self.axil.write_dword(address, value)

    async def read(self, address):
        return await self.axil.read_dword(address)

    async def open_ring(self, size=16):
        self.ring_size = size
        await self.write(RING_BASE_LO, RING_BASE & 0xFFFFFF80)
        await self.write(RING_BASE_HI, RING_BASE >> 32)
        await self.write(RING_SIZE, size)
        await self.write(CTRL, ENABLE)

    def place(self, desc):
        """Write a descriptor at the tail and predict its slot contents."""
        index = self.tail
        self.memory.write(RING_BASE + DESC_BYTES * index, desc.pack())
        self.tail = (self.tail + 1) % self.ring_size
        params = P.derive(desc, desc_index=index, llr_clip=self.llr_clip,
                          ms_offset=self.ms_offset, p=P_BUILD)
        self.jobs.append(params)
        return params

    async def post(self, descs):
        placed = [self.place(d) for d in descs]
        await self.write(RING_TAIL, self.tail)
        return placed

    async def sample(self):
        await FallingEdge(self.dut.clk)
        await ReadOnly()

    async def wait_slots(self, count, limit=40_000):
        for _ in range(limit):
            await self.sample()
            if bin(int(self.dut.slots_ready.value)).count("1") == count:
                return
        raise AssertionError(f"{count} ready slots expected, have {int(self.dut.slots_ready.value):08b}")

    async def slot(self, index):
        await FallingEdge(self.dut.clk)
        self.dut.slot_index.value = index
        await ReadOnly()
        word = int(self.dut.slot_param.value)
        status = int(self.dut.slot_status.value)
        return P.unpack_job_param(word, P_BUILD), status

    async def ready_slots(self):
        """{desc_index: (slot, tag, fields, status)} of every ready slot."""
        await self.sample()
        ready = int(self.dut.slots_ready.value)
        lap = int(self.dut.slots_lap.value)
        out = {}
        for s in range(SLOTS):
            if ready >> s & 1:
                fields, status = await self.slot(s)
                out[fields["desc_index"]] = (s, s | ((lap >> s) & 1) << 3, fields, status)
        return out

    async def pulse(self, signals):
        await FallingEdge(self.dut.clk)
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        for name in signals:
            getattr(self.dut, name).value = 0

    async def retire(self, tag, record_err=0):
        """End the job's packet, then retire it, so its slot frees at retirement."""
        await self.pulse({"done_valid": 1, "done_job": tag})
        await self.pulse({"retire_valid": 1, "retire_job": tag, "retire_record_err": record_err})
        self.completed += 1

    async def finish(self, tag, fields, record_err=0):
        """Report the write-back of a job with CBs, then retire it."""
        if not fields["param_err"] and not fields["no_record"]:
            await self.write_back(tag, False)
        await self.retire(tag, record_err)

    async def fill(self, tag, limit=2000):
        """Ask for a first fill and return (as_new, lost), or None when unanswered."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.harq_fill_req.value = 1
        dut.harq_fill_job.value = tag
        answer = None
        for _ in range(limit):
            await ReadOnly()
            if int(dut.harq_fill_ack.value):
                answer = (int(dut.harq_fill_as_new.value), int(dut.harq_fill_lost.value))
                break
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.harq_fill_req.value = 0
        return answer

    async def write_back(self, tag, failed):
        await self.pulse({"harq_wb_valid": 1, "harq_wb_job": tag, "harq_wb_failed": int(failed)})


def expected_fields(params):
    values = P.job_param_fields(params)
    if params.param_err:
        return {name: values[name] for name in DESCRIPTOR_FIELDS}
    values["tp_size"] = TP_SIZES.index(params.desc.tp_mrb) if params.desc.tp_en else 0
    return values


def compare_slot(params, fields):
    expected = expected_fields(params)
    layout, _ = P.struct_layout("job_param_t", P_BUILD)
    widths = {name: width for name, _, width in layout}
    wrong = []
    for name, value in expected.items():
        mask = (1 << widths[name]) - 1
        if fields[name] != (int(value) & mask):
            wrong.append(f"{name}: expected {int(value) & mask}, seen {fields[name]}")
    return wrong


# =============================================================================
# Random descriptors
# =============================================================================

# The three stored widths twice as often as the rejected SB_FMT
ALL_FORMATS = (P.SB_FMT_8, P.SB_FMT_6, P.SB_FMT_4) * 2 + (P.SB_FMT_BAD,)


def random_descriptor(draw, bg2, zc, rv=None, limited=None, layers=None, mod=None,
                      sb_formats=(P.SB_FMT_8, P.SB_FMT_6, P.SB_FMT_4)):
    """A descriptor for (bg2, zc), or None when the pair allows no TB.

    Without a layer count the descriptor has one or two layers. SB_FMT is drawn
    from sb_formats and SB_SHIFT from 0 to 3. The descriptor is valid apart
    from SB_FMT, which rejects it when 3 is drawn.
    """
    k = (10 if bg2 else 22) * zc
    for _ in range(300):
        tbs = 8 * draw.randint(1, max(1, k * draw.choice((1, 1, 2, 4)) // 8))
        desc = P.Descriptor(
            tbs=tbs, bg2=bg2, zc=zc, mod=draw.randint(1, 4) if mod is None else mod,
            layers_minus_1=draw.getrandbits(1) if layers is None else layers - 1,
            rv=draw.randint(0, 3) if rv is None else rv, ndi=draw.getrandbits(1),
            et_en=draw.getrandbits(1), new_ctx=int(draw.random() < 0.1),
            iter_max=draw.randint(1, 31), ctx=draw.randint(0, 63), rnti=draw.getrandbits(16),
            n_id=draw.getrandbits(10), softbuf_addr=draw.getrandbits(31) << 9,
            out_addr=draw.getrandbits(35) << 5, record_addr=draw.getrandbits(40),
            user_tag=draw.getrandbits(32), sb_shift=draw.randint(0, 3), n_re=1)
        job = P.derive(desc, p=P_BUILD)
        if job.f < 0 or job.c > P.CB_MAX or "B_DIV_C" in job.errors or job.fill_start < 0:
            continue
        use_lbrm = draw.random() < 0.5 if limited is None else limited
        if use_lbrm:
            low = -(-(2 * job.c * (job.k - 2 * zc)) // 3)
            desc.tbs_lbrm = draw.randint(low, max(low, desc.tbs * 3))
        for _ in range(20):
            desc.n_re = draw.randint(job.c, min(65535, job.c * draw.choice((8, 100, 3000))))
            job = P.derive(desc, p=P_BUILD)
            if not job.param_err:
                desc.sb_fmt = draw.choice(sb_formats)
                return desc
    return None


def error_descriptors(draw):
    """One descriptor per rejection rule of the parameter checks."""
    base = dict(tbs=1000, n_re=600, bg2=1, mod=2, iter_max=8, zc=104, ctx=1, rnti=5,
                softbuf_addr=0x2000, out_addr=0x4000, record_addr=0x8000)
    changes = [dict(mod=0), dict(mod=5), dict(mod=7), dict(iter_max=0), dict(tbs=0),
               dict(tbs=1004), dict(zc=17), dict(zc=400), dict(zc=20), dict(n_re=0),
               dict(tbs=24000, zc=384, n_re=6), dict(tbs_lbrm=100), dict(n_re=40000, mod=4),
               dict(softbuf_addr=0x2100), dict(out_addr=0x4010),
               dict(sb_fmt=P.SB_FMT_BAD), dict(sb_fmt=P.SB_FMT_BAD, sb_shift=2),
               dict(tbs=1_000_000, zc=384, n_re=60000)]
    bad_c = next(t for t in range(8456, 200000, 8)
                 if (t + 24 + 24 * -(-(t + 24) // 8424)) % -(-(t + 24) // 8424))
    changes.append(dict(tbs=bad_c, bg2=0, zc=384, n_re=60000))
    out = []
    for change in changes:
        values = dict(base)
        values.update(change)
        desc = P.Descriptor(**values)
        assert P.derive(desc, p=P_BUILD).param_err, change
        out.append(desc)
    return out


async def run_batches(bench, descs, batch_limit=SLOTS, check_status=True):
    """Post descriptors in batches, compare every slot, retire in order."""
    failures = []
    position = 0
    while position < len(descs):
        count = min(batch_limit, len(descs) - position, bench.draw.randint(1, batch_limit))
        placed = await bench.post(descs[position:position + count])
        position += count
        for params in placed:
            bench.harq.setup(params, params.desc_index)
        await bench.wait_slots(count)
        slots = await bench.ready_slots()
        for params in placed:
            assert params.desc_index in slots, f"descriptor {params.desc_index} not in a slot"
            _, tag, fields, status = slots[params.desc_index]
            wrong = compare_slot(params, fields)
            if wrong:
                failures.append((params, wrong))
            if check_status:
                assert bool(status >> 1 & 1) == bool(params.param_err), \
                    f"PARAM_ERR status of {params.desc} is {status:#x}"
        for params in placed:
            _, tag, fields, _ = slots[params.desc_index]
            await bench.finish(tag, fields)
        await bench.wait_slots(0)
    return failures


def check_descriptor_reads(bench, count):
    """Every descriptor is read as one burst of four beats at its own ring entry, in order.

    The memory model sees one read per beat.
    """
    beats = DESC_BYTES // 32
    reads = bench.memory.reads
    assert len(reads) == beats * count, f"{len(reads)} beats read for {count} descriptors"
    for number, (address, length) in enumerate(reads):
        entry = RING_BASE + DESC_BYTES * (number // beats % bench.ring_size)
        expected = entry + 32 * (number % beats)
        assert (address, length) == (expected, 32), \
            f"beat {number} read at {address:#x}, {length} bytes, expected {expected:#x}"


async def run_classes(bench, plan, batches):
    """Post (descriptor, write-back fails) pairs in batches; fill, write back and retire each job.

    Returns the slot differences and the fill answers (index, expected, seen)
    that differ from the model. A rejected job is retired without a fill.
    """
    failures = []
    fills = []
    position = 0
    for size in batches:
        batch = plan[position:position + size]
        placed = await bench.post([d for d, _ in batch])
        for params in placed:
            bench.harq.setup(params, params.desc_index)
        await bench.wait_slots(len(placed))
        slots = await bench.ready_slots()
        for params in placed:
            wrong = compare_slot(params, slots[params.desc_index][2])
            if wrong:
                failures.append((params, wrong))
        for params, (_, failed) in zip(placed, batch):
            tag = slots[params.desc_index][1]
            if params.param_err:
                await bench.retire(tag)
                continue
            expected = tuple(int(v) for v in bench.harq.fill(params, params.desc_index))
            seen = await bench.fill(tag)
            fills.append((params.desc_index, expected, seen))
            await bench.write_back(tag, failed)
            bench.harq.writeback_done(params, params.desc_index, complete=not failed)
            await bench.retire(tag)
        await bench.wait_slots(0)
        position += len(batch)
    return failures, [f for f in fills if f[1] != f[2]]


def report(failures):
    lines = []
    for params, wrong in failures[:6]:
        lines.append(f"{params.desc}: " + "; ".join(wrong[:6]))
    return "\n".join(lines)


# =============================================================================
# Tests
# =============================================================================

def progress_check(dut):
    channels = handshakes(dut, "s_axil_aw", "s_axil_w", "s_axil_b", "s_axil_ar", "s_axil_r",
                          "m_axi_ar", "m_axi_r")
    channels += [(dut.harq_fill_req, dut.harq_fill_ack), dut.retire_valid, dut.harq_wb_valid,
                 dut.fe_flag_valid, dut.harq_flag_valid, dut.tp_flag_valid]
    return ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """A read and a write offered in the first cycle after reset are taken at the second edge.

    The register port's ready outputs come from registers, so they rise one
    cycle after reset ends.
    """
    start_clock(dut.clk, reset_n=dut.rst_n)
    for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready",
                 "s_axil_rready", "slot_index", "retire_valid", "harq_fill_req",
                 "harq_wb_valid", "fe_flag_valid", "harq_flag_valid", "tp_flag_valid",
                 "m_axi_arready",
                 "m_axi_rvalid", "done_valid") + READ_PORT_SLOTS:
        getattr(dut, name).value = 0
    dut.s_axil_awprot.value = 0
    dut.s_axil_arprot.value = 0
    Watchdog(dut.clk, 2000).start()

    # read of ID
    await reset(dut.clk, dut.rst_n)
    progress_check(dut)
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 0, "AR ready in the first cycle"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_arready.value) == 1, "AR not accepted in the second cycle"
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    for _ in range(20):
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.s_axil_rvalid.value) == 1
    assert int(dut.s_axil_rdata.value) == ID_VALUE and int(dut.s_axil_rresp.value) == 0
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0

    # write of IRQ_ENABLE, then read back
    await reset(dut.clk, dut.rst_n)
    dut.s_axil_awaddr.value = IRQ_ENABLE
    dut.s_axil_wdata.value = 5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_awready.value) == 0 and int(dut.s_axil_wready.value) == 0, \
        "write ready in the first cycle"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_awready.value) == 1 and int(dut.s_axil_wready.value) == 1, \
        "write not accepted in the second cycle"
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    for _ in range(20):
        await ReadOnly()
        if int(dut.s_axil_bvalid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.s_axil_bvalid.value) == 1 and int(dut.s_axil_bresp.value) == 0
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    dut.s_axil_araddr.value = IRQ_ENABLE
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    for _ in range(20):
        await ReadOnly()
        accepted = int(dut.s_axil_arready.value)
        await FallingEdge(dut.clk)
        if accepted:
            break
    dut.s_axil_arvalid.value = 0
    for _ in range(20):
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.s_axil_rdata.value) == 5


@cocotb.test()
async def register_map(dut):
    """Reset values, strobes, read-only and unmapped addresses."""
    bench = Bench(dut, 1)
    await bench.start()
    expected = {ID: ID_VALUE, CTRL: 0, STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, RING_BASE_LO: 0,
                RING_BASE_HI: 0, RING_SIZE: 0, RING_TAIL: 0, RING_HEAD: 0, COMPLETED_COUNT: 0,
                LLR_CLIP: 127, MS_OFFSET: 1,
                CONFIG: P_BUILD | SLOTS << 12 | 64 << 16 | DEC_CORES << 24}
    for address, value in expected.items():
        assert await bench.read(address) == value, f"register {address:#05x}"

    # partial strobes are ignored
    await bench.axil.write(IRQ_ENABLE, b"\x07")
    assert await bench.read(IRQ_ENABLE) == 0
    await bench.write(IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read(IRQ_ENABLE) == 7
    await bench.write(LLR_CLIP, 0xFFFFFF80 | 45)
    assert await bench.read(LLR_CLIP) == 45
    await bench.write(MS_OFFSET, 0x1F)
    assert await bench.read(MS_OFFSET) == 0xF

    # read-only and unmapped
    await bench.write(ID, 0)
    await bench.write(CONFIG, 0)
    await bench.write(COMPLETED_COUNT, 99)
    assert await bench.read(ID) == ID_VALUE
    assert await bench.read(COMPLETED_COUNT) == 0
    for address in (0x03C, 0x100, 0xFFC):
        await bench.write(address, 0xDEADBEEF)
        assert await bench.read(address) == 0

    # the ring base is 128-byte aligned
    await bench.write(RING_BASE_LO, 0xFFFFFFFF)
    assert await bench.read(RING_BASE_LO) == 0xFFFFFF80
    await bench.write(RING_BASE_LO, 0)

    # ring registers only while disabled
    await bench.write(RING_HEAD, 3)
    assert await bench.read(RING_HEAD) == 3
    await bench.write(RING_HEAD, 0)
    await bench.write(CTRL, ENABLE)
    await bench.write(RING_HEAD, 5)
    assert await bench.read(RING_HEAD) == 0
    assert await bench.read(CTRL) & ENABLE
    # RESUME and SKIP while not halted change nothing
    await bench.write(CTRL, ENABLE | RESUME | SKIP)
    await ClockCycles(dut.clk, 20)
    assert await bench.read(RING_HEAD) == 0
    assert await bench.read(STATUS) == 0


@cocotb.test()
async def slot_contents_every_lifting_size(dut):
    """Slot contents against the model for both graphs, every lifting size and every SB_FMT."""
    bench = Bench(dut, 2)
    await bench.start(watchdog_cycles=2_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    descs = []
    for bg2 in (0, 1):
        for zc in P.LIFTING_SIZES:
            desc = random_descriptor(draw, bg2, zc, sb_formats=ALL_FORMATS)
            if desc is None:
                continue
            descs.append(desc)
    for rv in range(4):
        for limited in (False, True):
            for _ in range(3):
                desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                         rv=rv, limited=limited)
                if desc is not None:
                    descs.append(desc)
    draw.shuffle(descs)
    dut._log.info("%d descriptors", len(descs))
    assert len(descs) > 110
    formats = [d.sb_fmt for d in descs]
    assert all(formats.count(f) >= 5 for f in set(ALL_FORMATS)), formats
    failures = await run_batches(bench, descs)
    assert not failures, f"{len(failures)} of {len(descs)} slots differ:\n{report(failures)}"
    assert await bench.read(COMPLETED_COUNT) == len(descs)
    check_descriptor_reads(bench, len(descs))


@cocotb.test()
async def registers_sampled_at_setup(dut):
    """LLR_CLIP and MS_OFFSET are copied into each job at setup."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.open_ring(16)
    descs = []
    for clip, offset in ((127, 1), (0, 0), (63, 15), (1, 7)):
        bench.llr_clip, bench.ms_offset = clip, offset
        await bench.write(LLR_CLIP, clip)
        await bench.write(MS_OFFSET, offset)
        desc = random_descriptor(bench.draw, 1, 52)
        failures = await run_batches(bench, [desc], batch_limit=1)
        assert not failures, report(failures)


@cocotb.test()
async def cb_stride_every_group_count_and_format(dut):
    """CB_STRIDE for every lane-group count, both graphs and the three stored widths."""
    bench = Bench(dut, 22)
    await bench.start(watchdog_cycles=2_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    # at one group the stride is 2,560, 2,048 and 1,536 bytes on graph 1
    assert [P.cb_stride(66, 1, f) for f in range(3)] == [2560, 2048, 1536]
    descs = []
    for groups in range(1, P_BUILD // 32 + 1):
        sizes = [z for z in P.LIFTING_SIZES if -(-z // 32) == groups]
        for bg2 in (0, 1):
            for sb_fmt in (P.SB_FMT_8, P.SB_FMT_6, P.SB_FMT_4):
                desc = None
                while desc is None:
                    desc = random_descriptor(draw, bg2, draw.choice(sizes), sb_formats=(sb_fmt,))
                descs.append(desc)
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    assert len({(j.desc.bg2, j.groups, j.desc.sb_fmt) for j in jobs}) == len(descs) == 72
    failures = await run_batches(bench, descs)
    assert not failures, f"{len(failures)} of {len(descs)} slots differ:\n{report(failures)}"


@cocotb.test()
async def parameter_errors(dut):
    """Every rejection rule gives PARAM_ERR and leaves the HARQ context alone."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.open_ring(16)
    descs = error_descriptors(bench.draw)
    # a valid job on context 1 before and after: the rejected ones in between do not touch it
    good = P.Descriptor(tbs=1000, n_re=600, bg2=1, mod=2, iter_max=8, zc=104, ctx=1, rnti=5,
                        softbuf_addr=0x2000, out_addr=0x4000, record_addr=0x8000)
    descs = [good] + descs + [good]
    failures = await run_batches(bench, descs)
    assert not failures, report(failures)
    assert bench.jobs[-1].harq_retx == 1


@cocotb.test()
async def harq_classes(dut):
    """Setup and fill classes: NEW_CTX, two RNTIs, failed write-backs, the fill wait."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.open_ring(16)

    def job(**change):
        values = dict(tbs=1000, n_re=300, bg2=1, mod=1, iter_max=8, zc=104, ctx=5, rnti=0x100,
                      ndi=0, softbuf_addr=0x10000, out_addr=0x20000, record_addr=0x30000)
        values.update(change)
        return P.Descriptor(**values)

    plan = [
        # descriptor, write-back fails
        (job(), False),                        # new data
        (job(rv=2), False),                    # retransmission
        (job(rv=3, rnti=0x200), False),        # other RNTI, same NDI: lost
        (job(rv=1, rnti=0x200), False),        # retransmission of the second RNTI
        (job(rnti=0x200, new_ctx=1), False),   # forced new data
        (job(ctx=7), True),                    # new data, write-back fails
        (job(ctx=7, rv=2), False),             # set up as retransmission, filled as new
        (job(ctx=7, rv=3), False),             # readable again
        (job(ctx=9, ndi=1), False),
        (job(ctx=9, ndi=0), False),            # NDI toggle
        (job(ctx=9, ndi=0, zc=112), False),    # geometry change: lost
        (job(ctx=9, ndi=0, mod=3, rv=1), False),  # modulation change keeps the class
        (job(ctx=13), True),                   # the owner's write-back fails
        (job(ctx=13, rv=1), False),            # set up after that: lost at fill
    ]
    failures, wrong_fills = await run_classes(bench, plan, [4, 4, 4, 1, 1])
    assert not failures, report(failures)
    assert not wrong_fills, f"fill answers (index, expected, seen): {wrong_fills}"


@cocotb.test()
async def harq_classes_on_format_and_shift(dut):
    """SB_FMT, and SB_SHIFT at 6 or 4 bits, are compared like the geometry.

    SB_SHIFT at 8 bits is not compared, and a rejected SB_FMT leaves the context alone.
    """
    bench = Bench(dut, 23)
    await bench.start()
    await bench.open_ring(16)

    def job(**change):
        values = dict(tbs=1000, n_re=300, bg2=1, mod=1, iter_max=8, zc=104, ctx=30, rnti=0x150,
                      ndi=0, softbuf_addr=0x10000, out_addr=0x20000, record_addr=0x30000)
        values.update(change)
        return P.Descriptor(**values)

    bits8, bits6, bits4 = P.SB_FMT_8, P.SB_FMT_6, P.SB_FMT_4
    plan = [
        # descriptor, write-back fails
        (job(), False),                                       # new data
        (job(rv=2, sb_shift=3), False),                       # shift at 8 bits: retransmission
        (job(rv=3, sb_fmt=bits6, sb_shift=2), False),         # format change: lost
        (job(rv=1, sb_fmt=bits6, sb_shift=2), False),         # retransmission at 6 bits
        (job(rv=2, sb_fmt=bits6, sb_shift=1), False),         # shift change: lost
        (job(rv=3, sb_fmt=bits4, sb_shift=1), False),         # 6 to 4 bits: lost
        (job(rv=1, sb_fmt=P.SB_FMT_BAD, sb_shift=1), False),  # rejected, context kept
        (job(rv=2, sb_fmt=bits4, sb_shift=1), False),         # retransmission at 4 bits
        (job(rv=3, sb_fmt=bits8, sb_shift=1), False),         # back to 8 bits: lost
        (job(rv=1, sb_fmt=bits8, sb_shift=0), False),         # shift at 8 bits: retransmission
        (job(ndi=1, sb_fmt=bits4, sb_shift=3), False),        # NDI toggle: new data
        (job(ndi=1, new_ctx=1, sb_fmt=bits6), False),         # NEW_CTX: new data
        (job(ctx=31, sb_fmt=bits6, sb_shift=3), True),        # new data, write-back fails
        (job(ctx=31, rv=2, sb_fmt=bits6), False),             # shift change: lost
    ]
    failures, wrong_fills = await run_classes(bench, plan, [5, 4, 3, 2])
    assert not failures, report(failures)
    assert not wrong_fills, f"fill answers (index, expected, seen): {wrong_fills}"
    classes = [(j.harq_retx, j.harq_lost) for j in bench.jobs if not j.param_err]
    assert classes == [(0, 0), (1, 0), (0, 1), (1, 0), (0, 1), (0, 1), (1, 0), (0, 1), (1, 0),
                       (0, 0), (0, 0), (0, 0), (0, 1)], classes
    assert [j.param_err for j in bench.jobs].count(1) == 1


@cocotb.test()
async def fill_waits_for_earlier_write_back(dut):
    """A retransmission's first fill is answered only after the earlier job's write-back."""
    bench = Bench(dut, 6)
    await bench.start()
    await bench.open_ring(16)
    first = P.Descriptor(tbs=1000, n_re=300, bg2=1, mod=1, iter_max=8, zc=104, ctx=11, rnti=7,
                         softbuf_addr=0x10000, out_addr=0x20000, record_addr=0x30000)
    second = P.Descriptor(**{**first.__dict__, "rv": 2})
    placed = await bench.post([first, second])
    for params in placed:
        bench.harq.setup(params, params.desc_index)
    await bench.wait_slots(2)
    slots = await bench.ready_slots()
    tag_a = slots[placed[0].desc_index][1]
    tag_b = slots[placed[1].desc_index][1]
    assert await bench.fill(tag_a) == (1, 0)
    # the second fill must stay unanswered while the first job's write-back is open
    pending = cocotb.start_soon(bench.fill(tag_b, limit=5000))
    await ClockCycles(dut.clk, 300)
    assert not pending.done(), "fill answered before the write-back"
    await bench.write_back(tag_a, False)
    assert await pending == (0, 0)
    await bench.write_back(tag_b, False)
    await bench.retire(tag_a)
    await bench.retire(tag_b)
    await bench.wait_slots(0)


@cocotb.test()
async def retirement_flags_and_interrupt(dut):
    """Flag reports, retirement in order, COMPLETED_COUNT, record errors and irq."""
    bench = Bench(dut, 7)
    await bench.start()
    await bench.open_ring(8)
    await bench.write(IRQ_ENABLE, IRQ_DONE | IRQ_RECORD_ERR)
    descs = [random_descriptor(bench.draw, 1, 26) for _ in range(8)]
    placed = await bench.post(descs[:7])
    await bench.wait_slots(7)
    assert (await bench.read(STATUS)) >> 8 & 0xF == 7
    assert await bench.read(STATUS) & BUSY
    slots = await bench.ready_slots()
    tags = [slots[p.desc_index][1] for p in placed]

    # flags OR into the status of the named job only
    await bench.pulse({"fe_flag_valid": 1, "fe_flag_job": tags[2], "fe_flag_flags": 1 << 2})
    await bench.pulse({"harq_flag_valid": 1, "harq_flag_job": tags[2], "harq_flag_flags": 1 << 4})
    await bench.pulse({"harq_flag_valid": 1, "harq_flag_job": tags[3], "harq_flag_flags": 1 << 6})
    await bench.pulse({"tp_flag_valid": 1, "tp_flag_job": tags[5], "tp_flag_flags": 1 << 11})
    await bench.pulse({"tp_flag_valid": 1, "tp_flag_job": tags[2], "tp_flag_flags": 1 << 11,
                       "fe_flag_valid": 1, "fe_flag_job": tags[3], "fe_flag_flags": 1 << 3})
    await bench.sample()
    statuses = int(dut.slots_status.value)
    slot2, slot3 = slots[placed[2].desc_index][0], slots[placed[3].desc_index][0]
    slot5 = slots[placed[5].desc_index][0]
    assert statuses >> (16 * slot2) & 0xFFFF == 0x814
    assert statuses >> (16 * slot3) & 0xFFFF == 0x48
    assert statuses >> (16 * slot5) & 0xFFFF == 0x800
    for p in placed[:2] + placed[4:5] + placed[6:]:
        assert statuses >> (16 * slots[p.desc_index][0]) & 0xFFFF == 0

    # abort marks by index, then all
    await bench.write(ABORT, placed[4].desc_index)
    await bench.write(ABORT, 0x7)   # index 7 is not fetched yet
    await bench.sample()
    assert int(dut.slots_abort.value) == 1 << slots[placed[4].desc_index][0]

    assert not int(dut.irq.value)
    for tag in tags:
        await bench.write_back(tag, False)
    await bench.retire(tags[0])
    await bench.sample()
    assert int(dut.irq.value) == 1
    assert await bench.read(IRQ_STATUS) == IRQ_DONE
    await bench.write(IRQ_STATUS, IRQ_DONE)
    assert await bench.read(IRQ_STATUS) == 0
    await bench.sample()
    assert int(dut.irq.value) == 0
    await bench.retire(tags[1], record_err=1)
    assert await bench.read(STATUS) & RECORD_ERR
    assert await bench.read(IRQ_STATUS) == IRQ_DONE | IRQ_RECORD_ERR
    await bench.write(STATUS, RECORD_ERR)
    await bench.write(IRQ_STATUS, 0x7)
    assert not await bench.read(STATUS) & RECORD_ERR
    assert await bench.read(COMPLETED_COUNT) == 2

    # the last descriptor is fetched, then everything is aborted
    placed += await bench.post(descs[7:])
    await bench.wait_slots(6)
    await bench.write(ABORT, 1 << 31)
    await bench.sample()
    assert int(dut.slots_abort.value) == int(dut.slots_ready.value)
    slots = await bench.ready_slots()
    await bench.write_back(slots[placed[7].desc_index][1], False)
    for p in placed[2:]:
        await bench.retire(slots[p.desc_index][1])
    await bench.wait_slots(0)
    assert await bench.read(COMPLETED_COUNT) == 8
    assert await bench.read(STATUS) & 0xF0F == 0
    assert await bench.read(RING_HEAD) == 0


@cocotb.test()
async def retired_slot_held_until_its_packet_end(dut):
    """A rejected job that retires before its packet keeps its slot until the packet end.

    Eight rejected jobs fill the slots and retire with no packet end, then the
    ends come one by one. A ninth job waits for a slot, takes the first one
    freed, and frees it at retirement when its packet ended first.
    """
    bench = Bench(dut, 18)
    await bench.start()
    await bench.open_ring(16)
    errors = error_descriptors(bench.draw)[:SLOTS]
    good = random_descriptor(bench.draw, 1, 26)
    placed = await bench.post(errors + [good])
    await bench.wait_slots(SLOTS)
    slots = await bench.ready_slots()
    held = [slots[p.desc_index] for p in placed[:SLOTS]]
    for slot, tag, _, _ in held:
        await bench.pulse({"retire_valid": 1, "retire_job": tag})
    await ClockCycles(dut.clk, 200)
    await bench.sample()
    assert int(dut.slots_ready.value) == 0xFF, f"ready {int(dut.slots_ready.value):08b}"
    assert await bench.read(COMPLETED_COUNT) == SLOTS
    status = await bench.read(STATUS)
    assert status & BUSY and status >> 8 & 0xF == SLOTS, f"STATUS {status:#x}"
    assert await bench.read(RING_HEAD) == SLOTS, "ninth descriptor fetched into a held slot"

    # an abort of a retired job has no effect, also while its slot is held
    await bench.write(ABORT, placed[3].desc_index)
    await bench.write(ABORT, 1 << 31)
    await bench.sample()
    assert int(dut.slots_abort.value) == 0, f"abort {int(dut.slots_abort.value):08b}"

    # the first packet end frees slot 0, where the ninth job is set up
    await bench.pulse({"done_valid": 1, "done_job": held[0][1]})
    await bench.sample()
    assert int(dut.slots_ready.value) == 0xFF & ~(1 << held[0][0]), "slot 0 not freed"
    await bench.wait_slots(SLOTS)
    assert await bench.read(RING_HEAD) == SLOTS + 1
    fields, _ = await bench.slot(held[0][0])
    assert fields["desc_index"] == placed[SLOTS].desc_index
    assert int(dut.slots_lap.value) >> held[0][0] & 1 == 1 - (held[0][1] >> 3)
    for _, tag, _, _ in held[1:]:
        await bench.pulse({"done_valid": 1, "done_job": tag})
    await bench.wait_slots(1)

    # packet end ahead of retirement, the order of a job with CBs
    tag = held[0][0] | (int(dut.slots_lap.value) >> held[0][0] & 1) << 3
    await bench.pulse({"done_valid": 1, "done_job": tag})
    await bench.write_back(tag, False)
    await bench.sample()
    assert int(dut.slots_ready.value) == 1 << held[0][0]
    await bench.pulse({"retire_valid": 1, "retire_job": tag})
    await bench.wait_slots(0)
    assert await bench.read(COMPLETED_COUNT) == SLOTS + 1
    assert await bench.read(STATUS) & 0xF0F == 0


@cocotb.test()
async def descriptor_read_error_resume_and_skip(dut):
    """A failed descriptor read halts the ring; RESUME refetches, SKIP writes it off."""
    bench = Bench(dut, 8)
    await bench.start()
    await bench.write(IRQ_ENABLE, IRQ_DESC_ERR)
    await bench.open_ring(16)
    descs = [random_descriptor(bench.draw, 0, 64) for _ in range(6)]
    bench.memory.fail(RING_BASE + DESC_BYTES * 2, times=1)
    placed = await bench.post(descs[:4])
    for params in placed:
        bench.harq.setup(params, params.desc_index)
    await bench.wait_slots(2)
    for _ in range(200):
        if await bench.read(STATUS) & HALTED:
            break
    status = await bench.read(STATUS)
    assert status & HALTED and status & DESC_ERR, f"STATUS {status:#x}"
    assert await bench.read(IRQ_STATUS) & IRQ_DESC_ERR
    assert int(dut.irq.value) == 1
    assert await bench.read(RING_HEAD) == 2
    await ClockCycles(dut.clk, 500)
    assert bin(int(dut.slots_ready.value)).count("1") == 2, "fetch went on after the error"

    # RESUME refetches index 2 and the ring goes on
    await bench.write(STATUS, DESC_ERR)
    await bench.write(IRQ_STATUS, IRQ_DESC_ERR)
    await bench.write(CTRL, ENABLE | RESUME)
    await bench.wait_slots(4)
    assert not await bench.read(STATUS) & HALTED
    slots = await bench.ready_slots()
    for params in placed:
        wrong = compare_slot(params, slots[params.desc_index][2])
        assert not wrong, wrong

    # SKIP writes index 4 off and a job without parameters takes its place
    bench.memory.fail(RING_BASE + DESC_BYTES * 4)
    skipped_index = bench.tail
    placed += await bench.post(descs[4:])
    for _ in range(200):
        if await bench.read(STATUS) & HALTED:
            break
    assert await bench.read(RING_HEAD) == 4
    bench.memory.errors.clear()
    await bench.write(CTRL, ENABLE | SKIP)
    await bench.wait_slots(6)
    assert await bench.read(RING_HEAD) == 6
    slots = await bench.ready_slots()
    assert skipped_index not in slots or slots[skipped_index][2]["no_record"] == 1
    no_record = [s for s in slots.values() if s[2]["no_record"]]
    assert len(no_record) == 1, "no job without parameters entered"
    params = placed[5]
    bench.harq.setup(params, params.desc_index)
    assert not compare_slot(params, slots[params.desc_index][2])

    # retire the oldest first, in fetch order from descriptor 0's slot
    first_slot = slots[0][0]
    order = sorted(slots.values(), key=lambda entry: (entry[0] - first_slot) % SLOTS)
    for entry in order:
        await bench.finish(entry[1], entry[2])
    await bench.wait_slots(0)
    assert await bench.read(COMPLETED_COUNT) == 6


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with jobs in slots and a fetch in flight discards them and clears the contexts."""
    bench = Bench(dut, 9)
    await bench.start()
    await bench.write(LLR_CLIP, 50)
    await bench.open_ring(16)
    desc = random_descriptor(bench.draw, 0, 96)
    first = await bench.post([desc])
    bench.harq.setup(first[0], first[0].desc_index)
    await bench.wait_slots(1)
    await bench.post([random_descriptor(bench.draw, 1, 40) for _ in range(5)])
    await ClockCycles(dut.clk, 300)

    # reset with the descriptor memory and register master reset alongside
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await ReadOnly()
    quiet = [name for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready",
                               "s_axil_bvalid", "s_axil_rvalid", "m_axi_arvalid",
                               "m_axi_rready", "harq_fill_ack", "irq")
             if int(getattr(dut, name).value)]
    assert not quiet, f"active in reset: {quiet}"
    await reset(dut.clk, dut.rst_n, cycles=3)
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_arready.value) and int(dut.s_axil_awready.value) and \
        int(dut.s_axil_wready.value), "register port not ready in the second cycle after reset"
    assert int(dut.slots_ready.value) == 0

    expected = {ID: ID_VALUE, CTRL: 0, STATUS: 0, IRQ_STATUS: 0, RING_SIZE: 0, RING_TAIL: 0,
                RING_HEAD: 0, COMPLETED_COUNT: 0, LLR_CLIP: 127, MS_OFFSET: 1}
    for address, value in expected.items():
        assert await bench.read(address) == value, f"register {address:#05x} after reset"

    # the same TB again is new data, because every context is invalid after reset
    bench.harq.reset()
    bench.tail = 0
    bench.jobs.clear()
    await bench.open_ring(16)
    failures = await run_batches(bench, [desc], batch_limit=1)
    assert not failures, report(failures)
    assert bench.jobs[-1].harq_retx == 0



@cocotb.test()
async def reset_after_setup_forgets_the_context(dut):
    """A reset right after a job's setup leaves no context valid for the same TB."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.open_ring(16)
    desc = P.Descriptor(tbs=1000, n_re=300, bg2=1, mod=1, iter_max=8, zc=104, ctx=21, rnti=0x321,
                        ndi=1, softbuf_addr=0x10000, out_addr=0x20000, record_addr=0x30000)
    placed = await bench.post([desc])
    bench.harq.setup(placed[0], placed[0].desc_index)
    await bench.wait_slots(1)
    await ClockCycles(dut.clk, 20)

    # the setup's registers still hold this job when the reset ends
    await reset(dut.clk, dut.rst_n, cycles=3)
    await ReadOnly()
    assert int(dut.slots_ready.value) == 0

    # the same TB again is new data, with a new-data fill
    bench.harq.reset()
    bench.tail = 0
    bench.jobs.clear()
    await bench.open_ring(16)
    placed = await bench.post([desc])
    params = placed[0]
    bench.harq.setup(params, params.desc_index)
    assert params.harq_retx == 0 and params.harq_lost == 0
    await bench.wait_slots(1)
    slots = await bench.ready_slots()
    _, tag, fields, _ = slots[params.desc_index]
    wrong = compare_slot(params, fields)
    assert not wrong, f"slot after reset: {'; '.join(wrong)}"
    expected = tuple(int(v) for v in bench.harq.fill(params, params.desc_index))
    assert await bench.fill(tag) == expected, "fill answer after reset"
    await bench.finish(tag, fields)
    await bench.wait_slots(0)


@cocotb.test()
async def segmentation_boundary(dut):
    """TBS 3816 to 3832 on both graphs, across the graph-2 segmentation limit."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.open_ring(16)
    descs = []
    for bg2 in (1, 0):
        for tbs in (3816, 3824, 3832):
            descs.append(P.Descriptor(
                tbs=tbs, n_re=4000, bg2=bg2, mod=2, two_layers=1, iter_max=8, zc=384,
                ctx=bench.draw.randint(0, 63), rnti=bench.draw.getrandbits(16), ndi=1,
                new_ctx=1, softbuf_addr=0x40000, out_addr=0x80000, record_addr=0xC0000))

    # B = TBS + 16 reaches Kcb = 3840 at TBS 3824, which stays one CB on graph 2
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    assert [j.c for j in jobs] == [1, 1, 2, 1, 1, 1]
    assert not any(j.param_err for j in jobs)

    failures = await run_batches(bench, descs)
    assert not failures, report(failures)


@cocotb.test()
async def enable_gates_fetch(dut):
    """No descriptor is fetched while ENABLE is clear; setting it fetches up to the tail."""
    bench = Bench(dut, 10)
    await bench.start()
    await bench.write(RING_BASE_LO, RING_BASE & 0xFFFFFF80)
    await bench.write(RING_BASE_HI, RING_BASE >> 32)
    await bench.write(RING_SIZE, 4)
    bench.ring_size = 4
    await bench.write(RING_HEAD, 2)
    bench.tail = 2
    descs = [random_descriptor(bench.draw, 1, 72) for _ in range(3)]
    await bench.post(descs)
    await ClockCycles(dut.clk, 400)
    assert int(dut.slots_ready.value) == 0 and not bench.memory.reads, "fetched while disabled"
    assert await bench.read(RING_TAIL) == 1
    await bench.write(CTRL, ENABLE)
    failures = []
    await bench.wait_slots(3)
    slots = await bench.ready_slots()
    assert sorted(slots) == [0, 2, 3], f"descriptor indices {sorted(slots)}"
    for params in bench.jobs:
        bench.harq.setup(params, params.desc_index)
        failures += [(params, w) for w in [compare_slot(params, slots[params.desc_index][2])] if w]
    assert not failures, report(failures)
    assert await bench.read(RING_HEAD) == 1
    await bench.write(CTRL, 0)
    for index in (2, 3, 0):
        entry = slots[index]
        await bench.finish(entry[1], entry[2])
    await bench.wait_slots(0)
    assert await bench.read(COMPLETED_COUNT) == 3


# =============================================================================
# Three and four layers
# =============================================================================

def four_layer_descriptor(**change):
    values = dict(tbs=1000, n_re=600, bg2=1, mod=2, layers_minus_1=3, iter_max=8, zc=104, ctx=1,
                  rnti=5, softbuf_addr=0x2000, out_addr=0x4000, record_addr=0x8000)
    values.update(change)
    return P.Descriptor(**values)


@cocotb.test()
async def slot_contents_on_three_and_four_layers(dut):
    """E0, E1, row offsets and columns for every modulation on three and four layers."""
    bench = Bench(dut, 13)
    await bench.start(watchdog_cycles=2_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    descs = []
    for layers in (3, 4):
        for mod in (1, 2, 3, 4):
            for limited in (False, True):
                for _ in range(3):
                    desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                             limited=limited, layers=layers, mod=mod)
                    if desc is not None:
                        descs.append(desc)
            # eight CBs of two sizes
            descs.append(four_layer_descriptor(
                tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, mod=mod, layers_minus_1=layers - 1,
                rv=draw.randint(0, 3), ctx=draw.randint(0, 63), n_re=8 * draw.randint(1, 400) + 3))
    draw.shuffle(descs)
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    for layers in (3, 4):
        assert sum(j.e0 != j.e1 for j in jobs if j.desc.layers == layers) >= 4
    dut._log.info("%d descriptors", len(descs))
    failures = await run_batches(bench, descs)
    assert not failures, f"{len(failures)} of {len(descs)} slots differ:\n{report(failures)}"


@cocotb.test()
async def largest_four_layer_tb_and_cb_limit(dut):
    """TBS 1,277,992 on four layers at 256-QAM has C = 152; C = 160 is set up, C = 161 rejected."""
    bench = Bench(dut, 14)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)

    def big(tbs, n_re=273 * 156):
        return four_layer_descriptor(tbs=tbs, n_re=n_re, bg2=0, mod=4, zc=384, ndi=1, new_ctx=1)

    # K' = 8448 exactly: the largest TBs of 160 and 161 CBs
    largest = big(1_277_992)
    at_limit = big(160 * 8424 - 24)
    over = big(161 * 8424 - 24)
    jobs = [P.derive(d, p=P_BUILD) for d in (largest, at_limit, over)]
    assert [j.c for j in jobs] == [152, 160, 161], [j.c for j in jobs]
    assert not jobs[0].param_err and not jobs[1].param_err
    assert jobs[2].errors == ("C",), jobs[2].errors
    failures = await run_batches(bench, [largest, at_limit, over])
    assert not failures, report(failures)


@cocotb.test()
async def parameter_errors_on_three_and_four_layers(dut):
    """E1 at and just past 15 (Ncb - F), N_RE below C, and an E past 2^20 LLRs."""
    bench = Bench(dut, 15)
    await bench.start()
    await bench.open_ring(16)
    base = four_layer_descriptor()
    limit = P.MAX_COMBINE * P.derive(base, p=P_BUILD).ncb_free
    descs = []
    for layers in (3, 4):
        for mod in (1, 4):
            per_re = layers * 2 * mod
            fits = limit // per_re
            descs.append(four_layer_descriptor(layers_minus_1=layers - 1, mod=mod, n_re=fits))
            descs.append(four_layer_descriptor(layers_minus_1=layers - 1, mod=mod, n_re=fits + 1))
    # One CB of E past 2^20 LLRs, where E mod 2^20 (32 and 14) would pass the E1 check
    descs.append(four_layer_descriptor(mod=4, n_re=32769))
    descs.append(four_layer_descriptor(layers_minus_1=2, mod=3, n_re=58255))
    descs.append(four_layer_descriptor(mod=4, n_re=65535))
    # eight CBs on seven REs
    descs.append(four_layer_descriptor(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, n_re=7))
    descs.append(four_layer_descriptor(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, n_re=8))
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    assert [j.param_err for j in jobs] == [0, 1] * 4 + [1, 1, 1, 1, 0], [j.errors for j in jobs]
    assert [j.e1 % 2 ** 20 for j in jobs[8:10]] == [32, 14]
    failures = await run_batches(bench, descs)
    assert not failures, report(failures)


@cocotb.test()
async def layer_count_changes_between_transmissions(dut):
    """Jobs of one to four layers back to back; a retransmission on other layers is no HARQ_LOST."""
    bench = Bench(dut, 16)
    await bench.start()
    await bench.open_ring(16)
    draw = bench.draw
    descs = []
    for ctx, order in ((20, (2, 4, 3, 1)), (21, (4, 3, 1, 2)), (22, (3, 1, 4, 4))):
        for rv, layers in enumerate(order):
            descs.append(four_layer_descriptor(ctx=ctx, rnti=0x300 + ctx, ndi=1, rv=rv,
                                               layers_minus_1=layers - 1, mod=draw.randint(1, 4),
                                               n_re=draw.randint(100, 1500)))
    failures = await run_batches(bench, descs)
    assert not failures, report(failures)
    classes = [(j.harq_retx, j.harq_lost) for j in bench.jobs]
    assert classes == [(0, 0), (1, 0), (1, 0), (1, 0)] * 3, classes


# =============================================================================
# Read ports
# =============================================================================

def port_layouts(dut):
    """Field layout of every read port, checked against the wrapper's port width."""
    layouts = {}
    for port, struct in READ_PORTS:
        layout, width = P.struct_layout(struct, P_BUILD)
        seen = len(getattr(dut, f"{port}_fields"))
        assert seen == width, f"{port}_fields has {seen} bits, {struct} {width}"
        layouts[port] = layout
    return layouts


def port_mismatches(port, layout, word, params):
    """Fields of one read port's word that differ from the model's job.

    A rejected job has no CBs, so its C must read 0. Its other derived fields
    are not compared, as in the slot checks.
    """
    values = expected_fields(params)
    if params.param_err:
        values["c"] = 0
    wrong = []
    for field, lsb, width in layout:
        if field not in values:
            assert params.param_err, f"{port}_rd.{field} has no model value"
            continue
        mask = (1 << width) - 1
        want = int(values[field]) & mask
        seen = word >> lsb & mask
        if seen != want:
            wrong.append(f"{port}_rd.{field}: expected {want:#x}, seen {seen:#x}")
    return wrong


async def set_port_slots(dut, chosen):
    await FallingEdge(dut.clk)
    for port, slot in chosen.items():
        getattr(dut, f"{port}_slot").value = slot


async def check_ports_across_slots(bench, by_slot, layouts):
    """Every port reads every slot once, with the ports on different slots in each pass.

    The registered ports answer one cycle after their index, so each pass
    samples one full cycle after the indices change.
    """
    dut = bench.dut
    wrong = []
    for shift in range(SLOTS):
        chosen = {port: (number * 3 + shift) % SLOTS for number, (port, _) in enumerate(READ_PORTS)}
        await set_port_slots(dut, chosen)
        await FallingEdge(dut.clk)
        await ReadOnly()
        for port, slot in chosen.items():
            word = int(getattr(dut, f"{port}_fields").value)
            for text in port_mismatches(port, layouts[port], word, by_slot[slot]):
                wrong.append(f"slot {slot} (index {by_slot[slot].desc_index}): {text}")
    return wrong


def retransmission(desc, rv):
    again = P.Descriptor(**desc.__dict__)
    again.rv, again.new_ctx = rv, 0
    return again


@cocotb.test()
async def read_ports_return_their_own_slot(dut):
    """Each of the 15 parameter ports returns the model's fields of the slot it indexes.

    Three batches fill all eight slots with jobs of one to four layers on both
    graphs, a quarter of them transform-precoded, LLR_CLIP and MS_OFFSET
    changed between batches, retransmissions of earlier jobs, two rejected
    jobs and a TB of 160 CBs.
    """
    bench = Bench(dut, 17)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    layouts = port_layouts(dut)

    def fresh(count):
        out = []
        while len(out) < count:
            if draw.random() < 0.25:
                desc = random_tp_descriptor(draw)
            else:
                desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                         layers=draw.randint(1, 4))
            if desc is not None:
                desc.scr_offset = draw.getrandbits(24)
                out.append(desc)
        return out

    first = fresh(8)
    errors = error_descriptors(draw)
    at_limit = four_layer_descriptor(tbs=160 * 8424 - 24, n_re=47120, bg2=0, mod=4, zc=384,
                                     ctx=40, new_ctx=1)
    batches = [
        first,
        [retransmission(d, rv) for d, rv in zip(first[:4], (2, 3, 1, 2))] + fresh(2)
        + [errors[0], errors[-1]],
        fresh(7) + [at_limit],
    ]
    failures = []
    for number, batch in enumerate(batches):
        bench.llr_clip, bench.ms_offset = draw.randint(0, 127), draw.randint(0, 15)
        await bench.write(LLR_CLIP, bench.llr_clip)
        await bench.write(MS_OFFSET, bench.ms_offset)
        draw.shuffle(batch)
        base = len(bench.jobs)
        placed = await bench.post(batch)
        for params in placed:
            bench.harq.setup(params, params.desc_index)
        await bench.wait_slots(len(placed))
        by_slot = {(base + n) % SLOTS: params for n, params in enumerate(placed)}
        failures += [f"batch {number}, {text}"
                     for text in await check_ports_across_slots(bench, by_slot, layouts)]
        for n, params in enumerate(placed):
            await bench.finish((base + n) % (2 * SLOTS), {"param_err": params.param_err,
                                                          "no_record": 0})
        await bench.wait_slots(0)
    classes = [(j.harq_retx, j.param_err, j.c) for j in bench.jobs]
    assert sum(c[0] for c in classes) >= 3 and sum(c[1] for c in classes) == 2, classes
    assert max(c[2] for c in classes) == P.CB_MAX, classes
    assert not failures, f"{len(failures)} fields differ:\n" + "\n".join(failures[:20])


@cocotb.test()
async def read_ports_follow_a_slot_freed_and_set_up_again(dut):
    """Ports held on one slot show the old job, then the job set up in its place.

    The fields are compared in every cycle in which the slot is ready, for the
    job its lap bit names, so the first cycle of the new job counts as well,
    where a registered port must pass the setup write through.
    """
    bench = Bench(dut, 18)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    layouts = port_layouts(dut)

    def one():
        while True:
            desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                     layers=draw.randint(1, 4))
            if desc is not None:
                desc.new_ctx = 1
                return desc

    by_tag = {}
    placed = await bench.post([one() for _ in range(SLOTS)])
    for n, params in enumerate(placed):
        bench.harq.setup(params, params.desc_index)
        by_tag[n] = params
    await bench.wait_slots(SLOTS)

    failures = []
    for victim in range(3):
        chosen = {port: victim for port, _ in READ_PORTS}
        await set_port_slots(dut, chosen)
        await FallingEdge(dut.clk)
        seen_tags = {}
        freed = False
        stop = False

        async def watch():
            nonlocal freed
            while not stop:
                await FallingEdge(dut.clk)
                await ReadOnly()
                if not int(dut.slots_ready.value) >> victim & 1:
                    freed = True
                    continue
                tag = victim | (int(dut.slots_lap.value) >> victim & 1) << 3
                seen_tags[tag] = seen_tags.get(tag, 0) + 1
                if tag not in by_tag:
                    failures.append(f"slot {victim} ready with tag {tag}, which was never posted")
                    continue
                for port, _ in READ_PORTS:
                    word = int(getattr(dut, f"{port}_fields").value)
                    for text in port_mismatches(port, layouts[port], word, by_tag[tag]):
                        failures.append(f"slot {victim}, tag {tag}, cycle {seen_tags[tag]}: {text}")

        watcher = cocotb.start_soon(watch())
        await ClockCycles(dut.clk, 5)
        await bench.finish(victim, {"param_err": 0, "no_record": 0})
        replacement = (await bench.post([one()]))[0]
        bench.harq.setup(replacement, replacement.desc_index)
        by_tag[victim + SLOTS] = replacement
        await bench.wait_slots(SLOTS)
        await ClockCycles(dut.clk, 5)
        stop = True
        await watcher
        assert freed, f"slot {victim} never left ready after its job retired"
        assert seen_tags.get(victim, 0) >= 5 and seen_tags.get(victim + SLOTS, 0) >= 5, seen_tags
    assert not failures, f"{len(failures)} fields differ:\n" + "\n".join(failures[:20])


# =============================================================================
# UCI section and UCI store
# =============================================================================

UCI_PORTS = ("uci_map", "uci_out")
UCI_DERIVED = ("n_re_sch", "hop", "ack_bytes", "csi1_bytes", "csi2_bytes")
SYMBOL_RES_MAX = 4095


def uci_expected(params):
    """uci_param_t fields of one job to compare, from the model.

    Symbol entries from N_SYMB on are stored as zero. A rejected job keeps its
    descriptor and section fields, and its derived values are not compared, as
    in the slot checks.
    """
    values = U.uci_param_fields(params)
    if values["uci_en"]:
        count = params.uci.symbols
        values["sym_re"] = [res if l < count else 0 for l, res in enumerate(values["sym_re"])]
        values["sym_dmrs"] = [flag if l < count else 0 for l, flag in enumerate(values["sym_dmrs"])]
    if params.param_err:
        for name in UCI_DERIVED:
            values.pop(name, None)
    return values


def flatten(value, prefix=""):
    if isinstance(value, dict):
        out = {}
        for name, item in value.items():
            out.update(flatten(item, f"{prefix}.{name}" if prefix else name))
        return out
    if isinstance(value, (list, tuple)):
        out = {}
        for index, item in enumerate(value):
            out.update(flatten(item, f"{prefix}[{index}]"))
        return out
    return {prefix: int(value)}


def uci_mismatches(port, word, params):
    expected = flatten(uci_expected(params))
    fields = P.unpack_struct("uci_param_t", word, P_BUILD)
    fields["sym_dmrs"] = [fields["sym_dmrs"] >> l & 1 for l in range(U.SYMBOLS)]
    seen = flatten(fields)
    wrong = []
    for name, value in expected.items():
        if name not in seen:
            wrong.append(f"{port}_rd.{name}: no such field")
        elif seen[name] != value:
            wrong.append(f"{port}_rd.{name}: expected {value}, seen {seen[name]}")
    return wrong


async def read_uci_ports(dut, chosen):
    """Words of the UCI store's two read ports, each on its own slot."""
    await FallingEdge(dut.clk)
    for port, slot in chosen.items():
        getattr(dut, f"{port}_slot").value = slot
    await ReadOnly()
    return {port: int(getattr(dut, f"{port}_fields").value) for port in chosen}


async def check_uci_store(bench, by_slot):
    """Both ports read every slot, on different slots in each pass.

    Slots without a job of this batch are read as well, which the store
    allows, but not compared.
    """
    wrong = []
    for shift in range(SLOTS):
        chosen = {"uci_map": shift, "uci_out": (shift + 3) % SLOTS}
        words = await read_uci_ports(bench.dut, chosen)
        for port, slot in chosen.items():
            if slot in by_slot:
                params = by_slot[slot]
                wrong += [f"slot {slot} (index {params.desc_index}): {text}"
                          for text in uci_mismatches(port, words[port], params)]
    return wrong


async def run_uci_batches(bench, descs, batch_limit=SLOTS):
    """run_batches with the UCI store read through both ports before retirement."""
    failures = []
    store_failures = []
    position = 0
    while position < len(descs):
        count = min(batch_limit, len(descs) - position, bench.draw.randint(1, batch_limit))
        placed = await bench.post(descs[position:position + count])
        position += count
        for params in placed:
            bench.harq.setup(params, params.desc_index)
        await bench.wait_slots(count)
        slots = await bench.ready_slots()
        for params in placed:
            _, tag, fields, status = slots[params.desc_index]
            wrong = compare_slot(params, fields)
            if wrong:
                failures.append((params, wrong))
            assert bool(status >> 1 & 1) == bool(params.param_err), \
                f"PARAM_ERR status of {params.desc} is {status:#x}"
        by_slot = {slots[p.desc_index][0]: p for p in placed}
        store_failures += await check_uci_store(bench, by_slot)
        for params in placed:
            _, tag, fields, _ = slots[params.desc_index]
            await bench.finish(tag, fields)
        await bench.wait_slots(0)
    return failures, store_failures


def symbol_table(draw, n_re):
    """(REs, DMRS) per symbol adding up to n_re, or None when it does not fit."""
    for _ in range(50):
        n_symb = draw.randint(1, 14)
        period = draw.choice((2, 3, 4, 7, 14))
        phase = draw.choice((0, 0, 1))
        dmrs = [int(l % period == phase or draw.random() < 0.05) for l in range(n_symb)]
        weights = [draw.choice((0.0, 0.1)) * draw.random() if flag
                   else draw.choice((1.0, 1.0, 0.5, 0.05, 0.0)) for flag in dmrs]
        total = sum(weights)
        if total == 0:
            continue
        res = [int(n_re * w / total) for w in weights]
        res[weights.index(max(weights))] += n_re - sum(res)
        if max(res) <= SYMBOL_RES_MAX:
            return list(zip(res, dmrs))
    return None


def fill_uci_counts(draw, desc):
    """Draw RE counts up to the capacities; counts over a capacity are halved until they fit."""
    section = U.derive(desc)
    room_a = sum(hop.cap_a for hop in section.hop)
    room = sum(section.m_uci)

    def pick(limit):
        if limit <= 0:
            return 0
        return draw.choice((0, draw.randint(0, limit), limit, draw.randint(0, max(1, limit // 8))))

    if desc.ack_mode == U.ACK_MODE_RESERVED:
        desc.q_rvd = pick(room_a)
        desc.q_ack = pick(desc.q_rvd)
    elif desc.ack_mode == U.ACK_MODE_FULL:
        desc.q_ack = pick(room_a)
    desc.q_csi1 = pick(room // 2)
    desc.q_csi2 = pick(room // 2)
    for _ in range(60):
        steps = {name[-2] for name in U.derive(desc).errors if name.startswith("UCI_STEP_")}
        if not steps:
            return
        if "A" in steps:
            if desc.ack_mode == U.ACK_MODE_RESERVED:
                desc.q_rvd //= 2
                desc.q_ack = min(desc.q_ack, desc.q_rvd)
            else:
                desc.q_ack //= 2
        if "B" in steps:
            desc.q_csi1 //= 2
        if "C" in steps:
            desc.q_csi2 //= 2
    raise AssertionError(f"no fitting counts for {desc}")


def uci_descriptor(draw, layers=None, mod=None):
    """A valid job with a random UCI section."""
    while True:
        desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                 layers=draw.randint(1, 4) if layers is None else layers, mod=mod)
        if desc is None:
            continue
        if desc.n_re > 10 * SYMBOL_RES_MAX:
            desc.n_re = draw.randint(1, 10 * SYMBOL_RES_MAX)
        table = symbol_table(draw, desc.n_re)
        if table is None:
            continue
        desc.uci_en, desc.fh, desc.n_symb, desc.symbols = 1, draw.getrandbits(1), len(table), table
        desc.ack_mode = draw.randint(0, 2)
        desc.ack_kind, desc.csi1_kind, desc.csi2_kind = (draw.randint(0, 2) for _ in range(3))
        desc.uci_addr = draw.getrandbits(35) << 5
        fill_uci_counts(draw, desc)
        if not P.derive(desc, p=P_BUILD).param_err:
            return desc


@cocotb.test()
async def uci_section_derived_and_stored(dut):
    """Jobs with random UCI sections: slot contents and both UCI store ports against the model.

    The UCI jobs use every ACK mode, with and without hopping, on one to four
    layers and every modulation, between jobs without UCI.
    """
    bench = Bench(dut, 19)
    await bench.start(watchdog_cycles=2_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    descs = [uci_descriptor(draw, layers=1 + n % 4, mod=1 + n // 4 % 4) for n in range(48)]
    descs += [d for d in (random_descriptor(draw, draw.getrandbits(1),
                                            draw.choice(P.LIFTING_SIZES)) for _ in range(12)) if d]
    draw.shuffle(descs)
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    with_uci = [j.uci for j in jobs if j.uci.uci_en]
    assert {u.ack_mode for u in with_uci} == {0, 1, 2} and {u.fh for u in with_uci} == {0, 1}
    assert sum(j.n_re_sch != j.desc.n_re for j in jobs) >= 20
    assert sum(j.uci.ack_mode == 1 and j.uci.q_ack > 0 for j in jobs) >= 3
    dut._log.info("%d descriptors, %d with UCI", len(descs), len(with_uci))
    failures, store_failures = await run_uci_batches(bench, descs)
    assert not failures, f"{len(failures)} of {len(descs)} slots differ:\n{report(failures)}"
    assert not store_failures, (f"{len(store_failures)} UCI store fields differ:\n"
                                + "\n".join(store_failures[:20]))


def uci_error_descriptors():
    """(descriptor, errors the model must give) per UCI rule, with passing cases at each limit.

    Every hop has data symbols before and after its DMRS symbol, so the start
    symbols of steps A and C differ. The rejected job of another geometry is
    on the context of the good jobs around the list.
    """
    half = [(40, 0), (40, 0), (6, 1), (40, 0), (40, 0), (40, 0), (40, 0)]
    symbols = half + half
    base = dict(tbs=1000, bg2=1, mod=2, iter_max=8, zc=104, ctx=1, rnti=5, softbuf_addr=0x2000,
                out_addr=0x4000, record_addr=0x8000, uci_en=1, fh=1, n_symb=14, symbols=symbols,
                n_re=sum(res for res, _ in symbols), uci_addr=0x12_3456_7800)

    def desc(**change):
        values = dict(base)
        values.update(change)
        return P.Descriptor(**values)

    one_hop = U.derive(desc(fh=0)).hop[0]
    two_hops = U.derive(desc()).hop
    cap_a1, cap_csi1 = one_hop.cap_a, one_hop.cap_b
    cap_a2, cap_csi2 = two_hops[1].cap_a, two_hops[1].cap_b
    assert cap_a1 < cap_csi1 and two_hops[0].cap_a == cap_a2 and two_hops[0].cap_b == cap_csi2

    many_cbs = dict(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, fh=0, n_symb=2,
                    symbols=[(4, 1), (20, 0)], n_re=24, ctx=4)
    cases = [
        # section fields
        (desc(n_symb=0), ("UCI_N_SYMB",)),
        (desc(n_symb=15), ("UCI_N_SYMB",)),
        (desc(ack_mode=3), ("UCI_ACK_MODE",)),
        (desc(ack_mode=2, q_ack=4, ack_kind=3), ("UCI_KIND",)),
        (desc(csi1_kind=3, q_csi1=4), ("UCI_KIND",)),
        (desc(csi2_kind=3, q_csi2=4), ("UCI_KIND",)),
        (desc(ack_mode=0, ack_kind=3, q_ack=900, q_rvd=900), ()),
        (desc(ack_mode=2, q_ack=8, q_rvd=9000), ()),
        (desc(n_re=base["n_re"] + 1), ("UCI_SYMBOLS",)),
        (desc(n_re=base["n_re"] - 1), ("UCI_SYMBOLS",)),
        (desc(n_symb=13, n_re=base["n_re"] - 40), ()),
        (desc(uci_addr=0x12_3456_7810), ("UCI_ADDR",)),
        (desc(uci_addr=0x12_3456_7804), ("UCI_ADDR",)),
        (desc(ack_mode=1, q_rvd=10, q_ack=11), ("UCI_Q_D",)),
        (desc(ack_mode=1, q_rvd=10, q_ack=10, ack_kind=2), ()),
        # step A in the first hop without hopping and in the second with it
        (desc(fh=0, ack_mode=2, q_ack=cap_a1), ()),
        (desc(fh=0, ack_mode=2, q_ack=cap_a1 + 1), ("UCI_STEP_A1",)),
        (desc(fh=0, ack_mode=1, q_rvd=cap_a1 + 1, q_ack=2), ("UCI_STEP_A1",)),
        (desc(ack_mode=2, q_ack=2 * cap_a2), ()),
        (desc(ack_mode=2, q_ack=2 * cap_a2 + 1), ("UCI_STEP_A2",)),
        (desc(ack_mode=1, q_rvd=2 * cap_a2 + 1, q_ack=1), ("UCI_STEP_A2",)),
        # step B after the REs of step A
        (desc(fh=0, ack_mode=2, q_ack=20, q_csi1=cap_csi1 - 20), ()),
        (desc(fh=0, ack_mode=2, q_ack=20, q_csi1=cap_csi1 - 19), ("UCI_STEP_B1",)),
        (desc(fh=0, ack_mode=1, q_rvd=20, q_csi1=cap_csi1 - 19), ("UCI_STEP_B1",)),
        (desc(ack_mode=2, q_ack=40, q_csi1=2 * (cap_csi2 - 20)), ()),
        (desc(ack_mode=2, q_ack=40, q_csi1=2 * (cap_csi2 - 20) + 1), ("UCI_STEP_B2",)),
        # step C: reserved REs stay open to CSI part 2, HARQ-ACK REs do not
        (desc(fh=0, ack_mode=1, q_rvd=30, q_csi1=50, q_csi2=cap_csi1 - 50), ()),
        (desc(fh=0, ack_mode=1, q_rvd=30, q_csi1=50, q_csi2=cap_csi1 - 49), ("UCI_STEP_C1",)),
        (desc(fh=0, ack_mode=2, q_ack=30, q_csi1=50, q_csi2=cap_csi1 - 80), ()),
        (desc(fh=0, ack_mode=2, q_ack=30, q_csi1=50, q_csi2=cap_csi1 - 79), ("UCI_STEP_C1",)),
        (desc(ack_mode=2, q_ack=30, q_csi1=40, q_csi2=2 * (cap_csi2 - 35)), ()),
        (desc(ack_mode=2, q_ack=30, q_csi1=40, q_csi2=2 * (cap_csi2 - 35) + 1),
         ("UCI_STEP_C2",)),
        # UL-SCH of eight CBs on N_RE_SCH = 8 and 7 REs, and no UL-SCH at all
        (desc(**many_cbs, q_csi1=16), ()),
        (desc(**{**many_cbs, "ctx": 1}, q_csi1=17), ("N_RE_LT_C",)),
        (desc(tbs=0, q_csi1=10), ("TBS",)),
    ]
    for descriptor, errors in cases:
        seen = P.derive(descriptor, p=P_BUILD).errors
        assert set(errors) <= set(seen) and bool(seen) == bool(errors), (descriptor, errors, seen)
    return [descriptor for descriptor, _ in cases]


@cocotb.test()
async def uci_parameter_errors(dut):
    """Every UCI rule of the parameter checks, with the passing case at each capacity.

    Rejected jobs carry reject in the UCI store and leave the HARQ context
    alone, and a good job on the same context before and after keeps its class.
    """
    bench = Bench(dut, 20)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    descs = uci_error_descriptors()
    good = P.Descriptor(tbs=1000, n_re=600, bg2=1, mod=2, iter_max=8, zc=104, ctx=1, rnti=5,
                        softbuf_addr=0x2000, out_addr=0x4000, record_addr=0x8000)
    descs = [good] + descs + [good]
    failures, store_failures = await run_uci_batches(bench, descs)
    assert not failures, report(failures)
    assert not store_failures, "\n".join(store_failures[:20])
    jobs = bench.jobs
    assert sum(j.param_err for j in jobs) >= 20 and sum(not j.param_err for j in jobs) >= 12
    assert jobs[-1].harq_retx == 1


async def setup_cycles(dut, durations):
    """Cycles from each descriptor taken by job setup to its slot write, in job order."""
    ctrl = dut.u_job_ctrl
    start = None
    cycle = 0
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if int(ctrl.setup_write.value) and start is not None:
            durations.append(cycle - start)
            start = None
        if int(ctrl.desc_valid.value) and int(ctrl.desc_ready.value):
            start = cycle


@cocotb.test()
async def uci_setup_time(dut):
    """Setup cycles of the same TBs without UCI, with 14 symbols of UCI and with one.

    The cycles are logged for the architecture description; the slot and
    store contents are checked as in the other UCI tests.
    """
    bench = Bench(dut, 21)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    durations = []
    cocotb.start_soon(setup_cycles(dut, durations))
    eight_cbs = four_layer_descriptor(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, n_re=4000, rv=2,
                                      tbs_lbrm=60000)
    plain = [four_layer_descriptor(), eight_cbs]
    descs = []
    for desc in plain:
        long_section = dict(uci_en=1, fh=1, n_symb=14, ack_mode=2, q_ack=20, q_csi1=30, q_csi2=40,
                            symbols=[(desc.n_re - 13 * (desc.n_re // 14), 0)]
                            + [(desc.n_re // 14, int(l in (2, 9))) for l in range(1, 14)])
        short_section = dict(uci_en=1, n_symb=1, q_csi1=10, symbols=[(desc.n_re, 0)])
        descs += [desc, P.Descriptor(**{**desc.__dict__, **long_section}),
                  P.Descriptor(**{**desc.__dict__, **short_section})]
    failures, store_failures = await run_uci_batches(bench, descs, batch_limit=1)
    assert not failures, report(failures)
    assert not store_failures, "\n".join(store_failures[:20])
    assert len(durations) == len(descs) and not any(j.param_err for j in bench.jobs)
    for number in range(0, len(descs), 3):
        base, with_long, with_short = durations[number:number + 3]
        dut._log.info("setup of C = %d: %d cycles, %d more with 14 UCI symbols, %d with one",
                      bench.jobs[number].c, base, with_long - base, with_short - base)


# =============================================================================
# Transform precoding and pi/2-BPSK
# =============================================================================

def tp_descriptor(**change):
    """pi/2-BPSK on 50 PRBs, one symbol of 600 REs."""
    values = dict(tbs=1000, n_re=600, bg2=1, mod=0, iter_max=8, zc=104, ctx=2, rnti=9,
                  softbuf_addr=0x2000, out_addr=0x4000, record_addr=0x8000, tp_en=1, tp_mrb=50)
    values.update(change)
    return P.Descriptor(**values)


def random_tp_descriptor(draw, mod=None):
    """A valid transform-precoded job at a random size, whole symbols, MOD 0 to 4."""
    for _ in range(200):
        desc = random_descriptor(draw, draw.getrandbits(1), draw.choice(P.LIFTING_SIZES),
                                 layers=1, mod=1)
        if desc is None:
            continue
        desc.mod = draw.randint(0, 4) if mod is None else mod
        desc.tp_en, desc.tp_mrb = 1, draw.choice(TP_SIZES)
        m_sc = 12 * desc.tp_mrb
        low = max(1, -(-P.derive(desc, p=P_BUILD).c // m_sc))
        high = 65535 // m_sc
        if low > high:
            continue
        desc.n_re = m_sc * draw.randint(low, min(high, low + draw.choice((0, 1, 13))))
        if not P.derive(desc, p=P_BUILD).param_err:
            return desc
    raise AssertionError("no valid transform-precoded job drawn")


@cocotb.test()
async def transform_precoded_slot_contents(dut):
    """Transform-precoded jobs at every modulation, pi/2-BPSK among them, between
    jobs without it: Qm, TP_EN, TP_MRB, the size index, E0 and E1 against the model.

    A pi/2-BPSK job also sets the modulation fields of the UCI store entry.
    """
    bench = Bench(dut, 22)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    draw = bench.draw
    descs = [random_tp_descriptor(draw, mod=n % 5) for n in range(30)]
    descs += [tp_descriptor(tp_mrb=mrb, n_re=12 * mrb * count)
              for mrb, count in ((1, 1), (1, 37), (2, 5), (270, 1), (270, 20), (243, 3))]
    # eight CBs on whole symbols, E0 and E1 one apart and odd
    eight_cbs = dict(tbs=8 * 8424 - 24 - 8 * 24, bg2=0, zc=384, ctx=5)
    descs += [tp_descriptor(**eight_cbs, tp_mrb=1, n_re=36),
              tp_descriptor(**eight_cbs, tp_mrb=2, n_re=24),
              tp_descriptor(**eight_cbs, tp_mrb=5, n_re=900)]
    descs += [d for d in (random_descriptor(draw, draw.getrandbits(1),
                                            draw.choice(P.LIFTING_SIZES)) for _ in range(8)) if d]
    # TP_MRB is ignored without TP_EN
    descs += [tp_descriptor(tp_en=0, mod=2, tp_mrb=7), tp_descriptor(tp_en=0, mod=4, tp_mrb=511)]
    draw.shuffle(descs)
    jobs = [P.derive(d, p=P_BUILD) for d in descs]
    assert not any(j.param_err for j in jobs), [j.errors for j in jobs if j.param_err]
    bpsk = [j for j in jobs if j.desc.mod == 0]
    assert len(bpsk) >= 10 and any(j.c > 1 for j in bpsk)
    assert any(j.e0 % 2 for j in bpsk) and any(j.e1 % 2 for j in bpsk)
    failures, store_failures = await run_uci_batches(bench, descs)
    assert not failures, f"{len(failures)} of {len(descs)} slots differ:\n{report(failures)}"
    assert not store_failures, "\n".join(store_failures[:20])


def tp_error_descriptors():
    """(descriptor, errors the model must give) for every transform-precoding rule,
    with a passing case beside each."""
    symbols = [(0, 1), (600, 0), (600, 0), (0, 1), (600, 0)]
    with_uci = dict(uci_en=1, n_symb=5, symbols=symbols, n_re=1800, q_csi1=40,
                    uci_addr=0x12_3456_7800)
    cases = [
        (tp_descriptor(), ()),
        (tp_descriptor(tp_en=0), ("BPSK_WITHOUT_TP",)),
        (tp_descriptor(mod=5), ("MOD",)),
        (tp_descriptor(mod=7), ("MOD",)),
        (tp_descriptor(mod=4), ()),
        (tp_descriptor(layers_minus_1=1), ("TP_LAYERS",)),
        (tp_descriptor(layers_minus_1=3, mod=2), ("TP_LAYERS",)),
        (tp_descriptor(tp_mrb=0, n_re=600), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=7, n_re=84 * 7), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=14, n_re=168 * 4), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=271, n_re=3252), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=288, n_re=3456), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=511, n_re=6132), ("TP_MRB",)),
        (tp_descriptor(tp_mrb=270, n_re=3240), ()),
        (tp_descriptor(n_re=601), ("TP_N_RE",)),
        (tp_descriptor(n_re=1199), ("TP_N_RE",)),
        (tp_descriptor(n_re=1200), ()),
        (tp_descriptor(tp_mrb=1, n_re=65532), ()),
        (tp_descriptor(tp_mrb=1, n_re=65535), ("TP_N_RE",)),
        (tp_descriptor(tp_mrb=243, n_re=2916 * 22 + 12), ("TP_N_RE",)),
        # symbol counts with UCI: M_sc on every symbol without DMRS, 0 on DMRS
        (tp_descriptor(**with_uci), ()),
        (tp_descriptor(**{**with_uci, "symbols": [(0, 1), (1200, 0), (0, 0), (0, 1), (600, 0)]}),
         ("UCI_TP_SYMBOLS",)),
        (tp_descriptor(**{**with_uci, "symbols": [(600, 1), (600, 0), (600, 0), (0, 1), (0, 0)]}),
         ("UCI_TP_SYMBOLS",)),
        (tp_descriptor(**{**with_uci, "symbols": [(12, 1), (600, 0), (600, 0), (0, 1), (588, 0)]}),
         ("UCI_TP_SYMBOLS",)),
        (tp_descriptor(**{**with_uci, "n_symb": 4, "n_re": 1200}), ()),
        (tp_descriptor(**{**with_uci, "tp_en": 0, "mod": 1}), ()),
    ]
    for descriptor, errors in cases:
        seen = P.derive(descriptor, p=P_BUILD).errors
        assert set(errors) <= set(seen) and bool(seen) == bool(errors), (descriptor, errors, seen)
    return [descriptor for descriptor, _ in cases]


@cocotb.test()
async def transform_precoding_parameter_errors(dut):
    """Every rule of transform precoding and pi/2-BPSK gives PARAM_ERR, with the
    passing case beside it, and the rejected jobs leave the HARQ context alone."""
    bench = Bench(dut, 23)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    good = tp_descriptor(ctx=3, mod=1, tp_en=0)
    descs = [good] + tp_error_descriptors() + [good]
    failures, store_failures = await run_uci_batches(bench, descs)
    assert not failures, report(failures)
    assert not store_failures, "\n".join(store_failures[:20])
    jobs = bench.jobs
    assert sum(j.param_err for j in jobs) >= 15 and sum(not j.param_err for j in jobs) >= 9
    assert jobs[-1].harq_retx == 1 and not jobs[-1].harq_lost


@cocotb.test()
async def transform_precoding_and_modulation_change_between_transmissions(dut):
    """Retransmissions that switch transform precoding on or off, or change the
    modulation to or from pi/2-BPSK, are combined with no HARQ_LOST."""
    bench = Bench(dut, 24)
    await bench.start()
    await bench.open_ring(16)
    descs = []
    plans = ((30, ((1, 0), (0, 1), (4, 0), (2, 1))), (31, ((0, 1), (3, 0), (0, 1), (1, 1))),
             (32, ((4, 1), (0, 1), (2, 0), (0, 1))))
    for ctx, order in plans:
        for rv, (mod, tp_en) in enumerate(order):
            descs.append(tp_descriptor(ctx=ctx, rnti=0x400 + ctx, ndi=1, rv=rv, mod=mod,
                                       tp_en=tp_en, tp_mrb=25, n_re=300 * (2 + rv)))
    failures = await run_batches(bench, descs)
    assert not failures, report(failures)
    classes = [(j.harq_retx, j.harq_lost) for j in bench.jobs]
    assert classes == [(0, 0), (1, 0), (1, 0), (1, 0)] * 3, classes


@cocotb.test()
async def transform_precoding_setup_time(dut):
    """Setup cycles of one TB without transform precoding, with it, and with it
    and 14 symbols of UCI; the N_RE check adds one division to a transform-precoded job."""
    bench = Bench(dut, 25)
    await bench.start(watchdog_cycles=1_000_000)
    await bench.open_ring(16)
    durations = []
    cocotb.start_soon(setup_cycles(dut, durations))
    symbols = [(0, int(l in (2, 9))) if l in (2, 9) else (600, 0) for l in range(14)]
    descs = [tp_descriptor(mod=2, tp_en=0, n_re=7200), tp_descriptor(mod=2, n_re=7200),
             tp_descriptor(mod=2, n_re=7200, uci_en=1, fh=1, n_symb=14, symbols=symbols,
                           ack_mode=2, q_ack=20, q_csi1=30, uci_addr=0x4_0000)]
    failures, store_failures = await run_uci_batches(bench, descs, batch_limit=1)
    assert not failures, report(failures)
    assert not store_failures, "\n".join(store_failures[:20])
    assert len(durations) == 3 and not any(j.param_err for j in bench.jobs)
    plain, precoded, with_uci = durations
    dut._log.info("setup: %d cycles, %d more with transform precoding, %d more with UCI",
                  plain, precoded - plain, with_uci - precoded)
    assert precoded > plain
