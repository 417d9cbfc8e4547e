# =============================================================================
# test_dec_dispatch.py : random core finishing through the decoder dispatch
# =============================================================================

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog, handshakes

# Package constants that set the port layouts
CB_W             = 8
BUF_W            = 2
CB_BUFS          = 3
LLR_W            = 8
COL_READ_LATENCY = 3
CORE_LATENCY     = COL_READ_LATENCY + 1
ORDER_DEPTH      = 8
CORE_ENTRIES     = 2

PROGRESS_LIMIT   = 3_000
WATCHDOG         = 400_000


# =============================================================================
# Tokens
# =============================================================================


@dataclass
class Token:
    serial: int
    job: int
    cb: int
    buffer: int
    skip: bool
    last_cb: bool
    columns: int

    def key(self):
        return (self.job, self.cb)


class Layout:
    """Field positions of cb_token_t and dec_order_t, from the port widths."""

    def __init__(self, dut):
        self.cores = len(dut.core_token_ready)
        self.token_w = len(dut.dec_token_data)
        self.seq_w = self.token_w - CB_W - BUF_W - 2
        self.core_w = len(dut.order_data) - self.seq_w - CB_W
        self.llrs_w = len(dut.dec_col_rsp_llr)
        assert self.core_w == max(1, (self.cores - 1).bit_length()), "dec_order_t layout"

    def pack_token(self, token):
        value = token.job
        value = (value << CB_W) | token.cb
        value = (value << BUF_W) | token.buffer
        value = (value << 1) | int(token.skip)
        return (value << 1) | int(token.last_cb)

    def unpack_token(self, value):
        last_cb = value & 1
        skip = (value >> 1) & 1
        buffer = (value >> 2) & ((1 << BUF_W) - 1)
        cb = (value >> (2 + BUF_W)) & ((1 << CB_W) - 1)
        job = value >> (2 + BUF_W + CB_W)
        return job, cb, buffer, bool(skip), bool(last_cb)

    def unpack_order(self, value):
        cb = value & ((1 << CB_W) - 1)
        job = (value >> CB_W) & ((1 << self.seq_w) - 1)
        core = value >> (CB_W + self.seq_w)
        return core, job, cb


def column_data(serial, column, width):
    """Column contents of a token's buffer, a fixed pattern of token and column."""
    state = (serial * 0x9E3779B1 + column * 0x85EBCA77 + 0x165667B1) & 0xFFFF_FFFF_FFFF_FFFF
    value = 0
    for _ in range((width + 63) // 64):
        state = (state * 6364136223846793005 + 1442695040888963407) % 2**64
        value = (value << 64) | state
    return value & ((1 << width) - 1)


# =============================================================================
# Models
# =============================================================================


class Pool:
    """CB buffer pool: tokens in order on dec_token, column reads answered after
    COL_READ_LATENCY, and releases of the buffer named by the copying token."""

    def __init__(self, draw, layout, gap_rate):
        self.draw = draw
        self.layout = layout
        self.gap_rate = gap_rate
        self.clear()

    def clear(self):
        self.pending = deque()
        self.offered = None
        self.gap = 0
        self.reads = deque()
        self.by_buffer = {}

    def load(self, tokens):
        self.pending.extend(tokens)

    def next_offer(self):
        if self.offered is None and self.pending:
            if self.gap > 0:
                self.gap -= 1
            else:
                self.offered = self.pending.popleft()
                self.gap = self.draw.randint(1, 40) if self.draw.random() < self.gap_rate else 0
        return self.offered


class Core:
    """One decoder core: idle while ready, copies or skips a taken token,
    decodes for a while, then waits for a free entry in its queue."""

    def __init__(self, index, draw, decode_cycles):
        self.index = index
        self.draw = draw
        self.decode_cycles = decode_cycles
        self.clear()

    def clear(self):
        self.state = "idle"
        self.token = None
        self.req_column = 0
        self.req_start = None
        self.req_now = False
        self.release_now = False
        self.req_cycles = deque()
        self.rsp_seen = 0
        self.release_at = None
        self.decode_left = 0
        self.queue = deque()

    @property
    def ready(self):
        return self.state == "idle"


class Unpacker:
    """Pops the order FIFO, then takes the named core's oldest entry."""

    def __init__(self, draw, ready_rate):
        self.draw = draw
        self.ready_rate = ready_rate
        self.clear()

    def clear(self):
        self.held = None
        self.wait = 0
        self.ready = False


# =============================================================================
# Bench
# =============================================================================


class Bench:
    def __init__(self, dut, salt, gap_rate=0.3, skip_rate=0.2, decode=(5, 200), columns=(2, 12),
                 unpack=(1, 30), ready_rate=0.7):
        self.dut = dut
        self.layout = Layout(dut)
        self.draw = rng(salt)
        self.skip_rate = skip_rate
        self.columns = columns
        self.unpack = unpack
        self.pool = Pool(rng(salt + 1), self.layout, gap_rate)
        self.cores = [Core(c, rng(salt + 10 + c), decode) for c in range(self.layout.cores)]
        self.unpacker = Unpacker(rng(salt + 20), ready_rate)
        self.errors = []
        self.cycle = 0
        self.serial = 0
        self.job = 0
        self.stats = dict(handoffs=[0] * self.layout.cores, skips=0, lowest_of_several=0,
                          held_by_copy=0, order_max=0, unpacked=0, waits_for_entry=0,
                          queue_full_cycles=0)
        self.clear_state()

    def clear_state(self):
        self.copy_open = False
        self.copy_owner = None
        self.order = deque()     # (push cycle, core, job, cb)
        self.expected = deque()  # tokens in hand-off order, for the unpacker
        self.handed = 0

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def make_tokens(self, count):
        tokens = []
        cb = 0
        cbs = self.draw.randint(1, 6)
        for _ in range(count):
            skip = self.draw.random() < self.skip_rate
            columns = self.draw.randint(*self.columns)
            last = cb == cbs - 1
            tokens.append(Token(self.serial, self.job % (1 << self.layout.seq_w), cb,
                                self.serial % CB_BUFS, skip, last, columns))
            self.serial += 1
            cb += 1
            if last:
                self.job += 1
                cb = 0
                cbs = self.draw.randint(1, 6)
        return tokens

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.idle_inputs()
        self.watchdog = Watchdog(dut.clk, WATCHDOG).start()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.reset(5)
        channels = handshakes(dut, "dec_token_", "order_")
        ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()

    def idle_inputs(self):
        dut = self.dut
        dut.dec_token_valid.value = 0
        dut.dec_token_data.value = 0
        dut.dec_col_rsp_valid.value = 0
        dut.dec_col_rsp_llr.value = 0
        dut.core_token_ready.value = 0
        dut.core_req.value = 0
        dut.core_req_buffer.value = 0
        dut.core_req_column.value = 0
        dut.core_release_valid.value = 0
        dut.core_release_buffer.value = 0
        dut.order_ready.value = 0

    async def reset(self, cycles, ready_in_reset=True):
        """Reset the dispatch with every model: a reset drops every token held."""
        dut = self.dut
        dut.rst_n.value = 0
        self.pool.clear()
        for core in self.cores:
            core.clear()
        self.unpacker.clear()
        self.clear_state()
        self.idle_inputs()
        # Inputs that ask for a transfer in reset must not get one
        if ready_in_reset:
            dut.core_token_ready.value = (1 << self.layout.cores) - 1
            dut.dec_token_valid.value = 1
            dut.order_ready.value = 1
        for n in range(cycles):
            await ReadOnly()
            if n > 0:
                self.check_reset_outputs()
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.idle_inputs()
        dut.rst_n.value = 1

    def check_reset_outputs(self):
        for name in ("dec_token_ready", "core_token_valid", "order_valid", "dec_col_req",
                     "dec_col_release_valid", "core_rsp_valid"):
            if str(getattr(self.dut, name).value).strip("0") != "":
                self.fail(f"{name} is {getattr(self.dut, name).value} in reset")

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------

    def idle(self):
        return (not self.pool.pending and self.pool.offered is None and not self.order
                and self.unpacker.held is None and not self.expected
                and all(core.state == "idle" and not core.queue for core in self.cores))

    async def run(self, cycles=None):
        count = 0
        while (count < cycles) if cycles is not None else not self.idle():
            await self.step()
            count += 1

    async def step(self):
        self.drive()
        await ReadOnly()
        self.sample()
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    def drive(self):
        dut = self.dut
        layout = self.layout

        # Pool token and read responses
        offer = self.pool.next_offer()
        dut.dec_token_valid.value = int(offer is not None)
        if offer is not None:
            dut.dec_token_data.value = layout.pack_token(offer)
        while self.pool.reads and self.pool.reads[0][0] < self.cycle:
            self.fail("pool read response missed")
            self.pool.reads.popleft()
        if self.pool.reads and self.pool.reads[0][0] == self.cycle:
            _, serial, column = self.pool.reads.popleft()
            dut.dec_col_rsp_valid.value = 1
            dut.dec_col_rsp_llr.value = column_data(serial, column, layout.llrs_w)
        else:
            dut.dec_col_rsp_valid.value = 0
            dut.dec_col_rsp_llr.value = column_data(self.draw.getrandbits(20), 0, layout.llrs_w)

        # Cores
        ready = req = release = 0
        req_buffer = req_column = release_buffer = 0
        for core in self.cores:
            shift_buf = BUF_W * core.index
            shift_col = 7 * core.index
            if core.state == "decode" and core.decode_left > 0:
                core.decode_left -= 1
            if core.state == "decode" and core.decode_left == 0:
                core.state = "done"
            if core.state == "done" and len(core.queue) < CORE_ENTRIES:
                core.queue.append(core.token)
                core.token = None
                core.state = "idle"
            elif core.state == "done":
                self.stats["queue_full_cycles"] += 1
            if core.ready:
                ready |= 1 << core.index
            core.req_now = (core.state == "copy" and core.req_column < core.token.columns
                            and self.cycle >= core.req_start)
            core.release_now = core.release_at == self.cycle
            if core.req_now:
                req |= 1 << core.index
                req_buffer |= core.token.buffer << shift_buf
                req_column |= core.req_column << shift_col
            else:
                # a core's address lines are don't-care outside its requests
                req_buffer |= self.draw.getrandbits(BUF_W) << shift_buf
                req_column |= self.draw.getrandbits(7) << shift_col
            if core.release_now:
                release |= 1 << core.index
                release_buffer |= core.token.buffer << shift_buf
            else:
                release_buffer |= self.draw.getrandbits(BUF_W) << shift_buf
        dut.core_token_ready.value = ready
        dut.core_req.value = req
        dut.core_req_buffer.value = req_buffer
        dut.core_req_column.value = req_column
        dut.core_release_valid.value = release
        dut.core_release_buffer.value = release_buffer

        # Unpacker
        unpacker = self.unpacker
        unpacker.ready = unpacker.held is None and unpacker.draw.random() < unpacker.ready_rate
        dut.order_ready.value = int(unpacker.ready)

    def sample(self):
        dut = self.dut
        layout = self.layout
        cycle = self.cycle
        pool = self.pool

        ready = int(dut.core_token_ready.value)
        valid = int(dut.core_token_valid.value)
        token_ready = int(dut.dec_token_ready.value)
        offer = pool.offered

        # Hand-off: the rules decide whether one must happen and to which core
        room = sum(1 for entry in self.order) < ORDER_DEPTH
        allowed = offer is not None and not self.copy_open and room and ready != 0
        expected_core = (ready & -ready).bit_length() - 1 if ready else None
        if offer is not None and self.copy_open and ready != 0:
            self.stats["held_by_copy"] += 1
        if allowed:
            if token_ready != 1:
                self.fail("token offered to an idle core with no copy open, but not taken")
            if valid != 1 << expected_core:
                self.fail(f"core_token_valid {valid:b}, expected core {expected_core}")
        else:
            if offer is not None and token_ready:
                self.fail("token taken while the rules forbid a hand-off")
            if valid:
                self.fail(f"core_token_valid {valid:b} with no hand-off allowed")
        if offer is None and token_ready and valid:
            self.fail("core_token_valid without a token from the pool")

        data = int(dut.core_token_data.value)
        for core in self.cores:
            if valid >> core.index & 1:
                got = layout.unpack_token((data >> (layout.token_w * core.index))
                                          & ((1 << layout.token_w) - 1))
                want = (offer.job, offer.cb, offer.buffer, offer.skip, offer.last_cb)
                if got != want:
                    self.fail(f"core {core.index} token {got}, expected {want}")

        handoff = allowed and token_ready == 1 and valid == 1 << expected_core
        if handoff:
            core = self.cores[expected_core]
            if bin(ready).count("1") > 1:
                self.stats["lowest_of_several"] += 1
            self.stats["handoffs"][core.index] += 1
            self.stats["skips"] += int(offer.skip)
            self.copy_open = True
            self.copy_owner = core.index
            self.order.append((cycle, core.index, offer.job, offer.cb))
            self.expected.append((core.index, offer))
            self.stats["order_max"] = max(self.stats["order_max"], len(self.order))
            core.token = offer
            core.req_column = 0
            core.req_start = cycle + 1
            core.rsp_seen = 0
            core.req_cycles = deque()
            if offer.skip:
                core.state = "release"
                core.release_at = cycle + 1
            else:
                core.state = "copy"
            pool.offered = None

        # Pool port: the owner's requests and release pass through, nobody else's
        self.check_pool_port()

        # Responses: registered once, to the owner only
        rsp_valid = int(dut.core_rsp_valid.value)
        llr = int(dut.core_rsp_llr.value)
        for core in self.cores:
            got = rsp_valid >> core.index & 1
            want = bool(core.req_cycles) and core.req_cycles[0][0] + CORE_LATENCY == cycle
            if got != want:
                self.fail(f"core {core.index} rsp_valid {got}, expected {int(want)}")
            if want:
                _, column = core.req_cycles.popleft()
                value = (llr >> (layout.llrs_w * core.index)) & ((1 << layout.llrs_w) - 1)
                if value != column_data(core.token.serial, column, layout.llrs_w):
                    self.fail(f"core {core.index} column {column} has wrong data")
                core.rsp_seen += 1
                if core.rsp_seen == core.token.columns:
                    core.release_at = cycle + 1
                    core.state = "release"

        # Cores step after the edge
        for core in self.cores:
            if core.req_now:
                core.req_cycles.append((cycle, core.req_column))
                core.req_column += 1
            if core.release_now:
                core.release_at = None
                self.copy_open = False
                core.state = "decode"
                core.decode_left = core.draw.randint(*core.decode_cycles)

        # Order FIFO and unpacker
        self.check_order()
        self.step_unpacker()

    def check_pool_port(self):
        dut = self.dut
        cycle = self.cycle
        req = int(dut.dec_col_req.value)
        release = int(dut.dec_col_release_valid.value)
        owner = self.cores[self.copy_owner] if self.copy_owner is not None else None
        want_req = owner is not None and owner.req_now
        if req != int(want_req):
            self.fail(f"pool req {req}, expected {int(want_req)}")
        if want_req:
            buffer = int(dut.dec_col_req_buffer.value)
            column = int(dut.dec_col_req_column.value)
            if (buffer, column) != (owner.token.buffer, owner.req_column):
                self.fail(f"pool read of buffer {buffer} column {column}, expected "
                          f"{owner.token.buffer}/{owner.req_column}")
            self.pool.reads.append((cycle + COL_READ_LATENCY, owner.token.serial, owner.req_column))
        want_release = owner is not None and owner.release_now
        if release != int(want_release):
            self.fail(f"pool release {release}, expected {int(want_release)}")
        if want_release and int(dut.dec_col_release_buffer.value) != owner.token.buffer:
            self.fail(f"release of buffer {int(dut.dec_col_release_buffer.value)}, "
                      f"expected {owner.token.buffer}")

    def check_order(self):
        dut = self.dut
        visible = bool(self.order) and self.order[0][0] < self.cycle
        got = int(dut.order_valid.value)
        if got != int(visible):
            self.fail(f"order_valid {got}, expected {int(visible)}")
        if got and visible and self.unpacker.ready:
            _, core, job, cb = self.order.popleft()
            value = self.layout.unpack_order(int(dut.order_data.value))
            if value != (core, job, cb):
                self.fail(f"order entry {value}, expected {(core, job, cb)}")
            self.unpacker.held = value
            self.unpacker.wait = 0

    def step_unpacker(self):
        unpacker = self.unpacker
        if unpacker.held is None:
            return
        core_index, job, cb = unpacker.held
        if core_index >= len(self.cores):
            self.fail(f"order entry names core {core_index}")
            unpacker.held = None
            return
        core = self.cores[core_index]
        if not core.queue:
            self.stats["waits_for_entry"] += 1
            return
        if unpacker.wait == 0:
            unpacker.wait = unpacker.draw.randint(*self.unpack)
        unpacker.wait -= 1
        if unpacker.wait > 0:
            return
        entry = core.queue.popleft()
        expected_core, expected = self.expected.popleft()
        if (core_index, entry.key()) != (expected_core, expected.key()):
            self.fail(f"unpacked core {core_index} {entry.key()}, expected "
                      f"core {expected_core} {expected.key()}")
        self.stats["unpacked"] += 1
        unpacker.held = None

    # -------------------------------------------------------------------------
    # End of traffic
    # -------------------------------------------------------------------------

    def finish(self, label, tokens):
        stats = self.stats
        self.dut._log.info(f"{label}: {stats['unpacked']} tokens unpacked in {self.cycle} cycles, "
                           f"hand-offs by core {stats['handoffs']}, {stats['skips']} skipped, "
                           f"{stats['lowest_of_several']} with several cores idle, "
                           f"{stats['held_by_copy']} cycles held by an open copy, order FIFO "
                           f"at most {stats['order_max']}, {stats['queue_full_cycles']} cycles "
                           f"with a core's queue full")
        if tokens is not None and stats["unpacked"] != tokens:
            self.fail(f"{stats['unpacked']} tokens unpacked, {tokens} sent")
        assert not self.errors, "\n".join(self.errors)


# =============================================================================
# Tests
# =============================================================================


async def traffic(dut, salt, count, label, **options):
    bench = Bench(dut, salt, **options)
    await bench.start()
    bench.pool.load(bench.make_tokens(count))
    await bench.run()
    bench.finish(label, count)
    return bench


@cocotb.test()
async def random_finishing(dut):
    """Random decode times, skip tokens and unpacker speed; order and ownership."""
    bench = await traffic(dut, 1, 400, "random finishing")
    stats = bench.stats
    assert all(count > 0 for count in stats["handoffs"]), "a core never took a token"
    assert stats["skips"] > 0, "no token was skipped"
    if bench.layout.cores > 1:
        assert stats["held_by_copy"] > 0, "no hand-off ever waited for an open copy"
        assert stats["lowest_of_several"] > 0, "never more than one core idle at a hand-off"
        assert stats["queue_full_cycles"] > 0, "no core ever waited for a queue entry"


@cocotb.test()
async def slow_unpacker(dut):
    """Short decodes and a slow unpacker: the queues fill and the order FIFO deepens."""
    bench = await traffic(dut, 2, 300, "slow unpacker", decode=(2, 20), unpack=(20, 80),
                          gap_rate=0.0, columns=(1, 4))
    if bench.layout.cores > 1:
        assert bench.stats["order_max"] >= 4, "the order FIFO never held four entries"


@cocotb.test()
async def all_skipped(dut):
    """Every token skipped: a done without a copy, one release a cycle after the take."""
    await traffic(dut, 3, 150, "all skipped", skip_rate=1.0, gap_rate=0.0, decode=(1, 3))


@cocotb.test()
async def long_and_short(dut):
    """Long CBs beside short ones, so later tokens finish first on the other core."""
    bench = Bench(dut, 4, decode=(1, 400), gap_rate=0.1)
    await bench.start()
    tokens = bench.make_tokens(200)
    for n, token in enumerate(tokens):
        token.columns = 12 if n % 3 == 0 else 2
    bench.pool.load(tokens)
    await bench.run()
    bench.finish("long and short", len(tokens))


@cocotb.test()
async def reset_in_traffic(dut):
    """Resets in mid-traffic drop every token; traffic after each reset is checked again."""
    bench = Bench(dut, 5)
    await bench.start()
    draw = rng(55)
    for round_index in range(4):
        bench.pool.load(bench.make_tokens(60))
        await bench.run(draw.randint(50, 1500))
        await bench.reset(draw.randint(1, 4))
        bench.stats["unpacked"] = 0
    tokens = 80
    bench.pool.load(bench.make_tokens(tokens))
    await bench.run()
    bench.finish("reset in traffic", tokens)
