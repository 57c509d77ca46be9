# ============================================================================
# level_bench.py
# Cycle driver and checker around one heap level
# ============================================================================

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from level_model import TIME_MASK, Geometry, LevelModel, Update


class LevelBench:
    """Drives one message and one prefetch read per cycle and checks every
    output against the model in the cycle it is due."""

    def __init__(self, dut):
        self.dut = dut
        level = int(dut.LEVEL.value)
        self.g = Geometry.from_widths(len(dut.child_upd), len(dut.root_rd_row),
                                      len(dut.root_rd_data), level)
        self.model = LevelModel(self.g)
        self.cycle = 0
        self.now = 0
        self.now_step = 1
        self.expected = deque()
        self.reads = deque()
        self.row_touched = {}
        self.sent = 0
        self.received = 0
        self.markers_in = 0
        self.markers_out = 0
        self.reads_served = 0
        self.reads_in_flight = 0
        self.reads_refused = 0
        self.in_reset = False
        dut._log.info("D=%d LEVELS=%d LEVEL=%d latency %d", self.g.d, self.g.levels,
                      self.g.level, self.g.latency)

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self._idle_inputs()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        await self.reset()

    def _idle_inputs(self):
        self.dut.child_upd_valid.value = 0
        self.dut.child_upd.value = 0
        self.dut.root_rd_valid.value = 0
        self.dut.root_rd_row.value = 0
        self.dut.now.value = self.now

    async def reset(self, cycles=2):
        """Reset, then wait for the initialization walk."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.expected.clear()
        self.reads.clear()
        self.row_touched.clear()
        self.model.reset()
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        self.in_reset = False
        waited = 0
        while not int(self.dut.init_done.value):
            await self.step()
            waited += 1
            assert waited <= self.g.rows + 4, "initialization walk too long"

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    async def step(self, msg=None, read=None):
        """Run one cycle with an optional message and prefetch read."""
        await FallingEdge(self.dut.clk)
        self._check_outputs()
        self._drive(msg, read)
        self.cycle += 1

    def _check_outputs(self):
        dut = self.dut
        while self.expected and self.expected[0][0] < self.cycle:
            due, exp = self.expected.popleft()
            raise AssertionError(f"cycle {self.cycle}: message due in cycle {due} missing: {exp}")
        if int(dut.parent_upd_valid.value):
            assert dut.parent_upd.value.is_resolvable, f"cycle {self.cycle}: message unknown"
            got = Update.unpack(int(dut.parent_upd.value), self.g)
            assert self.expected, f"cycle {self.cycle}: unexpected message {got}"
            due, exp = self.expected.popleft()
            assert due == self.cycle, f"cycle {self.cycle}: message due in cycle {due}: {got}"
            assert exp.same(got), f"cycle {self.cycle}: expected {exp}, got {got}"
            self.received += 1
            self.markers_out += got.pop + got.gate
        while self.reads and self.reads[0][0] < self.cycle:
            due, row, _, _ = self.reads.popleft()
            raise AssertionError(f"cycle {self.cycle}: read of row {row} due in {due} missing")
        if int(dut.root_rd_ack.value):
            assert self.reads, f"cycle {self.cycle}: unexpected read answer"
            due, row, exact, entries = self.reads.popleft()
            assert due == self.cycle, f"cycle {self.cycle}: read answer due in {due}"
            assert dut.root_rd_data.value.is_resolvable, f"cycle {self.cycle}: read data unknown"
            got = self._unpack_row(int(dut.root_rd_data.value))
            if exact:
                for pos, (e, o) in enumerate(zip(entries, got)):
                    if e[0] or o[0]:
                        assert e == o, f"row {row} position {pos}: expected {e}, got {o}"
            self.reads_served += 1

    def _unpack_row(self, value):
        width = 33 + self.g.slot_bits
        out = []
        for pos in range(self.g.d):
            bits = (value >> (pos * width)) & ((1 << width) - 1)
            slot = bits & ((1 << self.g.slot_bits) - 1)
            deadline = (bits >> self.g.slot_bits) & TIME_MASK
            valid = bits >> (self.g.slot_bits + 32)
            out.append((valid, deadline, slot) if valid else (0, 0, 0))
        return out

    def _drive(self, msg, read):
        dut = self.dut
        self.now = (self.now + self.now_step) & TIME_MASK
        dut.now.value = self.now
        if msg is not None and not self.in_reset:
            dut.child_upd_valid.value = 1
            dut.child_upd.value = msg.pack(self.g)
            out = self.model.apply(msg, self.now)
            if out is not None:
                self.expected.append((self.cycle + self.g.latency, out))
            self.sent += 1
            self.markers_in += msg.pop + msg.gate
            if msg.upd:
                self.row_touched[msg.node >> self.g.d_bits] = self.cycle
        else:
            dut.child_upd_valid.value = 0
        if read is not None and not self.in_reset:
            dut.root_rd_valid.value = 1
            dut.root_rd_row.value = read
            if msg is None or not msg.upd:
                # a read sees every update that entered before it, those
                # still in the pipeline included
                age = self.cycle - self.row_touched.get(read, -1000)
                self.reads_in_flight += int(age < self.g.latency)
                self.reads.append((self.cycle + 2, read, True, self.model.row_entries(read)))
            else:
                self.reads_refused += 1
        else:
            dut.root_rd_valid.value = 0

    # ------------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------------

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        """Idle until every expected message and read answer has arrived."""
        await self.idle(self.g.latency + 2)
        assert not self.expected and not self.reads

    def entry(self, node, deadline, valid=1, index=None, **markers):
        """An entry update of node with a deadline (absolute)."""
        if index is None:
            index = node % (1 << self.g.index_bits) if self.g.index_bits else 0
        slot = (node << self.g.index_bits) | index
        return Update(upd=1, node=node, valid=valid, deadline=deadline & TIME_MASK,
                      slot=slot if valid else 0, **markers)

    def marker(self, node, pop=0, gate=0, gate_id=0):
        return Update(upd=0, node=node, pop=pop, gate=gate, gate_id=gate_id)
