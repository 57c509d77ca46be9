# ============================================================================
# level_env.py
# Random stimulus, monitor and scoreboard around one heap level
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from pyuvm import uvm_env

from level_ref import (INVALID, TIME_MASK, LevelGeometry, LevelRef, Message, serial_key,
                       unpack_row)

MAX_LATENCY = 40
READ_LATENCY_MAX = 16

# ----------------------------------------------------------------------------
# Coverage of input messages
# ----------------------------------------------------------------------------

KIND_BINS = ["entry", "entry_pop", "entry_gate", "entry_both", "pop", "gate", "both"]
DISTANCE_BINS = ["entry_1", "entry_2", "entry_3_8", "row_1", "row_2", "row_3_8", "other"]
NEAR_BINS = ["entry_1", "entry_2", "row_1", "row_2"]
CHANGE_BINS = ["lowered", "raised", "same"]
COVERED = ["level.kind", "level.valid", "level.key_sign", "level.effect", "level.distance",
           "level.near_x_change", "level.tie", "level.now_crossed", "level.reset"]

# with a single row every message lands on the row of the one before it
ONE_ROW_HOLES = {"row_2", "row_3_8", "other"}


@CoverPoint("level.kind", xf=lambda s: s["kind"], bins=KIND_BINS)
@CoverPoint("level.valid", xf=lambda s: s["valid"], bins=[0, 1])
@CoverPoint("level.key_sign", xf=lambda s: s["sign"], bins=["past", "due", "ahead", "none"])
@CoverPoint("level.effect", xf=lambda s: s["effect"],
            bins=["lowered", "raised", "moved", "same", "marker_only"])
@CoverPoint("level.distance", xf=lambda s: s["distance"], bins=DISTANCE_BINS)
@CoverPoint("level.near", xf=lambda s: s["distance"], bins=NEAR_BINS)
@CoverPoint("level.change", xf=lambda s: s["effect"], bins=CHANGE_BINS)
@CoverCross("level.near_x_change", items=["level.near", "level.change"])
@CoverPoint("level.tie", xf=lambda s: s["tie"], bins=[True])
@CoverPoint("level.now_crossed", xf=lambda s: s["crossed"], bins=["zero", "half"])
def sample_message(s):
    pass


@CoverPoint("level.reset", xf=lambda busy: busy, bins=[True])
def sample_reset(busy):
    pass


def coverage_holes(rows):
    impossible = ONE_ROW_HOLES if rows == 1 else set()
    holes = []
    for name in COVERED:
        item = coverage_db[name]
        missing = [b for b, hits in item.detailed_coverage.items()
                   if hits < 1 and not ({b} if isinstance(b, str) else set(b)) & impossible]
        if missing:
            holes.append(f"{name}: {missing}")
    return holes


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class LevelBench:
    """Drives updates on the falling edge and checks the forwarded messages
    against the model, in order and within MAX_LATENCY cycles."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.g = LevelGeometry.from_ports(dut)
        self.model = LevelRef(self.g)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.now = (1 << 32) - 3000
        self.crossed = None
        self.expected = deque()
        self.reads = deque()
        self.history = deque(maxlen=8)
        self.in_reset = False
        self.reset_cycles = 0
        self.gate_id = 0
        self.hidden = []
        self.sent = 0
        self.forwarded = 0
        self.limit = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self._idle()
        self.dut.rst_n.value = 0
        self.in_reset = True
        await self.reset(3)

    def _idle(self):
        self.dut.child_upd_valid.value = 0
        self.dut.child_upd.value = 0
        self.dut.root_rd_valid.value = 0
        self.dut.root_rd_row.value = 0
        self.dut.now.value = self.now

    # ------------------------------------------------------------------------
    # One cycle: sample what the last edge produced, then drive the next
    # ------------------------------------------------------------------------

    async def step(self, message=None, read=None, now_step=0):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.limit == 0 or self.cycle < self.limit, f"watchdog: {self.cycle} cycles"
        self._monitor()
        before = self.now
        self.now = (self.now + now_step) & TIME_MASK
        if self.now < before:
            self.crossed = "zero"
        elif before >> 31 != self.now >> 31:
            self.crossed = "half"
        self.dut.now.value = self.now
        self._drive(message, read)

    def _monitor(self):
        dut = self.dut
        if self.in_reset:
            self.reset_cycles += 1
            if self.reset_cycles > 1:
                assert not int(dut.parent_upd_valid.value), "message forwarded in reset"
                assert not int(dut.root_rd_ack.value), "read answered in reset"
            return
        if self.expected:
            assert self.cycle - self.expected[0][0] <= MAX_LATENCY, \
                f"cycle {self.cycle}: message {self.expected[0][1]} not forwarded " \
                f"{MAX_LATENCY} cycles after its input"
        if int(dut.parent_upd_valid.value):
            assert dut.parent_upd.value.is_resolvable, f"cycle {self.cycle}: message has X"
            seen = Message.unpack(int(dut.parent_upd.value), self.g)
            assert self.expected, f"cycle {self.cycle}: unexpected message {seen}"
            _, want, source = self.expected.popleft()
            where = f"cycle {self.cycle}, input {source}"
            assert seen.upd == want.upd, f"{where}: expected {want}, seen {seen}"
            assert seen.node == want.node, f"{where}: node {seen.node}, expected {want.node}"
            assert seen.markers() == want.markers(), f"{where}: expected {want}, seen {seen}"
            if want.upd:
                assert seen.minimum == want.minimum, f"{where}: expected {want}, seen {seen}"
            self.forwarded += 1
        if self.reads:
            assert self.cycle - self.reads[0][0] <= READ_LATENCY_MAX, \
                f"cycle {self.cycle}: read of row {self.reads[0][1]} not answered"
        if int(dut.root_rd_ack.value):
            assert self.reads, f"cycle {self.cycle}: read answer without a read"
            _, row = self.reads.popleft()
            assert dut.root_rd_data.value.is_resolvable, f"cycle {self.cycle}: row data has X"
            seen = unpack_row(int(dut.root_rd_data.value), self.g)
            want = self.model.row(row)
            assert seen == want, f"row {row}: entries {seen}, expected {want}"

    def _drive(self, message, read):
        dut = self.dut
        if message is None or self.in_reset:
            dut.child_upd_valid.value = 0
        else:
            dut.child_upd_valid.value = 1
            dut.child_upd.value = message.pack(self.g)
            forward = self.model.apply(message, self.now)
            if forward is not None:
                self.expected.append((self.cycle, forward, message))
            self.sent += 1
        if read is None or self.in_reset:
            dut.root_rd_valid.value = 0
        else:
            dut.root_rd_valid.value = 1
            dut.root_rd_row.value = read
            self.reads.append((self.cycle, read))

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------

    async def reset(self, cycles):
        """Assert reset for some cycles, then wait for the walk and send in
        the first cycle that shows init_done."""
        busy = bool(self.expected)
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.dut.child_upd_valid.value = 0
        self.dut.root_rd_valid.value = 0
        for _ in range(cycles):
            await self.step()
        self.expected.clear()
        self.reads.clear()
        self.history.clear()
        self.model.reset()
        self.dut.rst_n.value = 1
        self.in_reset = False
        waited = 0
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self._monitor()
            if int(self.dut.init_done.value):
                break
            waited += 1
            assert waited < self.g.rows + 64, "initialization walk did not end"
        self.hidden = []
        sample_reset(busy)

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def slot_of(self, node):
        return node * self.g.subtree + self.rng.randrange(self.g.subtree)

    def pick_deadline(self, row):
        rng = self.rng
        entries = [e for e in self.model.row(row) if e[0]]
        choice = rng.random()
        if entries and choice < 0.25:
            return rng.choice(entries)[1], True
        if choice < 0.3:
            return self.now, False
        if choice < 0.6:
            return (self.now + rng.randint(-40, 40)) & TIME_MASK, False
        if choice < 0.85:
            return (self.now + rng.randint(0, 1 << 30)) & TIME_MASK, False
        return (self.now - rng.randint(0, 1 << 29)) & TIME_MASK, False

    def hide_or_restore(self, knobs):
        """The update of an EXPIRE that parks on a miss (the row winner made
        not valid, no marker), or of one that runs later (its block minimum
        given back, often unchanged, with the pop marker)."""
        rng = self.rng
        g = self.g
        if self.hidden and rng.random() < knobs.get("restore", 0.0):
            node, minimum = self.hidden.pop(rng.randrange(len(self.hidden)))
            message = Message(upd=1, node=node, pop=1, gate_id=rng.randrange(64))
            message.valid, message.deadline, message.slot = minimum
            if rng.random() < 0.4:
                message.deadline, _ = self.pick_deadline(node >> g.d_bits)
            return message
        if rng.random() < knobs.get("hide", 0.0):
            row = rng.choice(knobs["rows"])
            node = row * g.d + self.model.winner(row, self.now)
            minimum = self.model.row(row)[node & (g.d - 1)]
            if minimum[0] and all(item[0] != node for item in self.hidden):
                self.hidden.append((node, minimum))
            return Message(upd=1, node=node, gate_id=rng.randrange(64))
        return None

    def make_message(self, knobs):
        rng = self.rng
        g = self.g
        history = self.history
        special = self.hide_or_restore(knobs)
        if special is not None:
            self._sample(special, False)
            history.append(special.node)
            return special
        roll = rng.random()
        if history and roll < knobs["same_entry"]:
            node = history[-rng.choice([1, 1, 2]) if len(history) > 1 else -1]
        elif history and roll < knobs["same_entry"] + knobs["same_row"]:
            recent = history[-rng.randint(1, len(history))]
            node = (recent & ~(g.d - 1)) | rng.randrange(g.d)
        else:
            row = rng.choice(knobs["rows"])
            node = row * g.d + rng.randrange(g.d)
        row = node >> g.d_bits

        pop = int(rng.random() < knobs["pop"])
        gate = int(rng.random() < knobs["gate"])
        upd = 1
        if (pop or gate) and rng.random() < 0.4:
            upd = 0
        if gate:
            self.gate_id = (self.gate_id + 1) % 64

        message = Message(upd=upd, node=node, pop=pop, gate=gate,
                          gate_id=self.gate_id if gate else rng.randrange(64))
        tie = False
        if upd:
            if rng.random() < knobs["winner"]:
                node = row * g.d + self.model.winner(row, self.now)
                message.node = node
            if rng.random() >= knobs["invalid"]:
                message.valid = 1
                message.deadline, tie = self.pick_deadline(row)
                message.slot = self.slot_of(node)
        self._sample(message, tie)
        history.append(message.node)
        return message

    def _sample(self, message, tie):
        kind = {(1, 0, 0): "entry", (1, 1, 0): "entry_pop", (1, 0, 1): "entry_gate",
                (1, 1, 1): "entry_both", (0, 1, 0): "pop", (0, 0, 1): "gate",
                (0, 1, 1): "both"}[(message.upd, message.pop, message.gate)]
        distance = "other"
        same_row = None
        for back, node in enumerate(reversed(self.history), start=1):
            if node == message.node:
                distance = f"entry_{back if back <= 2 else '3_8'}"
                break
            if same_row is None and node >> self.g.d_bits == message.node >> self.g.d_bits:
                same_row = back
        else:
            if same_row is not None:
                distance = f"row_{same_row if same_row <= 2 else '3_8'}"
        effect = "marker_only"
        if message.upd:
            row = message.node >> self.g.d_bits
            before = self.model.row_minimum(row, self.now)
            entries = list(self.model.row(row))
            entries[message.node & (self.g.d - 1)] = message.minimum
            saved = self.model.rows.get(row)
            self.model.rows[row] = entries
            after = self.model.row_minimum(row, self.now)
            if saved is None:
                del self.model.rows[row]
            else:
                self.model.rows[row] = saved
            effect = "same" if after == before else "moved"
            if after != before and after[0] and before[0]:
                delta = serial_key(after[1], self.now) - serial_key(before[1], self.now)
                effect = "lowered" if delta < 0 else "raised" if delta > 0 else "moved"
            elif after != before:
                effect = "lowered" if after[0] else "raised"
        sign = "none"
        if message.upd and message.valid:
            key = serial_key(message.deadline, self.now)
            sign = "past" if key < 0 else "due" if key == 0 else "ahead"
        sample_message({"kind": kind, "valid": message.valid if message.upd else 0,
                        "sign": sign, "effect": effect, "distance": distance,
                        "tie": tie if message.upd and message.valid else None,
                        "crossed": self.crossed})

    # ------------------------------------------------------------------------
    # Traffic and quiescence
    # ------------------------------------------------------------------------

    async def traffic(self, count, knobs):
        rng = self.rng
        sent = 0
        while sent < count:
            now_step = rng.choice(knobs["now_steps"])
            if rng.random() < knobs["gap"]:
                await self.step(now_step=now_step)
                continue
            await self.step(self.make_message(knobs), now_step=now_step)
            sent += 1

    async def drain(self):
        waited = 0
        while self.expected or self.reads:
            await self.step()
            waited += 1
            assert waited <= MAX_LATENCY + READ_LATENCY_MAX, "drain did not end"
        for _ in range(MAX_LATENCY):
            await self.step()

    async def check_quiescent(self):
        """Read back every row the model holds, then rewrite each row's
        winning entry with its own value: a level whose stored minimum
        followed its row forwards nothing."""
        await self.drain()
        rows = sorted(self.model.rows)
        for row in rows:
            await self.step(read=row)
        await self.drain()
        for row in rows:
            position = self.model.winner(row, self.now)
            valid, deadline, slot = self.model.row(row)[position]
            probe = Message(upd=1, node=row * self.g.d + position, valid=valid,
                            deadline=deadline, slot=slot)
            await self.step(probe)
        await self.drain()
        return len(rows)


# ----------------------------------------------------------------------------
# pyuvm environment
# ----------------------------------------------------------------------------


class LevelEnv(uvm_env):
    def build_phase(self):
        self.bench = LevelBench(cocotb.top, int(cocotb.RANDOM_SEED))
