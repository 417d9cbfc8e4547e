# =============================================================================
# harq_capture.py : soft-buffer write-back capture, job by job
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model.ratematch import beat_strobe, bursts, cb_address, writeback_length

PREFETCH_ID = 1
WRITEBACK_ID = 2
BEAT = 32
FULL_STROBE = (1 << BEAT) - 1
STROBE_REPORTS = 4


@dataclass
class Burst:
    address: int
    beats: list = field(default_factory=list)      # (data bytes, strobe)
    length: int = 0
    cycle: int = 0


@dataclass
class JobImage:
    """What one job wrote back, attributed from the bursts on its context."""
    job: object
    expected: list                                  # (address, beats) from the model
    ends: list = field(default_factory=list)        # end of its CB's lines, per expected burst
    seen: list = field(default_factory=list)        # Burst
    data: dict = field(default_factory=dict)        # address -> byte, strobed bytes only

    @property
    def complete(self):
        return len(self.seen) >= len(self.expected)


class HarqCapture:
    """Every write burst of ID 2 and read burst of ID 1 on the AXI4 master port.

    AW handshakes are queued by ID and W beats go to the oldest burst whose
    data is not complete, because the block sends W in AW order. Bursts are
    attributed to jobs later, by the soft-buffer region they hit and by order
    within it: a job on a context starts filling only after every earlier job
    on that context has had its write-back answered, so their bursts never
    interleave.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.bursts = []
        self.reads = []
        self.other_ids = 0
        self.waiting = deque()
        self.task = None

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.waiting.clear()
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) \
                    and int(dut.m_axi_arid.value) == PREFETCH_ID:
                self.reads.append(Burst(int(dut.m_axi_araddr.value),
                                        length=int(dut.m_axi_arlen.value) + 1, cycle=self.cycle))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                awid = int(dut.m_axi_awid.value)
                burst = Burst(int(dut.m_axi_awaddr.value), length=int(dut.m_axi_awlen.value) + 1,
                              cycle=self.cycle)
                self.waiting.append((awid, burst))
                if awid == WRITEBACK_ID:
                    self.bursts.append(burst)
                else:
                    self.other_ids += 1
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                assert self.waiting, f"cycle {self.cycle}: W beat before its AW"
                awid, burst = self.waiting[0]
                data = int(dut.m_axi_wdata.value).to_bytes(BEAT, "little")
                burst.beats.append((data, int(dut.m_axi_wstrb.value)))
                last = bool(int(dut.m_axi_wlast.value))
                if last != (len(burst.beats) == burst.length):
                    raise AssertionError(f"cycle {self.cycle}: WLAST on beat {len(burst.beats)} "
                                         f"of a {burst.length}-beat burst (ID {awid})")
                if last:
                    self.waiting.popleft()

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def clear(self):
        self.bursts.clear()
        self.reads.clear()

    # Attribution
    @staticmethod
    def expected_writeback(job):
        """(address, beats, end) of a job's write-back bursts, CB by CB in address order.

        end is the address just past the CB's line K - 1. A beat carries
        strobes for exactly its bytes below end, so only a CB's last beat can
        be partial, and only below 8 bits.
        """
        result = job.result
        params = result.params
        if params.param_err:
            return []
        out = []
        length = writeback_length(params, params.hw_new)
        for cb in result.cbs:
            if cb.skipped:
                continue
            base = cb_address(params, cb.cb)
            out += [(address, beats, base + length) for address, beats in bursts(base, length)]
        return out

    @classmethod
    def expected_bursts(cls, job):
        """(address, beats) of a job's write-back, CB by CB in address order."""
        return [(address, beats) for address, beats, _ in cls.expected_writeback(job)]

    @staticmethod
    def expected_reads(job):
        """(address, beats) of a job's prefetch: columns 2 to hw_old of a combined retransmission."""
        result = job.result
        params = result.params
        if params.param_err or result.as_new:
            return []
        out = []
        for cb in result.cbs:
            if cb.skipped or cb.read_error:
                continue
            out += bursts(cb_address(params, cb.cb), writeback_length(params, params.hw_old))
        return out

    def check_reads(self, jobs):
        """Prefetch bursts against each job's expected reads, by region and order."""
        errors = []
        queues, regions = {}, {}
        for job in sorted(jobs, key=lambda j: j.number):
            params = job.result.params
            if params.param_err:
                continue
            start = job.desc.softbuf_addr
            regions[start] = max(regions.get(start, start), start + params.c * params.cb_stride)
            queues.setdefault(start, deque()).append([job, self.expected_reads(job), 0])
        for burst in self.reads:
            home = next((start for start, end in regions.items() if start <= burst.address < end), None)
            if home is None:
                errors.append(f"prefetch at {burst.address:#x} (cycle {burst.cycle}) hits no job's "
                              f"soft buffer")
                continue
            queue = queues[home]
            while queue and queue[0][2] >= len(queue[0][1]):
                queue.popleft()
            if not queue:
                errors.append(f"prefetch at {burst.address:#x} (cycle {burst.cycle}) by no job "
                              f"that combines a stored buffer")
                continue
            job, expected, seen = queue[0]
            if (burst.address, burst.length) != expected[seen]:
                errors.append(f"job {job.number}: prefetch burst {seen} at {burst.address:#x} "
                              f"x{burst.length}, expected {expected[seen][0]:#x} x{expected[seen][1]}")
            queue[0][2] += 1
        for queue in queues.values():
            for job, expected, seen in queue:
                if seen < len(expected):
                    errors.append(f"job {job.number} ({job.name}): {seen} of {len(expected)} "
                                  f"prefetch bursts seen")
        return errors

    def attribute(self, jobs):
        """JobImage per job, and errors for bursts that fit no job."""
        errors = []
        images = {}
        queues = {}
        regions = {}
        for job in sorted(jobs, key=lambda j: j.number):
            expected = self.expected_writeback(job)
            if not expected:
                continue
            image = JobImage(job, [(address, beats) for address, beats, _ in expected],
                             [end for _, _, end in expected])
            images[job.number] = image
            params = job.result.params
            start = job.desc.softbuf_addr
            end = start + params.c * params.cb_stride
            queues.setdefault(start, deque()).append(image)
            regions[start] = max(regions.get(start, start), end)
        for burst in self.bursts:
            home = next((start for start, end in regions.items() if start <= burst.address < end), None)
            if home is None:
                errors.append(f"write-back burst at {burst.address:#x} (cycle {burst.cycle}) "
                              f"hits no job's soft buffer")
                continue
            queue = queues[home]
            while queue and queue[0].complete:
                queue.popleft()
            if not queue:
                errors.append(f"write-back burst at {burst.address:#x} (cycle {burst.cycle}) "
                              f"after every job on its soft buffer finished writing")
                continue
            image = queue[0]
            index = len(image.seen)
            want = image.expected[index]
            if (burst.address, burst.length) != want:
                errors.append(f"job {image.job.number}: write-back burst {index} at "
                              f"{burst.address:#x} x{burst.length}, expected {want[0]:#x} x{want[1]}")
            image.seen.append(burst)
            errors += self.strobe_errors(image.job, burst, image.ends[index])
            for beat, (data, strobe) in enumerate(burst.beats):
                base = burst.address + beat * BEAT
                for lane in range(BEAT):
                    if strobe >> lane & 1:
                        image.data[base + lane] = data[lane]
        return images, errors

    @staticmethod
    def strobe_errors(job, burst, end):
        """Beats of a write-back burst whose strobes are not exactly their bytes below end."""
        errors = []
        for beat, (_, strobe) in enumerate(burst.beats):
            address = burst.address + beat * BEAT
            want = beat_strobe(address, end)
            if strobe == want:
                continue
            if len(errors) == STROBE_REPORTS:
                errors.append(f"job {job.number}: more write-back beats with wrong strobes")
                break
            errors.append(f"job {job.number}: write-back beat at {address:#x} has strobes "
                          f"{strobe:#010x}, expected {want:#010x} (lines end at {end:#x})")
        return errors

    # Comparison
    def check(self, jobs):
        """Each job's prefetch, and its written-back bytes against the model's buffer after that job."""
        images, errors = self.attribute(jobs)
        errors += self.check_reads(jobs)
        for number in sorted(images):
            image = images[number]
            job = image.job
            label = f"job {number} ({job.name})"
            if not image.complete:
                errors.append(f"{label}: {len(image.seen)} of {len(image.expected)} write-back "
                              f"bursts seen")
                continue
            for address, want in job.result.softbuf_writes:
                seen = bytes(image.data.get(address + n, 0) for n in range(len(want)))
                missing = [n for n in range(len(want)) if address + n not in image.data]
                if missing:
                    errors.append(f"{label}: soft buffer at {address:#x} byte {missing[0]} "
                                  f"not written ({len(missing)} bytes without strobe)")
                    break
                if seen != want:
                    first = next(n for n in range(len(want)) if seen[n] != want[n])
                    line, byte = divmod(first, 4 * job.result.params.sb_bits)
                    errors.append(f"{label}: soft buffer at {address:#x} differs from line {line} "
                                  f"byte {byte}: expected {want[first:first + 8].hex()}, "
                                  f"seen {seen[first:first + 8].hex()}")
                    break
        return errors
