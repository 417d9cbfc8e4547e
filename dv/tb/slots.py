# =============================================================================
# slots.py : job-slot table and flat valid/ready streams
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

SLOTS = 8


def job_tag(number):
    """Tag of the job fetched as number n after reset: slot n mod 8, lap bit on top."""
    return (number % SLOTS) | ((number // SLOTS) & 1) << 3


class SlotTable:
    """Drives the slot table that job control would own.

    Job n sits in slot n mod 8 with lap bit (n / 8) mod 2. A slot is loaded,
    marked ready, and freed by the test when the unit has finished with it.
    """

    def __init__(self, dut, write="slot_write", index="slot_index", param="slot_param",
                 ready="slot_ready", lap="slot_lap", abort="slot_abort"):
        self.dut = dut
        self.write = getattr(dut, write)
        self.index = getattr(dut, index)
        self.param = getattr(dut, param)
        self.ready_bits = getattr(dut, ready)
        self.lap_bits = getattr(dut, lap)
        self.abort_bits = getattr(dut, abort)
        self.ready = 0
        self.lap = 0
        self.abort = 0

    def idle(self):
        self.write.value = 0
        self.index.value = 0
        self.param.value = 0
        self.reset()

    def reset(self):
        self.ready = self.lap = self.abort = 0
        self._drive()

    def _drive(self):
        self.ready_bits.value = self.ready
        self.lap_bits.value = self.lap
        self.abort_bits.value = self.abort

    async def load(self, number, word):
        """Write a packed job_param_t for job n and mark its slot ready."""
        slot = number % SLOTS
        assert not self.ready >> slot & 1, f"slot {slot} still busy"
        await FallingEdge(self.dut.clk)
        self.write.value = 1
        self.index.value = slot
        self.param.value = word
        await FallingEdge(self.dut.clk)
        self.write.value = 0
        self.ready |= 1 << slot
        self.abort &= ~(1 << slot)
        if (number // SLOTS) & 1:
            self.lap |= 1 << slot
        else:
            self.lap &= ~(1 << slot)
        self._drive()

    def free(self, number):
        self.ready &= ~(1 << (number % SLOTS))
        self._drive()

    def mark_abort(self, number):
        self.abort |= 1 << (number % SLOTS)
        self._drive()

    def busy(self, number):
        return bool(self.ready >> (number % SLOTS) & 1)


class FlatSource:
    """Offers beats on a valid/ready port of separate field signals.

    Fields are set at the falling edge and the beat counts as taken when ready
    is high in the read-only phase that follows, that is at the next rising edge.
    """

    def __init__(self, dut, valid, ready, fields, draw, gap=0.0):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, signal) for name, signal in fields.items()}
        self.draw = draw
        self.gap = gap
        self.sent = 0

    def idle(self):
        self.valid.value = 0
        for signal in self.fields.values():
            signal.value = 0

    async def send(self, beats):
        for beat in beats:
            await FallingEdge(self.dut.clk)
            while self.draw.random() < self.gap:
                self.valid.value = 0
                await FallingEdge(self.dut.clk)
            for name, value in beat.items():
                self.fields[name].value = value
            self.valid.value = 1
            await ReadOnly()
            while not int(self.ready.value):
                await FallingEdge(self.dut.clk)
                await ReadOnly()
            self.sent += 1
        await FallingEdge(self.dut.clk)
        self.valid.value = 0


class FlatSink:
    """Takes beats from a valid/ready port with random ready, into a list."""

    def __init__(self, dut, valid, ready, fields, draw, stall=0.0):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, signal) for name, signal in fields.items()}
        self.draw = draw
        self.stall = stall
        self.beats = []
        self.task = None

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            ready = self.draw.random() >= self.stall
            self.ready.value = int(ready)
            await ReadOnly()
            if ready and int(self.valid.value):
                self.beats.append({name: int(s.value) for name, s in self.fields.items()})

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.ready.value = 0
