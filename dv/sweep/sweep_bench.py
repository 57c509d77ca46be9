# ============================================================================
# sweep_bench.py
# Allocator, window, event queue and ingress around utm_sweep
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

OP_SWEEP = 5
OP_REBUILD = 6
OWNER_BITS = 6
COUNT_BITS = 21
FENCED_BITS = 24
WIN_SWEEP = 4


class Geometry:
    """Geometry read from the port widths of the unit."""

    def __init__(self, dut):
        self.d = len(dut.alloc_sweep_rd_used)
        self.d_bits = self.d.bit_length() - 1
        self.block_bits = len(dut.sweep_order_op) - 4 - OWNER_BITS
        self.levels = self.block_bits // self.d_bits + 1
        self.blocks = 1 << self.block_bits
        self.rows = self.blocks // self.d
        self.owners = len(dut.ingress_sweep_busy)

    def __str__(self):
        return f"D = {self.d}, LEVELS = {self.levels}, {self.blocks} blocks, {self.owners} owners"


# ----------------------------------------------------------------------------
# Leaf usage as the free counts and the leaf entries show it
# ----------------------------------------------------------------------------

class Heap:
    """Blocks in use, ARMED entries of each owner per block, and fences."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.used = set()
        self.armed = {}
        self.fenced = set()

    def fill(self, rng, density, owners, fenced_share=0.0):
        d = self.geometry.d
        for block in range(self.geometry.blocks):
            if rng.random() >= density:
                continue
            self.used.add(block)
            if rng.random() < fenced_share:
                self.fenced.add(block)
            occupied = rng.randint(1, d)
            for _ in range(occupied):
                owner = rng.choice(owners)
                self.armed[(block, owner)] = self.armed.get((block, owner), 0) + 1

    def arm_one(self, rng, owner):
        """One more timer of the owner in a used block that is not fenced."""
        blocks = sorted(self.used - self.fenced) or [0]
        block = rng.choice(blocks)
        self.used.add(block)
        self.armed[(block, owner)] = self.armed.get((block, owner), 0) + 1

    def fill_all(self, owner, per_block):
        for block in range(self.geometry.blocks):
            self.used.add(block)
            self.armed[(block, owner)] = per_block

    def row_used(self, row):
        d = self.geometry.d
        return sum(1 << i for i in range(d) if row * d + i in self.used)

    def sweep(self, block, owner):
        """Effect of one OP_SWEEP at the leaf: (fenced, freed)."""
        if block in self.fenced:
            return 1, 0
        return 0, self.armed.pop((block, owner), 0)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class SweepBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.geometry = Geometry(dut)
        self.rng = random.Random(seed)
        self.heap = Heap(self.geometry)
        self.cycle = 0
        self.errors = []
        self.in_reset = False

        # allocator
        self.read_ready_rate = 1.0
        self.read_latency = (1, 4)
        self.answers = deque()

        # window
        self.op_ready_rate = 1.0
        self.op_latency = (1, 12)
        self.window_limit = True
        self.in_flight = []

        # event queue
        self.drain_ready_rate = 1.0
        self.drain_latency = (1, 20)
        self.drain_due = None

        # ingress
        self.owner_busy_until = {}
        self.other_busy_rate = 0.5
        self.count_base = [self.rng.randrange(1 << COUNT_BITS) for _ in range(self.geometry.owners)]
        self.count_step = [self.rng.randrange(1, 1 << 8) for _ in range(self.geometry.owners)]

        # registers and reset
        self.requests = deque()
        self.log = None
        self.reset_left = 0
        self.stopped = False

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self._drive_idle()
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def _drive_idle(self):
        dut = self.dut
        for name in ("csr_sweep_start_valid", "csr_sweep_start", "ingress_sweep_busy",
                     "alloc_sweep_rd_ready", "alloc_sweep_rd_valid", "alloc_sweep_rd_used",
                     "order_sweep_op_ready", "order_sweep_done_valid", "order_sweep_done",
                     "evq_sweep_flush_ready", "evq_sweep_flush_done"):
            getattr(dut, name).value = 0
        dut.ingress_csr_count.value = 0

    def reset(self, cycles=2):
        """Assert the reset in this cycle for the given number of cycles. The
        cycle after it ends already drives the next queued walk."""
        self.reset_left = cycles

    def _enter_reset(self):
        # a reset discards every transfer in flight on both sides
        self.dut.rst_n.value = 0
        self._drive_idle()
        self.answers.clear()
        self.in_flight.clear()
        self.drain_due = None
        if self.log is not None:
            self.log["reset"] = self.cycle
            self.log = None

    # ------------------------------------------------------------------------
    # Values seen by the unit
    # ------------------------------------------------------------------------

    def count_value(self, owner, cycle):
        return (self.count_base[owner] + cycle * self.count_step[owner]) & ((1 << COUNT_BITS) - 1)

    def owner_busy(self, owner, cycle):
        return cycle < self.owner_busy_until.get(owner, 0)

    # ------------------------------------------------------------------------
    # Walks
    # ------------------------------------------------------------------------

    def request(self, owner, flush):
        """Ask for a walk in the next cycle and return its log."""
        self.owner_busy_until.setdefault(owner, 0)
        log = dict(owner=owner, flush=flush, start=None, end=None, reset=None,
                   used=set(self.heap.used), ops=[], dones=[], releases=[], reads=[], answers=[],
                   drain_valid=[], drain_taken=[], drain_done=None, busy=[], fenced=[],
                   counts={}, armed_before=dict(self.heap.armed), quiet=None)
        self.requests.append(log)
        return log

    async def wait(self, log, limit=None):
        """Wait for the end of a walk, within a bound that only a hang reaches."""
        if limit is None:
            limit = 5000 + 60 * len(self.heap.used) + 8 * self.geometry.rows
        for _ in range(limit):
            if log["end"] is not None or log["reset"] is not None:
                return log
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"walk of owner {log['owner']} did not end in {limit} cycles")

    async def walk(self, owner, flush, limit=None):
        return await self.wait(self.request(owner, flush), limit)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def run(self):
        while not self.stopped:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.reset_left and not self.in_reset:
                self.in_reset = True
                self._enter_reset()
                continue
            if self.in_reset:
                self._check_reset()
                self.reset_left -= 1
                if self.reset_left:
                    continue
                self.in_reset = False
                self.dut.rst_n.value = 1
            self._cycle()

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def _check_reset(self):
        dut = self.dut
        for name in ("sweep_alloc_rd_valid", "sweep_order_op_valid",
                     "sweep_ingress_release_valid", "sweep_evq_flush_valid"):
            if getattr(dut, name).value != 0:
                self._error(f"{name} high in reset")
        if int(dut.sweep_csr_status.value) != 0:
            self._error("status not cleared in reset")

    def _cycle(self):
        dut = self.dut
        g = self.geometry
        rng = self.rng
        cycle = self.cycle
        log = self.log

        # outputs, all from flops
        status = int(dut.sweep_csr_status.value)
        busy = status >> FENCED_BITS
        fenced = status & ((1 << FENCED_BITS) - 1)
        rd_valid = int(dut.sweep_alloc_rd_valid.value)
        op_valid = int(dut.sweep_order_op_valid.value)
        release_valid = int(dut.sweep_ingress_release_valid.value)
        drain_valid = int(dut.sweep_evq_flush_valid.value)

        if not busy and (rd_valid or op_valid or release_valid or drain_valid):
            self._error("traffic while not busy")
        if log is not None:
            log["busy"].append((cycle, busy))
            log["fenced"].append((cycle, fenced))
            if log["start"] is not None and not busy and log["end"] is None:
                log["end"] = cycle
                log["fenced_end"] = fenced
                self.log = log = None
        if log is None and (rd_valid or op_valid or release_valid or drain_valid):
            self._error("traffic outside a walk")

        # quota release
        if release_valid:
            word = int(dut.sweep_ingress_release.value)
            owner, amount = word >> COUNT_BITS, word & ((1 << COUNT_BITS) - 1)
            if log is not None:
                log["releases"].append((cycle, owner, amount))

        # allocator: read handshake, answers in order
        rd_ready = int(rng.random() < self.read_ready_rate)
        if rd_valid and rd_ready:
            row = int(dut.sweep_alloc_rd_row.value)
            last = self.answers[-1][0] if self.answers else cycle
            due = max(last + 1, cycle + rng.randint(*self.read_latency))
            self.answers.append((due, row))
            if log is not None:
                log["reads"].append((cycle, row))
        answer = None
        if self.answers and self.answers[0][0] <= cycle:
            _, row = self.answers.popleft()
            answer = self.heap.row_used(row) if row < g.rows else 0
            if log is not None:
                log["answers"].append(cycle)
        dut.alloc_sweep_rd_ready.value = rd_ready
        dut.alloc_sweep_rd_valid.value = int(answer is not None)
        dut.alloc_sweep_rd_used.value = answer or 0

        # window: operation handshake, dones in any order, one a cycle
        room = len(self.in_flight) < WIN_SWEEP or not self.window_limit
        op_ready = int(room and rng.random() < self.op_ready_rate)
        if op_valid and op_ready:
            word = int(dut.sweep_order_op.value)
            kind = word >> (g.block_bits + OWNER_BITS)
            block = (word >> OWNER_BITS) & ((1 << g.block_bits) - 1)
            owner = word & ((1 << OWNER_BITS) - 1)
            if len(self.in_flight) >= WIN_SWEEP:
                self._error(f"{len(self.in_flight) + 1} sweep operations in the window")
            self.in_flight.append((cycle + rng.randint(*self.op_latency), kind, block, owner))
            if log is not None:
                log["ops"].append((cycle, kind, block, owner))
        done = None
        due = [op for op in self.in_flight if op[0] <= cycle]
        if due:
            done = rng.choice(due)
            self.in_flight.remove(done)
        dut.order_sweep_op_ready.value = op_ready
        dut.order_sweep_done_valid.value = int(done is not None)
        if done is not None:
            _, kind, block, owner = done
            fenced_flag, freed = (self.heap.sweep(block, owner) if kind == OP_SWEEP
                                  else (int(block in self.heap.fenced), 0))
            dut.order_sweep_done.value = (fenced_flag << (g.d_bits + 1)) | freed
            if log is not None:
                log["dones"].append((cycle, block, freed, fenced_flag))
        else:
            dut.order_sweep_done.value = 0

        # event queue: drain handshake and its end
        drain_ready = int(rng.random() < self.drain_ready_rate)
        if drain_valid:
            owner = int(dut.sweep_evq_flush.value)
            if log is not None:
                log["drain_valid"].append((cycle, owner))
            if drain_ready:
                if self.drain_due is not None:
                    self._error("second drain request before the first ended")
                self.drain_due = cycle + rng.randint(*self.drain_latency)
                if log is not None:
                    log["drain_taken"].append(cycle)
        drain_done = self.drain_due is not None and self.drain_due <= cycle
        if drain_done:
            self.drain_due = None
            if log is not None:
                log["drain_done"] = cycle
        dut.evq_sweep_flush_ready.value = drain_ready
        dut.evq_sweep_flush_done.value = int(drain_done)

        # ingress: owners with commands in flight, and each owner's count
        busy_bits = 0
        counts = 0
        for owner in range(g.owners):
            value = self.count_value(owner, cycle)
            counts |= value << (owner * COUNT_BITS)
            tracked = owner in self.owner_busy_until
            if self.owner_busy(owner, cycle) or not tracked and rng.random() < self.other_busy_rate:
                busy_bits |= 1 << owner
        dut.ingress_sweep_busy.value = busy_bits
        dut.ingress_csr_count.value = counts
        if log is not None:
            log["counts"][cycle] = self.count_value(log["owner"], cycle)
            if log["quiet"] is None and log["start"] is not None and \
                    not self.owner_busy(log["owner"], cycle):
                log["quiet"] = cycle

        # registers: start pulse in the first cycle that shows busy low
        if self.requests and not busy and self.log is None:
            log = self.requests.popleft()
            owner, flush = log["owner"], log["flush"]
            log["fenced_before"] = fenced
            log["armed_before"] = dict(self.heap.armed)
            log["used"] = set(self.heap.used)
            dut.csr_sweep_start_valid.value = 1
            dut.csr_sweep_start.value = (owner << 2) | (int(flush) << 1) | int(not flush)
            self.log = log
            log["start"] = cycle
        else:
            dut.csr_sweep_start_valid.value = 0


# ----------------------------------------------------------------------------
# Expected outcome of a walk, from the specification
# ----------------------------------------------------------------------------

def saturate(value):
    return min(value, (1 << FENCED_BITS) - 1)


def check_walk(bench, log):
    """Every rule of the sweep interface that one finished walk must meet."""
    errors = list(bench.errors)
    owner, flush = log["owner"], log["flush"]
    start, end = log["start"], log["end"]
    kind = OP_SWEEP if flush else OP_REBUILD
    if end is None:
        raise AssertionError(f"walk from cycle {start} did not end")

    # blocks: every used block once, no other block
    blocks = [block for _, _, block, _ in log["ops"]]
    seen = set()
    for cycle, op_kind, block, op_owner in log["ops"]:
        if block in seen:
            errors.append(f"cycle {cycle}: block {block} walked twice")
        seen.add(block)
        if block not in log["used"]:
            errors.append(f"cycle {cycle}: unused block {block} walked")
        if op_kind != kind or op_owner != owner:
            errors.append(f"cycle {cycle}: operation kind {op_kind} owner {op_owner}, "
                          f"expected {kind} owner {owner}")
    missed = sorted(log["used"] - set(blocks))
    if missed:
        errors.append(f"{len(missed)} used blocks not walked, first {missed[:8]}")

    # every done answered and nothing left in flight
    if len(log["dones"]) != len(log["ops"]):
        errors.append(f"{len(log['ops'])} operations, {len(log['dones'])} dones")
    last_done = max((cycle for cycle, *_ in log["dones"]), default=start)

    # quota: released equals freed, never ahead of the dones
    freed_total = sum(freed for _, _, freed, _ in log["dones"])
    released_total = sum(amount for _, _, amount in log["releases"])
    if flush:
        expected_freed = sum(count for (block, o), count in log["armed_before"].items()
                             if o == owner and block in log["used"] and block not in bench.heap.fenced)
        if freed_total != expected_freed:
            errors.append(f"window freed {freed_total}, heap held {expected_freed}")
    if released_total != freed_total:
        errors.append(f"released {released_total}, freed {freed_total}")
    events = sorted([(cycle, 1, amount) for cycle, _, amount in log["releases"]] +
                    [(cycle, 0, freed) for cycle, _, freed, _ in log["dones"]])
    balance = 0
    for cycle, is_release, amount in events:
        balance += -amount if is_release else amount
        if balance < 0:
            errors.append(f"cycle {cycle}: more released than freed before")
            break
    for cycle, release_owner, amount in log["releases"]:
        if release_owner != owner or amount == 0:
            errors.append(f"cycle {cycle}: release of {amount} for owner {release_owner}")

    # flush waits for the owner's commands
    if flush:
        quiet = log["quiet"]
        first = min([c for c, _ in log["reads"]] + [c for c, *_ in log["ops"]], default=None)
        if first is not None and (quiet is None or first <= quiet):
            errors.append(f"cycle {first}: walk began before the owner was quiet at {quiet}")

    # drain: after the last done, once, for the owner; none for a rebuild
    if flush:
        if not log["drain_taken"] or log["drain_done"] is None:
            errors.append("flush ended without a drain")
        else:
            first_ask = log["drain_valid"][0][0]
            if first_ask <= last_done:
                errors.append(f"cycle {first_ask}: drain asked before the last done at {last_done}")
            if any(o != owner for _, o in log["drain_valid"]):
                errors.append("drain asked for another owner")
            if len(log["drain_taken"]) != 1:
                errors.append(f"{len(log['drain_taken'])} drain requests taken")
            if log["releases"] and log["releases"][-1][0] > first_ask:
                errors.append("quota released after the drain was asked")
    elif log["drain_valid"]:
        errors.append("rebuild asked for a drain")

    # busy from the cycle after the start to the end
    if end <= start + 1:
        errors.append(f"busy not set in the cycle after the start at {start}")
    for cycle, busy in log["busy"]:
        if start < cycle < end and not busy:
            errors.append(f"cycle {cycle}: busy low during the walk")
            break

    # fenced count: read two cycles after the drain ended, shown as busy clears
    fenced_end = log["fenced_end"]
    fenced_before = log["fenced_before"]
    if flush and log["drain_done"] is not None:
        sample = log["drain_done"] + 2
        expected = saturate(log["counts"][sample])
        if fenced_end != expected:
            errors.append(f"fenced {fenced_end}, expected {expected} (count two cycles "
                          f"after the drain ended)")
        if end <= sample:
            errors.append(f"busy cleared at {end}, before the count was read at {sample}")
        for cycle, value in log["fenced"]:
            if cycle < end and value != fenced_before:
                errors.append(f"cycle {cycle}: fenced changed before the end of the walk")
                break
    elif not flush and fenced_end != fenced_before:
        errors.append(f"rebuild changed fenced from {fenced_before} to {fenced_end}")
    last_answer = max(log["answers"], default=start)
    if not flush and end > max(last_done, last_answer) + 8:
        errors.append(f"rebuild busy until {end}, last done at {last_done}, "
                      f"last row answer at {last_answer}")

    assert not errors, "\n".join(errors[:12])
