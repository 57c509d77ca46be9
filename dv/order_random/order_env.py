# ============================================================================
# order_env.py
# Ingress, root, allocator and leaf cache around the operation window
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from pyuvm import uvm_env

from order_ref import (ARMED, GEN_MASK, HARVEST_TAKE, KIND_OF_OPCODE, OP_EXPIRE,
                      OP_FENCE_CLEAR, OP_HARVEST, OP_NAMES, OP_REBUILD, OP_RESTART, OP_START,
                      OP_STOP, OP_SWEEP, OPC_RESTART, OPC_START, OPC_STOP, RES_DONE, RES_PARKED,
                      RES_RETRY, RESERVED, ST_FENCED, ST_FULL, ST_OK, WIN_SWEEP, LeafEntries,
                      OrderGeometry, WindowRef, handle_of, op_text)

STASH_DEPTH = 16
GATE_IDS = 64
ROB_SLOTS = 16
PROGRESS_LIMIT = 4000

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

KINDS = ["START", "STOP", "RESTART", "EXPIRE", "HARVEST", "SWEEP", "REBUILD", "FENCE_CLEAR"]
RESULTS = ["DONE", "PARKED", "RETRY"]


@CoverPoint("order.kind", xf=lambda kind, result: kind, bins=KINDS)
@CoverPoint("order.result", xf=lambda kind, result: result, bins=RESULTS)
@CoverCross("order.kind_x_result", items=["order.kind", "order.result"])
def sample_result(kind, result):
    pass


@CoverPoint("order.replay", xf=lambda kind: kind, bins=KINDS[:4])
def sample_replay(kind):
    pass


@CoverPoint("order.status", xf=lambda status: status, bins=[0x00, 0x06, 0x07, 0x08, 0x09])
def sample_status(status):
    pass


@CoverPoint("order.merge", xf=lambda size: min(size, 2), bins=[2])
def sample_merge(size):
    pass


@CoverPoint("order.cases", xf=lambda name: name,
            bins=["restart_expire_restart", "expire_with_command", "full_harvest",
                  "full_expire", "reset", "sweep_full", "fence_busy", "fenced_start",
                  "sweep_with_command", "start_behind_clear"])
def sample_case(name):
    pass


def coverage_holes():
    holes = []
    for name in ["order.kind_x_result", "order.replay", "order.status", "order.merge",
                 "order.cases"]:
        item = coverage_db[name]
        missing = [b for b, hits in item.detailed_coverage.items() if hits < 1]
        if missing:
            holes.append(f"{name}: {missing}")
    return holes


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class OrderBench:
    """Plays ingress, root, allocator and leaf cache around utm_order.

    Every handshake is read at the rising edge, and inputs for the next
    cycle are driven right after it. Results are checked against WindowRef
    and LeafEntries, which are updated only by this bench."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.g = OrderGeometry(dut)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.limit = 0
        self.knobs = {}
        self.set_knobs()
        self.hot_blocks = sorted({self.rng.randrange(self.g.blocks) for _ in range(6)})
        self._clear()

    def set_knobs(self, **changes):
        base = {
            "op_ready": 0.85,        # chance the leaf cache takes an operation
            "latency": (1, 6),       # cycles from issue to result
            "hit": 0.6,              # first touch of a block finds it resident
            "park": 0.8,             # a miss opens an MSHR rather than RETRY
            "mshrs": 4,
            "fill": (4, 120),        # cycles from park to install
            "evict": 0.01,
            "full": False,           # free-count root is zero while the stash is empty
            "harvest": True,
            "expire": 0.02,
            "fence": 0.0,            # a fill error fences a hot block
            "fence_clear": 0.0,      # software clears a fence
            "sweep": 0.0,            # the sweep offers a walk step
        }
        base.update(changes)
        self.knobs = base

    def _clear(self):
        g = self.g
        self.ref = WindowRef(g)
        self.leaf = LeafEntries(g.d)
        self.operations = {}
        self.waiting_starts = []
        self.takes = deque()
        self.stash = deque()
        self.harvests_open = 0
        self.expire_open = None
        self.gate_free = list(range(GATE_IDS))
        self.rob_free = [(port, rob) for rob in range(ROB_SLOTS) for port in range(g.ports)]
        self.commands = deque()
        self.cmd_offer = None
        self.expire_request = None
        self.expire_offer = None
        self.harvest_offer = None
        self.leaf_fifo = deque()
        self.by_win = {}
        self.resident = set()
        self.touched = set()
        self.mshr = {}
        self.retried = {}
        self.parked = {}
        self.last_parked = {}
        self.replays = {}
        self.fill_offer = None
        self.result_offer = None
        self.op_ready = 1
        self.picked = {}
        self.arrivals = 0
        self.full_driven = 0
        self.live = []
        self.ended = []
        self.last_progress = 0
        self.cmd_blocked = 0
        self.op_held = None
        self.all = []
        self.trace = deque(maxlen=64)
        self.fence_offer = None
        self.sweep_offer = None
        self.fence_open = 0
        self.fence_done_cycle = -10
        self.fence_requests = deque()
        self.fence_pending = []
        self.notices = []
        self.harvest_requests = deque()
        self.sweeps_open = 0
        self.sweep_results = []
        self.sweep_dones = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self._drive_idle()
        await self.reset(3)

    def _drive_idle(self):
        dut = self.dut
        for name in ("ingress_order_cmd_valid", "root_order_expire_valid",
                     "alloc_order_stash_valid", "alloc_order_full", "alloc_order_harvest_valid",
                     "lcache_order_result_valid", "lcache_order_fill_valid",
                     "csr_order_fence_valid", "sweep_order_op_valid"):
            getattr(dut, name).value = 0
        for name in ("ingress_order_cmd", "root_order_expire", "alloc_order_stash",
                     "alloc_order_harvest", "lcache_order_result", "lcache_order_fill",
                     "csr_order_fence", "sweep_order_op"):
            getattr(dut, name).value = 0
        dut.lcache_order_op_ready.value = 0

    async def reset(self, cycles):
        busy = any(o.state != "done" for o in self.all)
        dut = self.dut
        dut.rst_n.value = 0
        self._drive_idle()
        for count in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            # the unit text sets no rule for ready in reset, so only the
            # outputs that start a transfer are checked here
            if count:
                for name in ("order_ingress_cpl_valid", "order_root_retire_valid",
                             "order_alloc_stash_take", "order_lcache_op_valid"):
                    assert not int(getattr(dut, name).value), f"{name} high in reset"
        self._clear()
        self.last_progress = self.cycle
        dut.rst_n.value = 1
        if busy:
            sample_case("reset")

    # ------------------------------------------------------------------------
    # Cycle
    # ------------------------------------------------------------------------

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        assert self.limit == 0 or self.cycle < self.limit, f"watchdog: {self.cycle} cycles"
        busy = any(o.state != "done" for o in self.all[-200:]) or self.commands
        assert not busy or self.cycle - self.last_progress < PROGRESS_LIMIT, \
            f"cycle {self.cycle}: no progress for {PROGRESS_LIMIT} cycles; " \
            f"{len(self.commands)} commands queued, offer {self.cmd_offer}, " \
            f"{len(self.gate_free)} gate entries free, stash {len(self.stash)}, " \
            f"open: {[f'{o} {o.state}' for o in self.all if o.state not in ('done', 'merged')][:8]}"
        try:
            self._sample()
            self._drive()
        except AssertionError:
            self.dut._log.error("last events:\n  " + "\n  ".join(self.trace))
            raise

    def note(self, text):
        self.trace.append(f"{self.cycle}: {text}")

    def _sample(self):
        dut = self.dut
        g = self.g

        # admissions: an EXPIRE ranks before a command of its cycle
        expire_in = self.expire_offer is not None and int(dut.order_root_expire_ready.value)
        command_in = self.cmd_offer is not None and int(dut.order_ingress_cmd_ready.value)
        harvest_in = self.harvest_offer is not None and int(dut.order_alloc_harvest_ready.value)
        if expire_in:
            self._admit_expire(command_in)
        if command_in:
            self._admit_command()
            self.cmd_blocked = 0
        elif self.cmd_offer is not None:
            self.cmd_blocked += 1
        if harvest_in:
            self._admit_harvest()
        fence_in = self.fence_offer is not None and int(dut.order_csr_fence_ready.value)
        sweep_in = self.sweep_offer is not None and int(dut.order_sweep_op_ready.value)
        # the held entry is free again in the cycle after its RES_DONE
        if self.fence_offer is not None and not fence_in:
            assert self.fence_open or self.cycle <= self.fence_done_cycle + 1, \
                f"cycle {self.cycle}: fence clear refused with the held entry free"
            sample_case("fence_busy")
        if self.sweep_offer is not None and not sweep_in and self.sweeps_open == WIN_SWEEP:
            sample_case("sweep_full")
        if self.sweep_offer is not None and self.cmd_offer is not None and (sweep_in or command_in):
            sample_case("sweep_with_command")
        if fence_in:
            self._admit_internal(OP_FENCE_CLEAR, self.fence_offer, 0)
            self.fence_offer = None
            self.fence_open += 1
        if sweep_in:
            assert self.sweeps_open < WIN_SWEEP, f"cycle {self.cycle}: a fifth sweep admitted"
            kind, block, owner = self.sweep_offer
            self._admit_internal(kind, block, owner)
            self.sweep_offer = None
            self.sweeps_open += 1
        if int(dut.order_sweep_done_valid.value):
            done = g.sweep_done.unpack(self._value(dut.order_sweep_done, "sweep done"))
            result = (done["fenced"], done["freed"])
            self.note(f"sweep done {result}")
            assert result in self.sweep_results, \
                f"cycle {self.cycle}: sweep done {result}, results waiting {self.sweep_results}"
            self.sweep_results.remove(result)
            self.sweep_dones += 1

        armed = [slot for slot, _ in self.stash if self.leaf.get(slot)[0] == ARMED]
        assert not armed, f"cycle {self.cycle}: stash holds slot {armed[0]}, which is ARMED"
        if int(dut.order_alloc_stash_take.value):
            assert self.stash, f"cycle {self.cycle}: stash take while the head is not valid"
            slot, gen = self.stash.popleft()
            self._check_take(slot, gen)
            self.takes.append((slot, gen, self.cycle))
            self.note(f"stash take slot {slot} gen {gen}")
            block = slot >> self.g.d_bits
            if any(o.kind == OP_FENCE_CLEAR and o.state != "done"
                   for o in self.ref.pending(block)):
                sample_case("start_behind_clear")

        # The window commits an operation to the leaf cache when it enters the
        # issue buffer, which may be some cycles before its handshake.
        picked = int(dut.issue.value)
        if picked:
            self.picked[picked.bit_length() - 1] = self.cycle

        if int(dut.order_lcache_op_valid.value):
            payload = self._value(dut.order_lcache_op, "leaf op")
            if self.op_held is not None:
                assert payload == self.op_held, \
                    f"cycle {self.cycle}: leaf op changed while valid waited for ready"
            self.op_held = None if self.op_ready else payload
            if self.op_ready:
                self._issue(g.leaf_op.unpack(payload))
        else:
            assert self.op_held is None, f"cycle {self.cycle}: leaf op valid dropped before ready"

        if self.result_offer is not None:
            self._apply_result(*self.result_offer)
        if self.fill_offer is not None:
            self._apply_fill(self.fill_offer)

        # a START may be answered FULL for any cycle of its wait with full high
        if self.full_driven:
            for o in self.waiting_starts:
                o.full_seen = True
        if int(dut.order_ingress_cpl_valid.value):
            self._completion(g.completion.unpack(self._value(dut.order_ingress_cpl, "completion")))
        if int(dut.order_root_retire_valid.value):
            self._retire(self._value(dut.order_root_retire, "retire"))

    def _value(self, signal, what):
        assert signal.value.is_resolvable, f"cycle {self.cycle}: {what} has X or Z"
        return int(signal.value)

    # ------------------------------------------------------------------------
    # Admission
    # ------------------------------------------------------------------------

    def _admit_expire(self, with_command):
        block, deadline = self.expire_offer
        o = self.ref.new(OP_EXPIRE, self.cycle, block=block, deadline=deadline)
        self.ref.admit(o, self.cycle, 0)
        self.all.append(o)
        self.note(f"admit {o}")
        self.expire_open = o
        self.expire_offer = None
        if self.cmd_blocked >= 8:
            sample_case("full_expire")
        if (with_command and self.cmd_offer["opcode"] != OPC_START
                and self.cmd_offer["block"] == block):
            sample_case("expire_with_command")

    def _admit_internal(self, kind, block, owner):
        o = self.ref.new(kind, self.cycle, block=block, owner=owner)
        self.ref.admit(o, self.cycle, 1)
        self.all.append(o)
        self.note(f"admit {o}")

    def _admit_harvest(self):
        o = self.ref.new(OP_HARVEST, self.cycle, block=self.harvest_offer)
        self.ref.admit(o, self.cycle, 1)
        self.all.append(o)
        self.note(f"admit {o}")
        self.harvest_offer = None
        if self.cmd_blocked >= 8 and len(self.waiting_starts) >= 8:
            sample_case("full_harvest")

    def _admit_command(self):
        c = self.cmd_offer
        self.cmd_offer = None
        kind = KIND_OF_OPCODE[c["opcode"]]
        if kind == OP_START and self.leaf.fenced and self.stash:
            if self.stash[0][0] >> self.g.d_bits in self.leaf.fenced:
                sample_case("fenced_start")
        o = self.ref.new(kind, self.cycle, port=c["port"], rob=c["rob"], owner=c["owner"],
                         slot=c["handle"] & 0xFFFFF, gen=c["handle"] >> 20,
                         deadline=c["deadline"], tag=c["tag"], gate_id=c["gate_id"])
        self.all.append(o)
        self.note(f"admit {o}")
        self.operations[(o.port, o.rob)] = o
        if kind == OP_START:
            self.waiting_starts.append(o)
            return
        o.block = o.slot >> self.g.d_bits
        queue = self.ref.pending(o.block)
        if kind == OP_RESTART and len(queue) >= 2:
            before, older = queue[-1], queue[-2]
            if (before.kind == OP_EXPIRE and older.kind == OP_RESTART and not older.issued
                    and (older.slot, older.gen) == (o.slot, o.gen)):
                sample_case("restart_expire_restart")
        self.ref.admit(o, self.cycle, 1)

    def _place_start(self, o, slot, gen):
        """Give a waiting START the stash slot it took, which also fixes its
        place in the block's order."""
        for index, (take_slot, take_gen, cycle) in enumerate(self.takes):
            if (take_slot, take_gen) == (slot, gen):
                del self.takes[index]
                break
        else:
            raise AssertionError(f"{o} carries slot {slot} gen {gen}, which no stash take "
                                 f"handed out (open takes {list(self.takes)})")
        self.waiting_starts.remove(o)
        o.slot, o.gen, o.block = slot, gen, slot >> self.g.d_bits
        self.ref.admit(o, cycle, 1)
        overtaken = self.ref.younger_issued(o)
        assert not overtaken, f"{o} took its slot at cycle {cycle}, but the younger " \
                              f"{overtaken[0]} of its block was issued first"

    # ------------------------------------------------------------------------
    # Issue and leaf results
    # ------------------------------------------------------------------------

    def _issue(self, op):
        self.last_progress = self.cycle
        assert op["kind"] in OP_NAMES, f"issue of unknown kind {op['kind']}"
        assert op["win"] not in self.by_win, f"window entry {op['win']} issued twice"
        if op["kind"] == OP_START:
            slot = (op["block"] << self.g.d_bits) | op["offset"]
            starts = [o for o in self.waiting_starts if o.gate_id == op["gate_id"]]
            if starts:
                self._place_start(starts[0], slot, op["gen"])
        self.note(f"issue {op_text(op)}")
        group = self.ref.match_issue(op, self.picked.get(op["win"], self.cycle))
        head, last = group[0], group[-1]
        if len(group) == 1 and head.retired:
            raise AssertionError(f"{head} issued on its own after its gate entry was retired")
        for older in group[:-1]:
            older.state = "merged"
            older.merged_into = last
        last.merged = group[:-1]
        if len(group) > 1:
            sample_merge(len(group))
        if op["replay"]:
            sample_replay(OP_NAMES[head.kind])
        last.state = "inflight"
        last.issued = True
        last.win = op["win"]
        for member in group:
            member.issued = True
        low, high = self.knobs["latency"]
        self.leaf_fifo.append((self.cycle + self.rng.randint(low, high), op, last))
        self.by_win[op["win"]] = last

    def _decide(self, op, o):
        """The leaf cache's verdict on the oldest issued operation."""
        block = o.block
        k = self.knobs
        if op["replay"]:
            assert self.replays.get(block, 0) > 0, f"{o}: replay without a pending fill"
            self.replays[block] -= 1
            return RES_DONE
        # The leaf cache sees operations in the order they arrive: one retries
        # while an operation of its block that arrived before it awaits its
        # reissue, because executing it would overtake that one. A reissue
        # keeps the place of its first arrival.
        retried = self.retried.setdefault(block, {})
        rank = retried.pop(op["win"], None)
        if rank is None:
            rank = self.arrivals
            self.arrivals += 1
        if any(earlier < rank for earlier in retried.values()):
            retried[op["win"]] = rank
            return RES_RETRY
        verdict = self._verdict(block)
        if verdict == RES_RETRY:
            retried[op["win"]] = rank
        return verdict

    def _verdict(self, block):
        k = self.knobs
        if block in self.mshr:
            return RES_PARKED
        if block not in self.touched:
            self.touched.add(block)
            if self.rng.random() < k["hit"]:
                self.resident.add(block)
        if block in self.resident:
            return RES_RETRY if self.replays.get(block, 0) else RES_DONE
        if len(self.mshr) < k["mshrs"] and self.rng.random() < k["park"]:
            low, high = k["fill"]
            self.mshr[block] = self.cycle + self.rng.randint(low, high)
            return RES_PARKED
        return RES_RETRY

    def _apply_result(self, op, o, result, status):
        """The window took this result at the edge just sampled."""
        del self.by_win[op["win"]]
        self.note(f"result {RESULTS[result]} status {status:#x} for {o}")
        sample_result(OP_NAMES[o.kind], RESULTS[result])
        if result == RES_PARKED:
            o.state, o.state_cycle = "parked", self.cycle
        elif result == RES_RETRY:
            o.state, o.state_cycle = "retry", self.cycle
        else:
            older = self.ref.older_open(o)
            assert not older, f"{o} executed before older operations of its block: " \
                              f"{[f'{x} {x.state}' for x in older[:4]]}"
            o.state = "done"
            o.status = status
            for older in o.merged:
                older.status = status
            if o.kind == OP_EXPIRE:
                self.expire_open = None
            if o.kind == OP_HARVEST:
                self.harvests_open -= 1
            if o.kind == OP_FENCE_CLEAR:
                self.fence_open -= 1
                self.fence_done_cycle = self.cycle
            if o.kind in (OP_SWEEP, OP_REBUILD):
                self.sweeps_open -= 1
                self.sweep_results.append((int(status == ST_FENCED), o.freed))
            self._release_gate(o)

    def _apply_fill(self, block):
        self.note(f"fill notice block {block}")
        for o in self.ref.pending(block):
            if o.state == "parked":
                o.state, o.state_cycle = "notified", self.cycle

    def _release_gate(self, o):
        """A gate entry is reused once its command has completed and the
        entry came back, by a marker of its own operation or by the window."""
        if o.kind not in (OP_START, OP_RESTART) or o.gate_freed or not o.completions:
            return
        if o.retired or (o.state == "done" and o.merged_into is None):
            o.gate_freed = True
            self.gate_free.append(o.gate_id)

    # ------------------------------------------------------------------------
    # Completions and gate retirement
    # ------------------------------------------------------------------------

    def _completion(self, c):
        self.last_progress = self.cycle
        key = (c["port"], c["rob"])
        self.note(f"completion {c}")
        o = self.operations.get(key)
        assert o is not None, f"cycle {self.cycle}: completion for port {key[0]} rob " \
                              f"{key[1]} with no command in flight"
        assert o.completions == 0, f"{o} completed twice"
        o.completions = 1
        del self.operations[key]
        self.rob_free.append(key)
        status = c["status"]
        sample_status(status)
        if o.kind == OP_START:
            if status == ST_FULL:
                assert c["handle"] == 0, f"{o}: FULL with handle {c['handle']:#x}"
                assert o in self.waiting_starts, f"{o}: FULL after it took a slot"
                assert o.full_seen, f"{o}: FULL, but full was low for all of its wait"
                self.waiting_starts.remove(o)
                o.outcome = "full"
                o.state = "done"
                self._release_gate(o)
                return
            assert status == ST_OK, f"{o}: START completed with status {status:#x}"
            slot, gen = c["handle"] & 0xFFFFF, c["handle"] >> 20
            if o in self.waiting_starts:
                self._place_start(o, slot, gen)
            assert (slot, gen) == (o.slot, o.gen), \
                f"{o}: completion handle slot {slot} gen {gen}, but its leaf write has " \
                f"slot {o.slot} gen {o.gen}"
            self.live.append((o.slot, o.gen, o.owner))
            self._release_gate(o)
            return
        carrier = o.merged_into or o
        assert carrier.state == "done" and carrier.status is not None, \
            f"{o} completed before its leaf operation was done ({carrier.state})"
        assert status == carrier.status, \
            f"{o}: completion status {status:#x}, leaf status {carrier.status:#x}"
        assert c["handle"] == o.handle, \
            f"{o}: completion handle {c['handle']:#x}, command handle {o.handle:#x}"
        self._release_gate(o)

    def _retire(self, gate_id):
        holders = [o for o in self.all if o.kind in (OP_START, OP_RESTART)
                   and o.gate_id == gate_id and not o.gate_freed]
        assert len(holders) == 1, f"cycle {self.cycle}: gate entry {gate_id} retired, " \
                                  f"held by {[str(o) for o in holders]}"
        o = holders[0]
        self.note(f"retire gate {gate_id} of {o}")
        if o.kind == OP_START:
            assert o.outcome == "full" or o in self.waiting_starts, \
                f"{o}: gate entry retired by the window after the START took a slot"
        else:
            assert o.state == "merged" or not o.issued, \
                f"{o}: gate entry retired by the window, but the RESTART was issued " \
                f"on its own ({o.state})"
        o.retired += 1
        self._release_gate(o)

    # ------------------------------------------------------------------------
    # Drive the next cycle
    # ------------------------------------------------------------------------

    def _drive(self):
        dut = self.dut
        g = self.g
        rng = self.rng
        k = self.knobs

        # leaf cache: one result and one fill notice at most
        self.result_offer = None
        if self.leaf_fifo and self.leaf_fifo[0][0] <= self.cycle:
            _, op, o = self.leaf_fifo.popleft()
            result = self._decide(op, o)
            status = ST_OK
            if result == RES_PARKED:
                self.parked[o.block] = self.parked.get(o.block, 0) + 1
                self.last_parked[o.block] = self.cycle
            freed = 0
            if result == RES_DONE:
                status, freed = self._execute(o)
            self.result_offer = (op, o, result, status)
            dut.lcache_order_result.value = g.result.pack(win=op["win"], result=result,
                                                          status=status, freed=freed)
        dut.lcache_order_result_valid.value = int(self.result_offer is not None)

        self.fill_offer = None
        for block, due in sorted(self.mshr.items(), key=lambda item: item[1]):
            if due <= self.cycle and self.last_parked.get(block, -1) < self.cycle:
                del self.mshr[block]
                self.resident.add(block)
                self.replays[block] = self.parked.pop(block, 0)
                self.fill_offer = block
                dut.lcache_order_fill.value = g.fill.pack(block=block)
                break
        dut.lcache_order_fill_valid.value = int(self.fill_offer is not None)
        if self.resident and rng.random() < k["evict"]:
            block = rng.choice(sorted(self.resident))
            busy = any(item[2].block == block for item in self.leaf_fifo)
            if not self.replays.get(block) and not busy:
                self.resident.discard(block)

        self.op_ready = int(rng.random() < k["op_ready"])
        dut.lcache_order_op_ready.value = self.op_ready

        # A fill error fences a block at the leaf. Its notice reaches the
        # allocator before the stash head is shown again.
        if rng.random() < k["fence"]:
            self.fence_block(rng.choice(self.hot_blocks))
        self._apply_fences()

        # allocator
        dut.alloc_order_stash_valid.value = int(bool(self.stash))
        if self.stash:
            slot, gen = self.stash[0]
            dut.alloc_order_stash.value = g.stash.pack(slot=slot, gen=gen)
        # The free-count root is zero once no FREE entry is left outside fenced
        # blocks.
        used = sum(1 for entry in self.leaf.entries.values() if entry[0] != 0)
        fenced_free = sum(1 for block in self.leaf.fenced
                          for slot in range(block * g.d, block * g.d + g.d)
                          if self.leaf.get(slot)[0] == 0)
        self.full_driven = int(not self.stash and (k["full"] or used + fenced_free
                                                   == g.blocks * g.d))
        dut.alloc_order_full.value = self.full_driven
        if self.harvest_offer is None and self.harvest_requests:
            self.harvest_offer = self.harvest_requests.popleft()
            self.harvests_open += 1
        if (self.harvest_offer is None and k["harvest"]
                and len(self.stash) + HARVEST_TAKE * (self.harvests_open + 1) <= STASH_DEPTH
                and rng.random() < 0.2):
            self.harvest_offer = self._pick_harvest()
            if self.harvest_offer is not None:
                self.harvests_open += 1
        dut.alloc_order_harvest_valid.value = int(self.harvest_offer is not None)
        if self.harvest_offer is not None:
            dut.alloc_order_harvest.value = g.harvest.pack(block=self.harvest_offer)

        # fence clears and sweep steps
        if self.fence_offer is None and self.fence_requests:
            self.fence_offer = self.fence_requests.popleft()
        elif self.fence_offer is None and rng.random() < k["fence_clear"]:
            fenced = sorted(self.leaf.fenced)
            self.fence_offer = rng.choice(fenced) if fenced and rng.random() < 0.8 \
                else rng.choice(self.hot_blocks)
        dut.csr_order_fence_valid.value = int(self.fence_offer is not None)
        if self.fence_offer is not None:
            dut.csr_order_fence.value = g.fence_clear.pack(block=self.fence_offer)
        if self.sweep_offer is None and rng.random() < k["sweep"]:
            self.sweep_offer = (OP_SWEEP if rng.random() < 0.7 else OP_REBUILD,
                                rng.choice(self.hot_blocks), rng.randrange(4))
        dut.sweep_order_op_valid.value = int(self.sweep_offer is not None)
        if self.sweep_offer is not None:
            kind, block, owner = self.sweep_offer
            dut.sweep_order_op.value = g.sweep_op.pack(kind=kind, block=block, owner=owner)

        # root, one EXPIRE outstanding at most
        if self.expire_offer is None and self.expire_open is None:
            if self.expire_request is not None:
                self.expire_offer, self.expire_request = self.expire_request, None
            elif rng.random() < k["expire"]:
                self.expire_offer = self._pick_expire()
        dut.root_order_expire_valid.value = int(self.expire_offer is not None)
        if self.expire_offer is not None:
            block, deadline = self.expire_offer
            dut.root_order_expire.value = g.expire.pack(block=block, deadline=deadline)

        # ingress
        if self.cmd_offer is None and self.commands:
            self.cmd_offer = self._prepare(self.commands[0])
            if self.cmd_offer is not None:
                self.commands.popleft()
        dut.ingress_order_cmd_valid.value = int(self.cmd_offer is not None)
        if self.cmd_offer is not None:
            dut.ingress_order_cmd.value = g.win_cmd.pack(**self.cmd_offer)

    def fence_block(self, block, notice=True):
        """Fence a block at the leaf from the next cycle on. With the notice, the
        allocator drops the block's stash slots as well; without it, the notice
        is still on its way."""
        self.fence_pending.append((block, notice))

    def fence_notice(self, block, delay):
        """The allocator's fence notice of a block fenced earlier, delay
        cycles from now: the block's slots leave the stash then."""
        self.notices.append((self.cycle + delay, block))

    def _apply_fences(self):
        for block, notice in self.fence_pending:
            self.leaf.fenced.add(block)
            if notice:
                self.stash = deque(item for item in self.stash
                                   if item[0] >> self.g.d_bits != block)
        self.fence_pending = []
        due = [block for cycle, block in self.notices if cycle <= self.cycle]
        self.notices = [(cycle, block) for cycle, block in self.notices if cycle > self.cycle]
        for block in due:
            self.note(f"fence notice block {block}")
            self.stash = deque(item for item in self.stash
                               if item[0] >> self.g.d_bits != block)

    def _check_take(self, slot, gen):
        """A handle is never handed out while its slot holds a live timer or
        belongs to another START whose leaf write is still to come."""
        state = self.leaf.get(slot)[0]
        assert state != ARMED, \
            f"cycle {self.cycle}: slot {slot} gen {gen} handed out while it holds live timer " \
            f"gen {self.leaf.get(slot)[1]}"
        held = [f"take at cycle {cycle}" for take_slot, _, cycle in self.takes
                if take_slot == slot]
        held += [str(o) for o in self.all if o.kind == OP_START and o.slot == slot
                 and o not in self.waiting_starts and o.state not in ("done", "merged")]
        assert not held, \
            f"cycle {self.cycle}: slot {slot} gen {gen} handed out while {held[0]} holds it"

    def race_harvest(self, block):
        """Ask for a HARVEST of the block, as an allocator that has not yet
        heard of its fence would."""
        self.harvest_requests.append(block)

    def plant_slot(self, block):
        """A RESERVED slot of the block at the head of the stash, as a harvest
        of the block before its fence would leave it."""
        d = self.g.d
        for offset in self.rng.sample(range(d), d):
            slot = block * d + offset
            state, gen = self.leaf.get(slot)[:2]
            if state == 0 and len(self.stash) < STASH_DEPTH and \
                    all(s != slot for s, _ in self.stash):
                self.leaf.set(slot, RESERVED, gen)
                self.stash.appendleft((slot, (gen + 1) & GEN_MASK))
                return slot
        return None

    def _execute(self, o):
        status, taken = self.leaf.execute(o, self.rng)
        if o.kind in (OP_SWEEP, OP_REBUILD):
            o.freed = taken
            return status, taken
        for slot, gen in taken:
            self.stash.append((slot, gen))
        return status, 0

    def _pick_harvest(self):
        """A hot block with a FREE entry, as the free counts would show, or
        any block once the hot ones are used up."""
        d = self.g.d
        for _ in range(4):
            block = self.rng.choice(self.hot_blocks)
            if block not in self.leaf.fenced and \
                    any(self.leaf.get(slot)[0] == 0 for slot in range(block * d, block * d + d)):
                return block
        open_blocks = [b for b in range(self.g.blocks) if b not in self.leaf.fenced]
        return self.rng.choice(open_blocks) if open_blocks else None

    def _pick_expire(self):
        block = self.rng.choice(self.hot_blocks)
        armed = [e[3] for slot, e in self.leaf.entries.items()
                 if slot >> self.g.d_bits == block and e[0] == ARMED]
        deadline = self.rng.choice(armed) if armed and self.rng.random() < 0.8 \
            else self.rng.getrandbits(32)
        return block, deadline

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def _prepare(self, request):
        """Bind a queued request to a response slot, a gate entry and, for
        STOP and RESTART, a handle; None while it has to wait."""
        if not self.rob_free:
            return None
        opcode = request["opcode"]
        needs_gate = opcode in (OPC_START, OPC_RESTART)
        if needs_gate and not self.gate_free:
            return None
        handle = request.get("handle")
        owner = request.get("owner", self.rng.randrange(4))
        if opcode != OPC_START and handle is None:
            handle, picked = self._pick_handle(request)
            owner = owner if picked is None else picked
            if handle is None:
                opcode, needs_gate = OPC_START, True
                if not self.gate_free:
                    return None
        port, rob = self.rob_free.pop(self.rng.randrange(len(self.rob_free)))
        gate_id = self.gate_free.pop(self.rng.randrange(len(self.gate_free))) if needs_gate else 0
        return {"opcode": opcode, "port": port, "rob": rob, "owner": owner,
                "handle": handle or 0, "deadline": request.get("deadline",
                                                               self.rng.getrandbits(32)),
                "tag": self.rng.getrandbits(12), "gate_id": gate_id, "block":
                (handle or 0) >> self.g.d_bits & (self.g.blocks - 1)}

    def _pick_handle(self, request):
        rng = self.rng
        if not self.live:
            return None, None
        slot, gen, owner = rng.choice(self.live[-24:])
        roll = rng.random()
        if roll < 0.1:
            gen = (gen - 1) & GEN_MASK
        elif roll < 0.2:
            owner = (owner + 1) % 64
        return handle_of(gen, slot), owner

    def queue_random(self, count, mix=(0.3, 0.3, 0.4)):
        for _ in range(count):
            roll = self.rng.random()
            opcode = OPC_START if roll < mix[0] else OPC_STOP if roll < mix[0] + mix[1] \
                else OPC_RESTART
            self.commands.append({"opcode": opcode})

    def seed_stash(self, count):
        """Plant RESERVED slots in the hot blocks, as harvests would have."""
        for _ in range(count):
            block = self.rng.choice(self.hot_blocks)
            slot = block * self.g.d + self.rng.randrange(self.g.d)
            state, gen = self.leaf.get(slot)[:2]
            if state == 0 and len(self.stash) < STASH_DEPTH and \
                    all(s != slot for s, _ in self.stash):
                self.leaf.set(slot, RESERVED, gen)
                self.stash.append((slot, (gen + 1) & GEN_MASK))

    # ------------------------------------------------------------------------
    # Run and drain
    # ------------------------------------------------------------------------

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), \
            f"cycle {self.cycle}: no {what} within {limit} cycles (offer {self.cmd_offer}, " \
            f"{len(self.commands)} queued, {len(self.rob_free)} response slots and " \
            f"{len(self.gate_free)} gate entries free)"

    def request_expire(self, block, deadline):
        """Have the root offer this EXPIRE once no other is outstanding."""
        self.expire_request = (block, deadline)

    async def expire_idle(self, limit=2000):
        waited = 0
        while self.expire_request or self.expire_offer or self.expire_open:
            assert waited < limit, f"EXPIRE still outstanding after {limit} cycles"
            await self.step()
            waited += 1

    async def drain(self, limit=20000):
        """Run until every operation has ended, then check the books."""
        self.set_knobs(expire=0.0, harvest=self.knobs["harvest"], full=self.knobs["full"],
                       op_ready=0.9, evict=0.0, fence=0.0, fence_clear=0.0, sweep=0.0)
        waited = 0
        while True:
            # harvests stop once no START waits, so none is left in flight
            if not (self.commands or self.cmd_offer or self.waiting_starts):
                self.knobs["harvest"] = False
            if not (self.commands or self.cmd_offer or self.expire_request or self.expire_offer
                    or self.harvest_offer or self.fence_offer or self.sweep_offer
                    or self.fence_requests or self.harvest_requests
                    or any(o.state not in ("done", "merged") for o in self.all)
                    or any(o.completions == 0 and o.is_command for o in self.all)):
                break
            if waited >= limit:
                self.dut._log.error("last events:\n  " + "\n  ".join(self.trace))
            assert waited < limit, \
                f"drain did not end: harvest offer {self.harvest_offer}, " \
                f"{self.harvests_open} harvests open, stash {len(self.stash)}, " \
                f"{len(self.commands)} commands queued, open: " + ", ".join(
                    f"{o} {o.state}" for o in self.all if o.state not in ("done", "merged"))[:400]
            await self.step()
            waited += 1
        for _ in range(20):
            await self.step()
        self.check_books()

    def check_books(self):
        for o in self.all:
            if o.is_command:
                assert o.completions == 1, f"{o}: {o.completions} completions"
            expected_retire = int(o.outcome == "full" or (o.kind == OP_RESTART
                                                           and o.merged_into is not None))
            if o.kind in (OP_START, OP_RESTART):
                assert o.retired == expected_retire, \
                    f"{o}: gate entry retired {o.retired} times by the window, " \
                    f"expected {expected_retire}"
        assert not self.by_win and not self.leaf_fifo, "operations still in the leaf cache"
        sweeps = sum(o.kind in (OP_SWEEP, OP_REBUILD) for o in self.all)
        assert not self.sweep_results and self.sweep_dones == sweeps, \
            f"{sweeps} sweep operations, {self.sweep_dones} done, {self.sweep_results} unreported"
        assert not int(self.dut.order_lcache_op_valid.value) or not self.op_ready, \
            "window issues after every operation ended"


# ----------------------------------------------------------------------------
# pyuvm environment
# ----------------------------------------------------------------------------


class OrderEnv(uvm_env):
    def build_phase(self):
        self.bench = OrderBench(cocotb.top, int(cocotb.RANDOM_SEED))
