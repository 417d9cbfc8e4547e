# =============================================================================
# test_sb_codec.py : soft-buffer packer and unpacker against the reference
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import sb_reference as ref
from tb.clock_reset import reset, start_clock
from tb.seeds import rng
from tb.watchdog import ProgressCheck, Watchdog

# Cycles from the edge that takes a line to the edge that shows the beat it
# completes, and from a beat's handshake to its first line. Both are the
# units' documented latencies.
PACK_LATENCY = 2
UNPACK_LATENCY = 2

# A hang shows as a long run of cycles without a line or beat on any port
PROGRESS_LIMIT = 200

MAX_LINES = 792
SHIFTS = range(4)
FORMATS = (0, 1, 2)


# =============================================================================
# Monitor
# =============================================================================


class Monitor:
    """Records every port event with the number of the edge that samples it."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lines_in = []
        self.beats_out = []
        self.beats_in = []
        self.lines_out = []
        self.pack_starts = []
        self.unpack_starts = []
        self.ready_with_beats_done = []
        self.overflows = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            # Values read at the edge are those it samples, before its updates
            await RisingEdge(dut.clk)
            self.cycle += 1
            if int(dut.rst_n.value) != 1:
                continue
            cycle = self.cycle
            if int(dut.pack_start.value):
                self.pack_starts.append(cycle)
            if int(dut.unpack_start.value):
                self.unpack_starts.append(cycle)
            if int(dut.pack_line_valid.value):
                self.lines_in.append((cycle, int(dut.pack_line_last.value)))
            if int(dut.pack_beat_valid.value):
                self.beats_out.append((cycle, int(dut.pack_beat_data.value),
                                       int(dut.pack_beat_last.value)))
                if int(dut.loop.value) and not int(dut.loop_room.value):
                    self.overflows.append(cycle)
            if int(dut.beat_in_valid.value) and int(dut.beat_in_ready.value):
                self.beats_in.append(cycle)
            if int(dut.unpack_line_valid.value):
                self.lines_out.append((cycle, ref.line_values(int(dut.unpack_line.value)),
                                       int(dut.unpack_line_last.value)))

    def stop(self):
        self.task.cancel()


def split_by_starts(events, starts):
    """Events (cycle first) grouped by the last start at or before them."""
    groups = [[] for _ in starts]
    for event in events:
        owners = [i for i, start in enumerate(starts) if start <= event[0]]
        assert owners, f"event at cycle {event[0]} before any start"
        groups[owners[-1]].append(event)
    return groups


# =============================================================================
# Set-up
# =============================================================================


async def bench(dut, cycles):
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, cycles).start()
    for name in ("loop", "pack_start", "pack_fmt", "pack_shift", "pack_line_valid",
                 "pack_line_last", "pack_line", "unpack_start", "unpack_fmt", "unpack_shift",
                 "unpack_lines", "unpack_beat_valid", "unpack_beat_data"):
        getattr(dut, name).value = 0
    await reset(dut.clk, dut.rst_n)
    monitor = Monitor(dut)
    channels = [dut.pack_line_valid, dut.pack_beat_valid, (dut.beat_in_valid, dut.beat_in_ready),
                dut.unpack_line_valid]
    ProgressCheck(dut.clk, channels, PROGRESS_LIMIT, log=dut._log).start()
    return monitor


def random_lines(draw, count):
    return [[draw.randint(-127, 127) for _ in range(ref.LANES)] for _ in range(count)]


def all_values_lines(draw, extra):
    """Every value of [-127, 127] in shuffled lanes, then extra random lines."""
    values = list(range(-127, 128)) + [draw.randint(-127, 127)]
    draw.shuffle(values)
    lines = [values[i:i + ref.LANES] for i in range(0, len(values), ref.LANES)]
    return lines + random_lines(draw, extra)


def scramble_fields(dut, draw):
    """Random format, shift and line count on both units' ports, the rejected
    format included. Both units must read them only with start."""
    for name in ("pack_fmt", "pack_shift", "unpack_fmt", "unpack_shift"):
        getattr(dut, name).value = draw.getrandbits(2)
    dut.unpack_lines.value = draw.getrandbits(11)


# =============================================================================
# Packer
# =============================================================================


async def drive_pack(dut, cbs, draw, gap_rate, together_rate=0.0, unpack=False,
                     scramble=False):
    """Lines of each CB after a start, with random gaps. The next start comes
    one to three cycles after a CB's last line, and with probability
    together_rate in the cycle of its first line where the caller's rule
    allows it. With unpack set, the unpacker is started with the packer, and
    with scramble set, the format, shift and line count are random in every
    cycle without a start."""

    def idle_fields():
        if scramble:
            scramble_fields(dut, draw)

    await FallingEdge(dut.clk)
    idle_fields()
    idle = 2
    for fmt, shift, lines in cbs:
        together = idle > 1 and draw.random() < together_rate
        dut.pack_start.value = 1
        dut.pack_fmt.value = fmt
        dut.pack_shift.value = shift
        dut.pack_line_valid.value = 0
        dut.pack_line_last.value = 0
        if unpack:
            dut.unpack_start.value = 1
            dut.unpack_fmt.value = fmt
            dut.unpack_shift.value = shift
            dut.unpack_lines.value = len(lines)
        for index, values in enumerate(lines):
            if not (index == 0 and together):
                await FallingEdge(dut.clk)
                dut.pack_start.value = 0
                dut.unpack_start.value = 0
                idle_fields()
                while draw.random() < gap_rate:
                    dut.pack_line_valid.value = 0
                    await FallingEdge(dut.clk)
                    idle_fields()
            dut.pack_line_valid.value = 1
            dut.pack_line_last.value = int(index == len(lines) - 1)
            dut.pack_line.value = ref.line_word(values)
        await FallingEdge(dut.clk)
        dut.pack_start.value = 0
        dut.unpack_start.value = 0
        dut.pack_line_valid.value = 0
        dut.pack_line_last.value = 0
        idle_fields()
        idle = 1
        for _ in range(draw.randint(0, 2)):
            await FallingEdge(dut.clk)
            idle_fields()
            idle += 1
    for _ in range(PACK_LATENCY + 3):
        await FallingEdge(dut.clk)
        idle_fields()


def check_pack(monitor, cbs):
    """Beats, last flags and beat times of every CB against the reference.

    A CB's last beats can leave after the next start, so beats are given to
    the CBs in order by the reference's count, and their times and last
    flags are checked."""
    lines_by_cb = split_by_starts(monitor.lines_in, monitor.pack_starts)
    assert len(lines_by_cb) == len(cbs), "start count differs from the CBs driven"
    counts = [ref.beat_count(len(lines), ref.FORMAT_BITS[fmt]) for fmt, _, lines in cbs]
    assert len(monitor.beats_out) == sum(counts), \
        f"{len(monitor.beats_out)} beats in all, expected {sum(counts)}"
    beats_by_cb = []
    for count in counts:
        taken = sum(len(group) for group in beats_by_cb)
        beats_by_cb.append(monitor.beats_out[taken:taken + count])
    for number, ((fmt, shift, lines), seen_lines, seen_beats) in enumerate(
            zip(cbs, lines_by_cb, beats_by_cb)):
        bits = ref.FORMAT_BITS[fmt]
        label = f"CB {number} ({bits} bits, shift {shift}, {len(lines)} lines)"
        expected = ref.pack(lines, bits, shift)
        assert len(seen_lines) == len(lines), f"{label}: lines taken {len(seen_lines)}"
        assert len(seen_beats) == len(expected) == ref.beat_count(len(lines), bits), \
            f"{label}: {len(seen_beats)} beats, expected {len(expected)}"
        previous = None
        for beat, ((cycle, data, last), want) in enumerate(zip(seen_beats, expected)):
            assert data == want, f"{label}: beat {beat} is {data:064x}, expected {want:064x}"
            assert last == int(beat == len(expected) - 1), f"{label}: beat_last wrong on beat {beat}"
            line = ref.completing_line(beat, len(lines), bits)
            due = seen_lines[line][0] + PACK_LATENCY + int(line == previous)
            assert cycle == due, f"{label}: beat {beat} at cycle {cycle}, expected {due}"
            previous = line


@cocotb.test()
async def pack_codes(dut):
    """Every value at each format and shift packs as the specification says."""
    monitor = await bench(dut, 40_000)
    draw = rng(1)
    cbs = []
    for fmt in FORMATS:
        for shift in SHIFTS:
            cbs.append((fmt, shift, all_values_lines(draw, draw.choice((1, 3, 5)))))
    await drive_pack(dut, cbs, draw, gap_rate=0.3)
    check_pack(monitor, cbs)
    monitor.stop()


@cocotb.test()
async def pack_line_counts(dut):
    """Small and odd line counts, up to 792, in mixed formats back to back."""
    monitor = await bench(dut, 200_000)
    draw = rng(2)
    counts = [1, 2, 3, 4, 5, 6, 7, 9, 17, 33, MAX_LINES] + [draw.randint(1, MAX_LINES) for _ in range(3)]
    cbs = [(fmt, draw.choice(SHIFTS), random_lines(draw, count))
           for count in counts for fmt in FORMATS]
    draw.shuffle(cbs)
    await drive_pack(dut, cbs, draw, gap_rate=0.2, together_rate=0.3)
    check_pack(monitor, cbs)
    monitor.stop()


@cocotb.test()
async def pack_full_rate(dut):
    """One line per cycle, with the next start in the cycle after each last line.

    At 8 bits every line leaves as its own beat one latency later."""
    monitor = await bench(dut, 40_000)
    draw = rng(3)
    cbs = [(fmt, draw.choice(SHIFTS), random_lines(draw, count))
           for fmt in (0, 1, 2, 0, 2, 1) for count in (1, 2, 3, 4, 5, 8, 51)]
    await drive_pack(dut, cbs, draw, gap_rate=0.0)
    check_pack(monitor, cbs)
    monitor.stop()


@cocotb.test()
async def pack_fields_only_at_start(dut):
    """Format and shift are taken with start alone, and hold random values,
    the rejected format included, in every other cycle."""
    monitor = await bench(dut, 40_000)
    draw = rng(4)
    cbs = [(fmt, shift, random_lines(draw, count))
           for fmt in FORMATS for shift in (0, 3) for count in (1, 2, 3, 5, 33)]
    draw.shuffle(cbs)
    await drive_pack(dut, cbs, draw, gap_rate=0.2, together_rate=0.3, scramble=True)
    check_pack(monitor, cbs)
    monitor.stop()


# =============================================================================
# Unpacker
# =============================================================================


async def feed_beats(dut, beats, draw, gap_rate):
    """Beats in order, AXI style: valid stays up until the beat is taken."""
    pending = None
    index = 0
    while index < len(beats):
        await FallingEdge(dut.clk)
        if pending is None and draw.random() >= gap_rate:
            pending = beats[index]
        dut.unpack_beat_valid.value = int(pending is not None)
        if pending is not None:
            dut.unpack_beat_data.value = pending
        await RisingEdge(dut.clk)
        if pending is not None and int(dut.unpack_beat_ready.value):
            pending = None
            index += 1
    await FallingEdge(dut.clk)
    dut.unpack_beat_valid.value = 0


async def start_unpack(dut, monitor, cbs, draw, wait_rate, scramble=False):
    """A start per CB, each once the previous CB's lines are all out. With
    scramble set, the format, shift and line count are random in every cycle
    without a start."""

    def idle_fields():
        if scramble:
            scramble_fields(dut, draw)

    total = 0
    for fmt, shift, count, _ in cbs:
        await FallingEdge(dut.clk)
        idle_fields()
        while draw.random() < wait_rate:
            await FallingEdge(dut.clk)
            idle_fields()
        dut.unpack_start.value = 1
        dut.unpack_fmt.value = fmt
        dut.unpack_shift.value = shift
        dut.unpack_lines.value = count
        await FallingEdge(dut.clk)
        dut.unpack_start.value = 0
        idle_fields()
        total += count
        while len(monitor.lines_out) < total:
            await FallingEdge(dut.clk)
            idle_fields()


def unpack_cases(draw, cbs_lines):
    """(fmt, shift, count, beats) per CB, with random bytes past the last line."""
    cases = []
    for fmt, shift, lines in cbs_lines:
        bits = ref.FORMAT_BITS[fmt]
        cases.append((fmt, shift, len(lines), ref.pack(lines, bits, shift, pad=draw)))
    return cases


def check_unpack(monitor, cases, full_rate=False):
    lines_by_cb = split_by_starts(monitor.lines_out, monitor.unpack_starts)
    beats_by_cb = split_by_starts([(cycle,) for cycle in monitor.beats_in], monitor.unpack_starts)
    assert len(lines_by_cb) == len(cases), "start count differs from the CBs driven"
    for number, ((fmt, shift, count, beats), seen_lines, seen_beats) in enumerate(
            zip(cases, lines_by_cb, beats_by_cb)):
        bits = ref.FORMAT_BITS[fmt]
        label = f"CB {number} ({bits} bits, shift {shift}, {count} lines)"
        expected = ref.unpack(beats, count, bits, shift)
        assert len(seen_beats) == ref.beat_count(count, bits), \
            f"{label}: {len(seen_beats)} beats taken, expected {ref.beat_count(count, bits)}"
        assert len(seen_lines) == count, f"{label}: {len(seen_lines)} lines out"
        for index, ((_, values, last), want) in enumerate(zip(seen_lines, expected)):
            assert values == want, f"{label}: line {index} is {values}, expected {want}"
            assert last == int(index == count - 1), f"{label}: line_last wrong on line {index}"
        if full_rate:
            first = seen_beats[0][0]
            cycles = [cycle for cycle, _, _ in seen_lines]
            assert cycles == list(range(first + UNPACK_LATENCY, first + UNPACK_LATENCY + count)), \
                f"{label}: lines not one per cycle from the first beat"
            # R rate: every beat at 8 bits, one beat per two lines at 4 bits
            # and three beats per four lines at 6 bits. The second beat is
            # taken while the first is split, so the rate holds from there.
            taken = [cycle for (cycle,) in seen_beats]
            step, span = {8: (1, 1), 4: (1, 2), 6: (3, 4)}[bits]
            first_steady = 0 if bits == 8 else 1
            for index in range(first_steady, len(taken) - step):
                assert taken[index + step] - taken[index] == span, \
                    f"{label}: beats {index} and {index + step} taken {taken[index + step] - taken[index]} cycles apart"


async def run_unpack(dut, monitor, cases, draw, gap_rate, wait_rate, scramble=False):
    beats = [beat for _, _, _, cb_beats in cases for beat in cb_beats]
    feeder = cocotb.start_soon(feed_beats(dut, beats, draw, gap_rate))
    await start_unpack(dut, monitor, cases, draw, wait_rate, scramble=scramble)
    await feeder
    for _ in range(8):
        await FallingEdge(dut.clk)


@cocotb.test()
async def unpack_codes(dut):
    """Every code at each format and shift reads back as the specification says."""
    monitor = await bench(dut, 40_000)
    draw = rng(11)
    cbs = [(fmt, shift, all_values_lines(draw, draw.choice((1, 3, 5))))
           for fmt in FORMATS for shift in SHIFTS]
    cases = unpack_cases(draw, cbs)

    # One-line CBs of the most negative field, which the packer never writes
    for fmt in (1, 2):
        bits = ref.FORMAT_BITS[fmt]
        line = 0
        for lane in range(ref.LANES):
            line |= (1 << (bits - 1)) << (bits * lane)
        for shift in SHIFTS:
            pad = draw.getrandbits(8 * ref.BEAT_BYTES) & ~((1 << (ref.LANES * bits)) - 1)
            cases.append((fmt, shift, 1, [line | pad]))
    draw.shuffle(cases)

    await run_unpack(dut, monitor, cases, draw, gap_rate=0.3, wait_rate=0.3)
    check_unpack(monitor, cases)
    monitor.stop()


@cocotb.test()
async def unpack_line_counts(dut):
    """Small and odd line counts, up to 792, with random R gaps and beats of
    the next CB offered before its start."""
    monitor = await bench(dut, 200_000)
    draw = rng(12)
    counts = [1, 2, 3, 4, 5, 6, 7, 9, 17, 33, MAX_LINES] + [draw.randint(1, MAX_LINES) for _ in range(3)]
    cbs = [(fmt, draw.choice(SHIFTS), random_lines(draw, count))
           for count in counts for fmt in FORMATS]
    draw.shuffle(cbs)
    cases = unpack_cases(draw, cbs)
    await run_unpack(dut, monitor, cases, draw, gap_rate=0.25, wait_rate=0.5)
    check_unpack(monitor, cases)
    monitor.stop()


@cocotb.test()
async def unpack_full_rate(dut):
    """With R always valid, lines leave one per cycle: one beat per line at 8
    bits, one per two lines at 4 bits and three per four lines at 6 bits."""
    monitor = await bench(dut, 40_000)
    draw = rng(13)
    cbs = [(fmt, draw.choice(SHIFTS), random_lines(draw, count))
           for fmt in FORMATS for count in (1, 2, 3, 4, 5, 12, MAX_LINES)]
    cases = unpack_cases(draw, cbs)
    await run_unpack(dut, monitor, cases, draw, gap_rate=0.0, wait_rate=0.0)
    check_unpack(monitor, cases, full_rate=True)
    monitor.stop()


@cocotb.test()
async def unpack_fields_only_at_start(dut):
    """Format, shift and line count are taken with start alone, and hold
    random values, the rejected format included, in every other cycle."""
    monitor = await bench(dut, 100_000)
    draw = rng(14)
    cbs = [(fmt, shift, random_lines(draw, count))
           for fmt in FORMATS for shift in (0, 3) for count in (1, 2, 3, 5, 33)]
    draw.shuffle(cbs)
    cases = unpack_cases(draw, cbs)
    await run_unpack(dut, monitor, cases, draw, gap_rate=0.25, wait_rate=0.3, scramble=True)
    check_unpack(monitor, cases)
    monitor.stop()


# =============================================================================
# Packer into unpacker
# =============================================================================


@cocotb.test()
async def round_trip(dut):
    """Lines packed, stored and unpacked read back as read-back(code(v))."""
    monitor = await bench(dut, 100_000)
    draw = rng(21)
    dut.loop.value = 1
    cbs = []
    for fmt in FORMATS:
        for shift in SHIFTS:
            cbs.append((fmt, shift, all_values_lines(draw, draw.randint(0, 9))))
    cbs += [(fmt, draw.choice(SHIFTS), random_lines(draw, count))
            for count in (1, 2, 3, 5, 130, MAX_LINES) for fmt in FORMATS]
    draw.shuffle(cbs)
    total = 0
    for fmt, shift, lines in cbs:
        await drive_pack(dut, [(fmt, shift, lines)], draw, gap_rate=draw.choice((0.0, 0.3)),
                         unpack=True)
        total += len(lines)
        while len(monitor.lines_out) < total:
            await FallingEdge(dut.clk)
    assert not monitor.overflows, f"loop FIFO overflowed at cycles {monitor.overflows[:4]}"
    lines_by_cb = split_by_starts(monitor.lines_out, monitor.unpack_starts)
    for number, ((fmt, shift, lines), seen) in enumerate(zip(cbs, lines_by_cb)):
        bits = ref.FORMAT_BITS[fmt]
        label = f"CB {number} ({bits} bits, shift {shift}, {len(lines)} lines)"
        assert len(seen) == len(lines), f"{label}: {len(seen)} lines out"
        for index, ((_, values, last), sent) in enumerate(zip(seen, lines)):
            assert values == ref.round_trip(sent, bits, shift), f"{label}: line {index} differs"
            assert last == int(index == len(lines) - 1), f"{label}: line_last wrong on line {index}"
    monitor.stop()
