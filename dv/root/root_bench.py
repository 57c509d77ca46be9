# ============================================================================
# root_bench.py
# Reference model, driver and checker around the root
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

TIME_MASK = (1 << 32) - 1
GATE_BITS = 6
GATE_ENTRIES = 64

# A decision may rest on root, gate and time base up to this many cycles old,
# and must be taken once a pop has been allowed for that long.
DECISION_LAG = 3

# A level answers a served row read this many cycles after it
READ_LATENCY = 2

# PREFETCH_LEAD: width and reset value
LEAD_BITS = 16
LEAD_RESET = 320

# Pops outstanding at once (the window's held EXPIRE entries, read from the
# design at start)
POPS_MAX = None


def key(deadline, now):
    k = (deadline - now) & TIME_MASK
    return k - (1 << 32) if k & (1 << 31) else k


class RootModel:
    """Root register, pop gate and pop protocol as the unit interfaces
    describe them."""

    def __init__(self, d_bits):
        self.d_bits = d_bits
        self.reset()

    def reset(self):
        self.root = (0, 0, 0)
        self.gate = {}
        self.pending = 0
        self.group_deadline = None
        self.group = []
        self.outstanding = []

    def idle(self, root_before):
        """Time base writes are allowed: root invalid in this cycle and the
        one before, gate empty and no pop outstanding."""
        return not self.root[0] and not root_before and not self.gate and not self.pending

    def allowed(self, now):
        valid, deadline, _ = self.root
        if not valid or self.pending or key(deadline, now) > 0:
            return False
        return all(key(g, now) >= key(deadline, now) for g in self.gate.values())

    def further_allowed(self, block, deadline, pending):
        """A pop while others are outstanding: the deadline of the group, a
        block whose own EXPIRE is not outstanding, and a free window entry."""
        return (0 < pending < POPS_MAX and deadline == self.group_deadline
                and block not in self.outstanding)


class LevelModel:
    """On-chip levels built from leaf block minima, answering row reads."""

    def __init__(self, d_bits, levels):
        self.d_bits = d_bits
        self.d = 1 << d_bits
        self.levels = levels
        self.set_blocks({})

    def set_blocks(self, minima, now=0):
        """minima maps a block to (deadline, offset) of its earliest timer."""
        self.now = now
        last = self.levels - 1
        self.entries = {last: {}}
        for block, (deadline, offset) in minima.items():
            self.entries[last][block] = (deadline, (block << self.d_bits) | offset)
        for level in range(last - 1, 0, -1):
            below = self.entries[level + 1]
            here = {}
            for node, (deadline, slot) in below.items():
                parent = node >> self.d_bits
                if parent not in here or self._earlier((deadline, slot), here[parent], node,
                                                       here[parent][2]):
                    here[parent] = (deadline, slot, node)
            self.entries[level] = {n: (dl, slot) for n, (dl, slot, _) in here.items()}

    def _earlier(self, a, b, node_a, node_b):
        ka, kb = key(a[0], self.now), key(b[0], self.now)
        return ka < kb or (ka == kb and node_a < node_b)

    def row(self, level, row):
        """The D entries of one row as (valid, deadline, slot)."""
        out = []
        for position in range(self.d):
            node = (row << self.d_bits) | position
            if node in self.entries[level]:
                deadline, slot = self.entries[level][node]
                out.append((1, deadline, slot))
            else:
                low_bits = (self.levels - level) * self.d_bits
                out.append((0, 0, node << low_bits))
        return out


class RootBench:
    def __init__(self, dut):
        self.dut = dut
        self.levels = len(dut.level_root_rd_valid) + 1
        self.block_bits = len(dut.root_lcache_prefetch_block)
        self.d_bits = self.block_bits // (self.levels - 1)
        self.slot_bits = self.block_bits + self.d_bits
        self.ports = (len(dut.cfg) - 73 - LEAD_BITS) // 4
        global POPS_MAX
        POPS_MAX = int(dut.POPS_MAX.value)
        self.pops_max = POPS_MAX
        self.model = RootModel(self.d_bits)
        self.cycle = 0
        self.prescaler = 0
        self.lead = LEAD_RESET
        self.history = []
        self.expire_ready = 1
        self.requests = []
        self.decisions = []
        self.accepted = []
        self.markers = []
        self.last_marker = None
        self.last_valid = 0
        self.valid = 0
        self.offered = None
        self.auto_pop = True
        self.unsent_pops = []
        self.pop_updates = []
        self.taken = 0
        self.overlapped = 0
        self.in_reset = False
        self.root_before = 0
        self.write_allowed = True
        self.heap = LevelModel(self.d_bits, self.levels)
        self.level_answers = False
        self.refuse_share = 0.0
        self.prefetch_ready_share = 0.0
        self.random_rows = False
        self.random_deadlines = 0
        self.random_base = 0
        self.reads = []
        self.answer_data = 0
        self.answered = []
        self.read_count = 0
        self.refused = 0
        self.prefetches = []
        self.prefetch_deadlines = []
        self.prefetch_seen = None
        self.rng = random.Random(7)

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------

    async def start(self, prescaler=0):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.set_prescaler(prescaler)
        self._idle_inputs()
        for _ in range(2):
            await FallingEdge(self.dut.clk)
        await self.reset()

    def set_prescaler(self, value):
        self.prescaler = value
        self._drive_cfg()

    def set_lead(self, value):
        self.lead = value
        self._drive_cfg()

    def _drive_cfg(self):
        self.dut.cfg.value = (self.lead << (73 + 4 * self.ports)) | \
            (self.prescaler << (40 + 4 * self.ports))

    def _idle_inputs(self):
        dut = self.dut
        dut.level_root_upd_valid.value = 0
        dut.level_root_upd.value = 0
        dut.ingress_root_gate_valid.value = 0
        dut.ingress_root_gate_deadline.value = 0
        dut.order_root_retire_valid.value = 0
        dut.order_root_retire.value = 0
        dut.order_root_expire_ready.value = 1
        dut.lcache_root_prefetch_ready.value = 0
        dut.level_root_rd_valid.value = 0
        dut.level_root_rd_ready.value = 0
        dut.level_root_rd_data.value = 0
        dut.lcache_root_upd_valid.value = 0
        dut.lcache_root_upd.value = 0
        dut.csr_root_now_valid.value = 0
        dut.csr_root_now.value = 0

    async def reset(self, cycles=2):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._idle_inputs()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.model.reset()
        self.history.clear()
        self.last_valid = 0
        self.taken = 0
        self.root_before = 0
        self.write_allowed = True
        self.reads = []
        self.prefetch_seen = None
        self.offered = None
        self.unsent_pops = []
        self.pop_updates = []
        self.dut.rst_n.value = 1
        self.in_reset = False
        assert int(self.dut.now.value) == 0, "now not cleared by reset"
        assert not int(self.dut.root_order_expire_valid.value), "request survived reset"

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    async def step(self, upd=None, insert=None, retire=None, ready=None, now_write=None,
                   written=None, popped=None):
        """One cycle. upd is a dict of message fields, insert a deadline,
        retire a gate entry, now_write a value for the time base, written a
        block whose last-level entry is written and popped a block whose pop
        update enters the last level. Returns the gate entry that an insert
        took."""
        await FallingEdge(self.dut.clk)
        now = int(self.dut.now.value)
        self._check(now)
        taken = self._drive(now, upd, insert, retire, ready, now_write)
        self._drive_last_level(written, popped)
        self._serve_levels()
        self._serve_prefetch()
        self.cycle += 1
        return taken

    def _check(self, now):
        dut = self.dut
        model = self.model

        # root register and gate offer
        root = dut.root_min.value
        assert root.is_resolvable, f"cycle {self.cycle}: root unknown"
        got = self._unpack_min(int(root))
        exp = model.root if model.root[0] else (0, 0, 0)
        assert (got if got[0] else (0, 0, 0)) == exp, f"cycle {self.cycle}: root {got}, expected {exp}"
        ready = int(dut.root_ingress_gate_ready.value)
        assert ready == int(len(model.gate) < GATE_ENTRIES), f"cycle {self.cycle}: gate ready {ready}"
        if ready:
            gate_id = int(dut.root_ingress_gate_id.value)
            assert gate_id not in model.gate, f"cycle {self.cycle}: offered entry {gate_id} in use"

        # expiry requests
        self.history.append((model.allowed(now), model.root, model.pending))
        self.history = self.history[-(DECISION_LAG + 1):]
        valid = int(dut.root_order_expire_valid.value)
        if valid and not self.last_valid:
            req = (int(dut.root_order_expire.value) >> 32, int(dut.root_order_expire.value) & TIME_MASK)
            window = self.history[:-1]
            # a pop raised in the cycle in which the last marker arrived still
            # belongs to the group
            grace = not model.pending and self.last_marker == self.cycle - 1
            if model.pending or grace:
                ok = model.further_allowed(*req, pending=max(model.pending, 1))
                assert ok, f"cycle {self.cycle}: EXPIRE {req} with {model.pending} pops of " \
                           f"{model.group_deadline} outstanding for blocks {model.group}, " \
                           f"last requests {self.requests[-6:]}, markers {self.markers[-6:]}"
                self.overlapped += 1
            else:
                ok = any(a and (r[2] >> self.d_bits, r[1]) == req for a, r, _ in window)
                assert ok, f"cycle {self.cycle}: EXPIRE {req} not allowed in the last " \
                           f"{DECISION_LAG} cycles"
                model.group = []
                model.group_deadline = req[1]
                self.decisions.append((self.cycle, req))
            model.group.append(req[0])
            model.outstanding.append(req[0])
            model.pending += 1
            self.offered = req
            self.requests.append((self.cycle, req))
        elif not valid and not model.pending and len(self.history) > DECISION_LAG:
            stuck = all(a and r == model.root for a, r, _ in self.history[:-1])
            assert not stuck, f"cycle {self.cycle}: EXPIRE of {model.root} allowed but not raised"
        self.valid = valid

        # idle flag, after the request above has marked a pop outstanding
        idle = int(dut.root_csr_idle.value)
        self.write_allowed = model.idle(self.root_before)
        assert idle == self.write_allowed, \
            f"cycle {self.cycle}: idle flag {idle}, expected {int(self.write_allowed)}"
        self.root_before = model.root[0]

    def _drive_last_level(self, written, popped):
        """Drive the message entering the last on-chip level. Unless a heap
        driver sends them, the pop update of every EXPIRE taken by the window
        follows in a later free cycle, with upd low."""
        dut = self.dut
        assert written is None or popped is None or written == popped, \
            "one message enters the last level per cycle"
        if (written is None and popped is None and self.auto_pop and self.unsent_pops
                and self.unsent_pops[0][0] < self.cycle):
            popped = self.unsent_pops.pop(0)[1]
        if popped is not None:
            self.pop_updates.append((self.cycle, popped))
        if written is None and popped is None:
            dut.lcache_root_upd_valid.value = 0
            return
        node = written if written is not None else popped
        dut.lcache_root_upd_valid.value = 1
        dut.lcache_root_upd.value = self._pack_upd(upd=int(written is not None), node=node,
                                                   pop=int(popped is not None))

    def _unpack_min(self, value):
        slot = value & ((1 << self.slot_bits) - 1)
        deadline = (value >> self.slot_bits) & TIME_MASK
        valid = value >> (self.slot_bits + 32)
        return (valid, deadline, slot)

    def _pack_upd(self, upd=0, node=0, valid=0, deadline=0, slot=0, pop=0, gate=0, gate_id=0):
        v = upd
        v = (v << self.block_bits) | node
        v = (v << 1) | valid
        v = (v << 32) | (deadline & TIME_MASK)
        v = (v << self.slot_bits) | slot
        v = (v << 1) | pop
        v = (v << 1) | gate
        return (v << GATE_BITS) | gate_id

    def _drive(self, now, upd, insert, retire, ready, now_write):
        dut = self.dut
        model = self.model
        taken = None
        if now_write is not None:
            assert self.write_allowed, "test wrote now while the root was busy"
            dut.csr_root_now_valid.value = 1
            dut.csr_root_now.value = now_write & TIME_MASK
        else:
            dut.csr_root_now_valid.value = 0
        if ready is not None:
            self.expire_ready = ready
        dut.order_root_expire_ready.value = self.expire_ready
        if self.valid and self.expire_ready:
            self.accepted.append(self.cycle)
            if self.auto_pop:
                self.unsent_pops.append((self.cycle, self.offered[0]))
            self.taken += 1
            self.last_valid = 0
        else:
            self.last_valid = self.valid

        if upd is not None:
            dut.level_root_upd_valid.value = 1
            dut.level_root_upd.value = self._pack_upd(**upd)
            if upd.get("pop"):
                assert model.pending and self.taken, "test sent a pop marker with no EXPIRE taken"
                # markers leave the levels in the order their pop updates entered
                assert self.pop_updates and self.pop_updates[0][0] < self.cycle, \
                    "test sent a pop marker before its pop update entered the last level"
                model.outstanding.remove(self.pop_updates.pop(0)[1])
                model.pending -= 1
                self.taken -= 1
                self.last_marker = self.cycle
                self.markers.append(self.cycle)
            if upd.get("gate"):
                del model.gate[upd["gate_id"]]
            if upd.get("upd"):
                model.root = (upd.get("valid", 0), upd.get("deadline", 0) & TIME_MASK,
                              upd.get("slot", 0))
        else:
            dut.level_root_upd_valid.value = 0

        if insert is not None:
            assert int(dut.root_ingress_gate_ready.value)
            taken = int(dut.root_ingress_gate_id.value)
            dut.ingress_root_gate_valid.value = 1
            dut.ingress_root_gate_deadline.value = insert & TIME_MASK
            model.gate[taken] = insert & TIME_MASK
        else:
            dut.ingress_root_gate_valid.value = 0

        if retire is not None:
            dut.order_root_retire_valid.value = 1
            dut.order_root_retire.value = retire
            del model.gate[retire]
        else:
            dut.order_root_retire_valid.value = 0
        return taken

    # ------------------------------------------------------------------------
    # Level reads and prefetch requests
    # ------------------------------------------------------------------------

    def _pack_min(self, valid, deadline, slot):
        return (((valid << 32) | (deadline & TIME_MASK)) << self.slot_bits) | slot

    def _serve_levels(self):
        """Offer ready at random on every level, note each read served on
        it, and answer the reads served READ_LATENCY cycles ago."""
        dut = self.dut
        requested = int(dut.root_level_rd_valid.value)
        rows = int(dut.root_level_rd_row.value)
        # a level offers ready with the chosen share, drawn for the
        # levels read in this cycle
        ready = 0
        served = []
        for level in range(1, self.levels):
            if not (requested >> (level - 1)) & 1:
                continue
            row = (rows >> ((level - 1) * self.block_bits)) & ((1 << self.block_bits) - 1)
            assert row >> ((level - 1) * self.d_bits) == 0, \
                f"cycle {self.cycle}: row {row} beyond level {level}"
            self.read_count += 1
            if self.level_answers and self.rng.random() >= self.refuse_share:
                ready |= 1 << (level - 1)
                served.append((level, row))
            else:
                self.refused += 1
        dut.level_root_rd_ready.value = ready
        self.reads.append(served)
        answers = self.reads.pop(0) if len(self.reads) > READ_LATENCY else []
        # every level holds its last answer until the next one
        valid = 0
        width = (self.slot_bits + 33) << self.d_bits
        packed_all = self.answer_data
        for level, row in answers:
            if self.random_rows:
                entries = [(self.rng.getrandbits(1), self._random_deadline(),
                            self.rng.getrandbits(self.slot_bits)) for _ in range(1 << self.d_bits)]
            else:
                entries = self.heap.row(level, row)
            packed = 0
            for position in reversed(range(len(entries))):
                packed = (packed << (self.slot_bits + 33)) | self._pack_min(*entries[position])
            valid |= 1 << (level - 1)
            packed_all &= ~(((1 << width) - 1) << (width * (level - 1)))
            packed_all |= packed << (width * (level - 1))
            self.answered.append((self.cycle, level, row))
        self.answer_data = packed_all
        dut.level_root_rd_valid.value = valid
        dut.level_root_rd_data.value = packed_all

    def _random_deadline(self):
        """Any deadline, or one of a few deadlines from random_base on, so
        that the walk's equality test finds matches."""
        if not self.random_deadlines:
            return self.rng.getrandbits(32)
        return (self.random_base + self.rng.randrange(self.random_deadlines)) & TIME_MASK

    def _serve_prefetch(self):
        """Drive ready at random and record every transfer."""
        dut = self.dut
        valid = int(dut.root_lcache_prefetch_valid.value)
        request = None
        if valid:
            request = (int(dut.root_lcache_prefetch_block.value),
                       int(dut.root_lcache_prefetch_deadline.value))
        if self.prefetch_seen is not None:
            assert valid and request == self.prefetch_seen, \
                f"cycle {self.cycle}: prefetch request {request} changed before it was taken " \
                f"from {self.prefetch_seen}"
        ready = int(self.rng.random() < self.prefetch_ready_share)
        dut.lcache_root_prefetch_ready.value = ready
        if valid and ready:
            self.prefetches.append((self.cycle, request[0]))
            self.prefetch_deadlines.append((self.cycle, request[0], request[1]))
            self.prefetch_seen = None
        elif valid:
            self.prefetch_seen = request
        else:
            self.prefetch_seen = None

    # ------------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------------

    async def idle(self, cycles, **kwargs):
        for _ in range(cycles):
            await self.step(**kwargs)

    def block(self, number):
        """A block number that exists at this geometry."""
        return number % (1 << self.block_bits)

    def root_update(self, deadline, block, offset=0, valid=1, **markers):
        slot = (self.block(block) << self.d_bits) | offset
        return dict(upd=1, valid=valid, deadline=deadline & TIME_MASK, slot=slot if valid else 0,
                    **markers)

    async def pop_marker(self, **fields):
        """Return the pop marker of the last EXPIRE, with an optional root
        update, once its pop update has entered the last level."""
        for _ in range(3):
            if self.pop_updates and self.pop_updates[0][0] < self.cycle:
                break
            await self.step()
        await self.step(upd=dict(pop=1, **fields))


class HeapDriver:
    """Leaf blocks behind the levels. The walk reads their minima, the root
    gets every change of the global minimum from level 1, and every EXPIRE
    that the root asks for runs after a hit or a miss latency. A missing
    EXPIRE hides its block (an update with the entry not valid) until it
    runs, and its run sends the block's true minimum with the pop update.
    The levels pass every message to the root latency cycles after it
    entered the last level, in order, and a pop update arrives as the pop
    marker."""

    def __init__(self, bench, hit=25, miss=220, hide=10, miss_blocks=(), miss_share=0.0,
                 seed=1, latency=3):
        self.bench = bench
        bench.auto_pop = False
        self.latency = latency
        self.pipe = []
        self.markers = []
        self.hit = hit
        self.miss = miss
        self.hide = hide
        self.miss_blocks = set(miss_blocks)
        self.miss_share = miss_share
        self.rng = random.Random(seed)
        self.timers = {}
        self.hidden = set()
        self.actions = []
        self.sequence = 0
        self.seen = len(bench.accepted)
        self.first = len(bench.requests)
        self.root = (0, 0, 0)
        self.events = []
        self.runs = []
        self.max_pending = 0
        self.busy_prefetches = []

    def add(self, block, deadline, offset):
        self.timers.setdefault(block, []).append((deadline & TIME_MASK, offset))

    def minima(self, now):
        out = {}
        for block, timers in self.timers.items():
            if timers and block not in self.hidden:
                out[block] = min(timers, key=lambda t: (key(t[0], now), t[1]))
        return out

    def global_min(self, now):
        minima = self.minima(now)
        if not minima:
            return (0, 0, 0)
        block = min(minima, key=lambda b: (key(minima[b][0], now), b))
        deadline, offset = minima[block]
        return (1, deadline, (block << self.bench.d_bits) | offset)

    def _message(self, now, pop=0):
        """The level 1 output for the state just changed, or None."""
        new = self.global_min(now)
        upd = dict(pop=1) if pop else {}
        if new != self.root:
            upd.update(upd=1, valid=new[0], deadline=new[1], slot=new[2])
            self.root = new
        return upd or None

    def _send(self, upd, popped=None):
        """Enter a message into the levels and return the one leaving them."""
        if upd is not None:
            self.pipe.append((self.bench.cycle + self.latency, upd, popped))
        if self.pipe and self.pipe[0][0] <= self.bench.cycle:
            _, out, block = self.pipe.pop(0)
            if block is not None:
                self.markers.append((self.bench.cycle, block))
            return out
        return None

    async def publish(self, written=None):
        now = int(self.bench.dut.now.value)
        self.bench.heap.set_blocks(self.minima(now), now)
        await self.bench.step(upd=self._send(self._message(now)), written=written)

    async def step(self):
        bench = self.bench
        now = int(bench.dut.now.value)
        while self.seen < len(bench.accepted):
            _, (block, deadline) = bench.requests[self.seen]
            miss = block in self.miss_blocks or self.rng.random() < self.miss_share
            if miss:
                if self.hide is not None:
                    self._schedule(self.hide, "hide", block, deadline)
                self._schedule(self.miss, "run", block, deadline)
            else:
                self._schedule(self.hit, "run", block, deadline)
            self.seen += 1
        upd = None
        written = None
        popped = None
        due = [a for a in self.actions if a[0] <= bench.cycle]
        if due:
            action = min(due)
            self.actions.remove(action)
            _, _, kind, block, deadline = action
            written = block
            if kind == "hide":
                self.hidden.add(block)
                upd = self._message(now)
            else:
                self.hidden.discard(block)
                timers = self.timers.get(block, [])
                taken = sorted(t for t in timers if t[0] == deadline)
                self.timers[block] = [t for t in timers if t[0] != deadline]
                for _, offset in taken:
                    self.events.append((bench.cycle, now, block, deadline, offset))
                self.runs.append((bench.cycle, block, deadline))
                upd = self._message(now, pop=1)
                popped = block
        bench.heap.set_blocks(self.minima(now), now)
        before = len(bench.prefetches)
        await bench.step(upd=self._send(upd, popped), written=written, popped=popped)
        if bench.model.pending:
            self.busy_prefetches += [b for _, b in bench.prefetches[before:]]
        self.max_pending = max(self.max_pending, bench.model.pending)

    def _schedule(self, delay, kind, block, deadline):
        self.sequence += 1
        self.actions.append((self.bench.cycle + delay, self.sequence, kind, block, deadline))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def pops(self, deadline=None):
        """(cycle, block) of every EXPIRE asked for since the driver began."""
        return [(cycle, req[0]) for cycle, req in self.bench.requests[self.first:]
                if deadline is None or req[1] == deadline]

    async def drain(self, limit=20000, everything=False):
        """Run until every due timer (or every timer) has expired and nothing
        is outstanding."""
        for _ in range(limit):
            now = int(self.bench.dut.now.value)
            left = any((everything or key(d, now) <= 0)
                       for timers in self.timers.values() for d, _ in timers)
            if not left and not self.actions and not self.pipe and not self.bench.model.pending:
                return
            await self.step()
        raise AssertionError(f"timers left after {limit} cycles: {self.timers}")

    def check_events(self):
        """Events in nondecreasing deadline order, none before its deadline."""
        for cycle, now, block, deadline, offset in self.events:
            assert key(deadline, now) <= 0, \
                f"cycle {cycle}: event of block {block} before its deadline {deadline}"
        for first, second in zip(self.events, self.events[1:]):
            assert key(second[3], second[1]) >= key(first[3], second[1]), \
                f"event {second} after event {first} of a later deadline"
