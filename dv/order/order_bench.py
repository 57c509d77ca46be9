# ============================================================================
# order_bench.py
# Drivers, leaf-cache responder and scoreboard around utm_order
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from order_model import (GEN_MASK, OP_EXPIRE, OP_FENCE_CLEAR, OP_HARVEST, OP_REBUILD,
                         OP_RESTART, OP_START, OP_STOP, OP_SWEEP, OPC_START, OPC_STOP, RES_DONE,
                         RES_PARKED, RES_RETRY, ST_FENCED, ST_FULL, ST_OK, Formats, Geometry,
                         Leaf, handle_of)


class Command:
    def __init__(self, opcode, slot=0, gen=0, owner=0, deadline=0, tag=0, port=0):
        self.opcode = opcode
        self.slot = slot
        self.gen = gen
        self.owner = owner
        self.deadline = deadline
        self.tag = tag
        self.port = port
        self.rob = None
        self.gate_id = None
        self.expected = None
        self.completion = None
        self.accept_cycle = None


class Responder:
    """Leaf cache as the window sees it: hits, misses, parks, fills and retries."""

    def __init__(self, bench):
        self.bench = bench
        self.leaf = Leaf(bench.geometry)
        self.random = bench.random
        self.ready_rate = 1.0
        self.latency = (1, 4)
        self.miss_rate = 0.0
        self.evict_rate = 0.0
        self.fill_latency = (10, 40)
        self.mshrs = 4
        self.resident = set(range(bench.geometry.blocks))
        self.mshr = {}
        self.parked = {}
        self.parked_unsent = {}
        self.replays = {}
        self.records = []
        self.result_log = []
        self.results = deque()
        self.fills = deque()
        self.executed = []
        self.issued = []
        self.open_blocks = {}
        self.retries = 0

    def accept(self, cycle, op):
        block, win = op["block"], op["win"]
        self.issued.append(op)

        # Operations of one block may be open together. A RES_RETRY leaves a
        # record of its block, which retries every later operation of the
        # block but replays and the retried one itself, until it has been
        # checked against the first operation handed over after the cycle in
        # which the window saw that result. A retry by a record leaves none.
        opened = self.open_blocks.setdefault(block, [])
        if win not in opened:
            opened.append(win)
        shadow = not op["replay"] and any(b == block and w != win
                                          for b, w, _ in self.records)
        self.records = [(b, w, v) for b, w, v in self.records
                        if v[0] is None or v[0] >= cycle]
        if shadow:
            self.retries += 1
            return self.respond(cycle, win, RES_RETRY, block=block)
        if block in self.mshr:
            self.parked[block] = self.parked.get(block, 0) + 1
            self.parked_unsent[block] = self.parked_unsent.get(block, 0) + 1
            return self.respond(cycle, win, RES_PARKED, block=block)
        if self.replays.get(block, 0):
            if op["replay"]:
                self.replays[block] -= 1
            else:
                return self.retry(cycle, win, block)
        elif block not in self.resident or self.random.random() < self.miss_rate:
            self.resident.discard(block)
            if len(self.mshr) >= self.mshrs:
                return self.retry(cycle, win, block)
            self.mshr[block] = cycle + self.random.randint(*self.fill_latency)
            self.parked[block] = 1
            self.parked_unsent[block] = self.parked_unsent.get(block, 0) + 1
            return self.respond(cycle, win, RES_PARKED, block=block)
        return self.respond(cycle, win, RES_DONE, status=self.execute(op), block=block)

    def execute(self, op):
        leaf = self.leaf
        slot = op["block"] * self.bench.geometry.d + op["offset"]
        self.executed.append(op)
        kind = op["kind"]
        if kind in (OP_START, OP_EXPIRE, OP_HARVEST, OP_FENCE_CLEAR, OP_SWEEP, OP_REBUILD):
            self.bench.leaf_owed -= 1
        if kind == OP_FENCE_CLEAR:
            return leaf.fence_clear(op["block"])
        if kind in (OP_SWEEP, OP_REBUILD):
            return leaf.sweep(op["block"], op["owner"], rebuild=kind == OP_REBUILD)
        if kind == OP_START:
            return leaf.start(slot, op["gen"], op["owner"], op["deadline"], op["tag"])
        if kind == OP_STOP:
            return leaf.stop(slot, op["gen"], op["owner"])
        if kind == OP_RESTART:
            return leaf.restart(slot, op["gen"], op["owner"], op["deadline"])
        if kind == OP_EXPIRE:
            return leaf.expire(op["block"], op["deadline"])
        if kind == OP_HARVEST:
            start = self.bench.harvest_starts[op["block"]].popleft()
            self.bench.harvested.append((op["block"], leaf.harvest(op["block"], start)))
            return ST_OK
        raise AssertionError(f"unknown operation kind {kind}")

    def retry(self, cycle, win, block):
        self.retries += 1
        verdict = [None]
        self.records.append((block, win, verdict))
        self.respond(cycle, win, RES_RETRY, block=block, verdict=verdict)

    def respond(self, cycle, win, result, status=0, block=None, verdict=None):
        due = max(cycle + self.random.randint(*self.latency),
                  self.results[-1][0] + 1 if self.results else 0)
        self.results.append((due, win, result, status, block, verdict))

    def result_due(self, cycle):
        if self.results and self.results[0][0] <= cycle:
            _, win, result, status, block, verdict = self.results.popleft()
            self.result_log.append((cycle, win, result))
            if result == RES_PARKED:
                self.parked_unsent[block] -= 1
            if result == RES_DONE and win in self.open_blocks.get(block, []):
                self.open_blocks[block].remove(win)
                if not self.open_blocks[block]:
                    del self.open_blocks[block]
            if verdict is not None:
                verdict[0] = cycle
            if not isinstance(status, tuple):
                status = (status, 0)
            return win, result, status
        return None

    def fill_due(self, cycle):
        for block, due in list(self.mshr.items()):
            if due <= cycle:
                del self.mshr[block]
                self.resident.add(block)
                self.replays[block] = self.parked.pop(block, 0)
                self.fills.append(block)
        for block in list(self.fills):
            if self.parked_unsent.get(block, 0) == 0:
                self.fills.remove(block)
                return block
        return None

    def evict(self):
        if self.random.random() >= self.evict_rate:
            return
        busy = set(self.mshr) | set(self.fills) | {b for b, n in self.replays.items() if n}
        busy |= {op["block"] for op in self.issued[-8:]}
        candidates = sorted(self.resident - busy)
        if candidates:
            self.resident.discard(self.random.choice(candidates))


class OrderBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.geometry = Geometry()
        self.formats = Formats(self.geometry)
        self.random = random.Random(seed)
        self.responder = Responder(self)
        self.reference = Leaf(self.geometry)
        self.cycle = 0

        # stimulus
        self.fence_clears = deque()
        self.sweeps = deque()
        self.sweep_expected = []
        self.sweep_done = []
        self.sweeps_accepted = 0
        self.commands = deque()
        self.expires = deque()
        self.harvests = deque()
        self.stash = deque()
        self.full = 0
        self.cmd_gap = 0.0
        self.ports_rob = [deque(range(16)) for _ in range(self.geometry.ports)]
        self.gates = deque(range(64))

        # observed
        self.accepted = []
        self.waiting = deque()
        self.open = {}
        self.retired = []
        self.gate_ends = {}
        self.issue_log = []
        self.expire_entered = []
        self.harvested = []
        self.credit_offers = 0
        self.credit_offered = False
        self.credits_held = 0
        self.taken = []
        self.errors = []
        self.cpl_cycles = {}
        self.gate_ops = {}
        self.gates_open = set()
        self.harvest_starts = {}
        self.leaf_owed = 0
        self.op_shown = None
        self.ops_held = False
        self.stopped = False
        self.auto_stash = False
        self.full_cycle = -100

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------

    async def start(self, clock=True):
        """Reset and start the cycle loop, which drives from the release on."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await RisingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        for name in ("ingress_order_cmd_valid", "root_order_expire_valid",
                     "alloc_order_stash_valid", "alloc_order_full", "alloc_order_harvest_valid",
                     "lcache_order_op_ready", "lcache_order_result_valid",
                     "lcache_order_fill_valid", "csr_order_fence_valid",
                     "sweep_order_op_valid"):
            getattr(dut, name).value = 0
        for name in ("ingress_order_cmd", "root_order_expire", "alloc_order_stash",
                     "alloc_order_harvest", "lcache_order_result", "lcache_order_fill",
                     "csr_order_fence", "sweep_order_op"):
            getattr(dut, name).value = 0

    def free_slot(self, slot, gen):
        """Offer a slot through the stash, RESERVED in both leaf copies."""
        self.reference.reserve(slot)
        self.responder.leaf.reserve(slot)
        self.reference.entry(slot).gen = gen
        self.responder.leaf.entry(slot).gen = gen
        self.stash.append((slot, (gen + 1) & GEN_MASK))

    def refill(self):
        """Offer a slot that both leaf copies hold FREE with one generation."""
        geometry = self.geometry
        for _ in range(4):
            slot = self.random.randrange(geometry.blocks * geometry.d)
            mine, theirs = self.reference.entry(slot), self.responder.leaf.entry(slot)
            if mine.state == theirs.state == 0 and mine.gen == theirs.gen:
                self.free_slot(slot, mine.gen)
                return

    def arm(self, slot, gen, owner, deadline, tag=0):
        """Place a live timer in both leaf copies, as if started earlier."""
        for leaf in (self.reference, self.responder.leaf):
            leaf.start(slot, gen, owner, deadline, tag)

    def fence(self, block):
        """Fence a block in both leaf copies, as a fill error would."""
        self.reference.fenced.add(block)
        self.responder.leaf.fenced.add(block)

    def send(self, command):
        self.commands.append(command)
        return command

    def plug(self):
        """Fill both places of the issue buffer with STOPs of unused slots on the
        last two blocks, so that later operations wait in the window while
        operations are held. They use the last ports, which tests fill last."""
        blocks = self.geometry.blocks
        ports = self.geometry.ports
        return [self.send(Command(OPC_STOP, slot=(blocks - 1 - k) * self.geometry.d, gen=0,
                                  owner=0, port=(ports - 1 - k) % ports))
                for k in range(2)]

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------

    async def run(self):
        dut = self.dut
        f = self.formats
        resp = self.responder
        current = None
        while not self.stopped:
            if self.cycle:
                await FallingEdge(dut.clk)
                if self.stopped:
                    break
            self.cycle += 1
            cycle = self.cycle

            # command
            if current is None and self.commands and self.random.random() >= self.cmd_gap:
                candidate = self.commands[0]
                need_gate = candidate.opcode != OPC_STOP
                if self.ports_rob[candidate.port] and (self.gates or not need_gate):
                    current = self.commands.popleft()
                    current.rob = self.ports_rob[current.port].popleft()
                    current.gate_id = self.gates.popleft() if need_gate else 0
            dut.ingress_order_cmd_valid.value = int(current is not None)
            if current is not None:
                handle = handle_of(current.gen, current.slot)
                dut.ingress_order_cmd.value = f.win_cmd.pack(
                    opcode=current.opcode, port=current.port, rob=current.rob,
                    owner=current.owner, handle=handle, deadline=current.deadline,
                    tag=current.tag, gate_id=current.gate_id)

            # expiry, harvest, stash
            if self.auto_stash:
                if len(self.stash) < 2:
                    self.refill()
                self.full = int(not self.stash and not any(
                    e.state == 0 for e in self.reference.entries.values())
                    and len(self.reference.entries) == self.geometry.blocks * self.geometry.d)
            if self.full and not self.stash:
                self.full_cycle = cycle
            dut.root_order_expire_valid.value = int(bool(self.expires))
            if self.expires:
                block, deadline = self.expires[0]
                dut.root_order_expire.value = f.expire.pack(block=block, deadline=deadline)
            # handover credits are offered once no HARVEST is asked for
            self.credit_offered = not self.harvests and self.credit_offers > 0
            dut.alloc_order_harvest_valid.value = int(bool(self.harvests) or self.credit_offered)
            if self.harvests:
                dut.alloc_order_harvest.value = f.harvest.pack(block=self.harvests[0])
            elif self.credit_offered:
                dut.alloc_order_harvest.value = f.harvest.pack(handover=1)
            dut.alloc_order_stash_valid.value = int(bool(self.stash))
            if self.stash:
                slot, gen = self.stash[0]
                dut.alloc_order_stash.value = f.stash.pack(slot=slot, gen=gen)
            dut.alloc_order_full.value = int(self.full and not self.stash)
            dut.csr_order_fence_valid.value = int(bool(self.fence_clears))
            if self.fence_clears:
                dut.csr_order_fence.value = f.fence_clear.pack(block=self.fence_clears[0])
            dut.sweep_order_op_valid.value = int(bool(self.sweeps))
            if self.sweeps:
                kind, block, owner = self.sweeps[0]
                dut.sweep_order_op.value = f.sweep_op.pack(kind=kind, block=block, owner=owner)

            # leaf cache
            op_ready = int(not self.ops_held and self.random.random() < resp.ready_rate)
            dut.lcache_order_op_ready.value = op_ready
            result = resp.result_due(cycle)
            dut.lcache_order_result_valid.value = int(result is not None)
            if result is not None:
                win, kind, (status, freed) = result
                dut.lcache_order_result.value = f.result.pack(win=win, result=kind,
                                                              status=status, freed=freed)
            fill = resp.fill_due(cycle)
            dut.lcache_order_fill_valid.value = int(fill is not None)
            if fill is not None:
                dut.lcache_order_fill.value = f.fill.pack(block=fill)
            resp.evict()

            await ReadOnly()
            self.observe(cycle, current, op_ready)
            if current is not None and int(dut.order_ingress_cmd_ready.value):
                current = None

    def observe(self, cycle, current, op_ready):
        dut = self.dut
        f = self.formats

        # expiry enters ahead of a command of the same cycle
        if self.expires and int(dut.order_root_expire_ready.value):
            block, deadline = self.expires.popleft()
            self.expire_entered.append((cycle, block))
            self.reference.expire(block, deadline)
            self.leaf_owed += 1

        if current is not None and int(dut.order_ingress_cmd_ready.value):
            current.accept_cycle = cycle
            self.accepted.append(current)
            self.open[(current.port, current.rob)] = current
            if current.opcode != OPC_STOP:
                self.gates_open.add(current.gate_id)
            if current.opcode == OPC_START:
                self.waiting.append(current)
            elif current.opcode == OPC_STOP:
                current.expected = (self.reference.stop(current.slot, current.gen,
                                                        current.owner),
                                    handle_of(current.gen, current.slot))
            else:
                current.expected = (self.reference.restart(current.slot, current.gen,
                                                           current.owner, current.deadline),
                                    handle_of(current.gen, current.slot))

        # A waiting START whose gate entry retires was answered FULL, which is
        # allowed only while the bench shows no free slot.
        if int(dut.order_root_retire_valid.value):
            gate = int(dut.order_root_retire.value)
            self.retired.append((cycle, gate))
            self.end_gate(cycle, gate, "retire")
            for start in list(self.waiting):
                if start.gate_id == gate and start.accept_cycle < cycle:
                    self.waiting.remove(start)
                    if cycle - self.full_cycle <= 2:
                        start.expected = (ST_FULL, 0)
                    break

        # slots go to STARTs in the order they entered the window
        if int(dut.order_alloc_stash_take.value):
            if not self.stash or not self.waiting:
                self.errors.append(f"cycle {cycle}: stash taken with nothing to take")
            else:
                slot, gen = self.stash.popleft()
                start = self.waiting.popleft()
                self.taken.append((slot, gen))
                self.reference.start(slot, gen, start.owner, start.deadline, start.tag)
                self.leaf_owed += 1
                start.expected = (ST_OK, handle_of(gen, slot))

        # fence clears and sweeps join their block after the sources above
        if self.fence_clears and int(dut.order_csr_fence_ready.value):
            self.reference.fence_clear(self.fence_clears.popleft())
            self.leaf_owed += 1
        if self.sweeps and int(dut.order_sweep_op_ready.value):
            kind, block, owner = self.sweeps.popleft()
            status, freed = self.reference.sweep(block, owner, rebuild=kind == OP_REBUILD)
            self.sweep_expected.append((int(status == ST_FENCED), freed))
            self.sweeps_accepted += 1
            self.leaf_owed += 1
        if int(dut.order_sweep_done_valid.value):
            done = f.sweep_done.unpack(int(dut.order_sweep_done.value))
            self.sweep_done.append((done["fenced"], done["freed"]))

        # a harvest searches from a position that both leaf copies share
        if self.credit_offered and int(dut.order_alloc_harvest_ready.value):
            self.credit_offers -= 1
            self.credits_held += 1
        if self.harvests and int(dut.order_alloc_harvest_ready.value):
            block = self.harvests.popleft()
            start = self.random.randrange(self.geometry.d)
            self.harvest_starts.setdefault(block, deque()).append(start)
            self.reference.harvest(block, start)
            self.leaf_owed += 1


        if int(dut.order_ingress_cpl_valid.value):
            cpl = f.completion.unpack(int(dut.order_ingress_cpl.value))
            key = (cpl["port"], cpl["rob"])
            command = self.open.pop(key, None)
            if command is None:
                self.errors.append(f"cycle {cycle}: completion for {key} with none open")
            else:
                command.completion = (cpl["status"], cpl["handle"])
                self.cpl_cycles[key] = cycle
                self.ports_rob[command.port].append(command.rob)

        # an operation is picked in the cycle before it shows on the port
        # a credit leaves the window's count when its STOP is picked
        op_valid = int(dut.order_lcache_op_valid.value)
        if op_valid and self.op_shown is None:
            self.op_shown = cycle
            shown = f.leaf_op.unpack(int(dut.order_lcache_op.value))
            if shown["handover"]:
                self.credits_held -= 1
                if shown["kind"] != OP_STOP or self.credits_held < 0:
                    self.errors.append(f"cycle {cycle}: handover on {shown} without a credit")
        if self.credits_held > 4:
            self.errors.append(f"cycle {cycle}: window holds more than HANDOVER_MAX credits")
        if op_valid and op_ready:
            op = f.leaf_op.unpack(int(dut.order_lcache_op.value))
            op["cycle"] = cycle
            op["picked"] = self.op_shown - 1
            self.op_shown = None
            self.issue_log.append(op)
            self.responder.accept(cycle, op)
            if op["gate"]:
                self.gate_ops[op["win"]] = op["gate_id"]

        if int(dut.lcache_order_result_valid.value):
            res = f.result.unpack(int(dut.lcache_order_result.value))
            if res["result"] == RES_DONE and res["win"] in self.gate_ops:
                self.end_gate(cycle, self.gate_ops.pop(res["win"]), "leaf")

    def end_gate(self, cycle, gate, how):
        if gate not in self.gates_open:
            self.errors.append(f"cycle {cycle}: gate entry {gate} ended by {how} while not open")
            return
        self.gates_open.discard(gate)
        self.gate_ends[gate] = how
        self.gates.append(gate)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    async def drain(self, limit=20000):
        """Wait until every command has completed and every START, EXPIRE and
        HARVEST in the window has executed, since those send no completion."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.commands and not self.expires and not self.harvests
                    and not self.fence_clears and not self.sweeps
                    and not self.open and not self.leaf_owed and not self.responder.results
                    and not self.responder.mshr and not self.responder.fills):
                break
        for _ in range(10):
            await RisingEdge(self.dut.clk)

    def check(self):
        errors = list(self.errors)
        if self.leaf_owed:
            errors.append(f"{self.leaf_owed} START, EXPIRE or HARVEST operations never "
                          "executed at the leaf")
        if self.responder.open_blocks:
            errors.append(f"operations left open in the leaf cache: {self.responder.open_blocks}")
        if self.open:
            errors.append(f"{len(self.open)} commands never completed; last issues "
                          f"{[(op['cycle'], op['win'], op['kind'], op['block'], op['replay']) for op in self.issue_log[-6:]]}, "
                          f"retry records {self.responder.records}")
        for command in self.accepted:
            if command.completion is None:
                errors.append(f"no completion for {command.opcode:#x} port {command.port} "
                              f"rob {command.rob} slot {command.slot}")
            elif command.expected is None:
                errors.append(f"completion {command.completion} of a START never given a slot")
            elif command.completion != command.expected:
                errors.append(f"command {command.opcode:#x} slot {command.slot} gen "
                              f"{command.gen}: got {command.completion}, expected "
                              f"{command.expected}")
        if self.reference.snapshot() != self.responder.leaf.snapshot():
            errors.append("leaf entries differ from the sequential model: "
                          f"{self.reference.snapshot()} vs {self.responder.leaf.snapshot()}")
        if sorted(self.reference.events) != sorted(self.responder.leaf.events):
            errors.append(f"events {self.responder.leaf.events}, expected "
                          f"{self.reference.events}")
        if sorted(self.reference.lost) != sorted(self.responder.leaf.lost):
            errors.append(f"LOST events {self.responder.leaf.lost}, expected "
                          f"{self.reference.lost}")
        if sorted(self.sweep_done) != sorted(self.sweep_expected):
            errors.append(f"sweep results {self.sweep_done}, expected {self.sweep_expected}")
        if len(set(self.taken)) != len(self.taken):
            errors.append("one stash slot taken twice with one generation")
        if self.gates_open:
            errors.append(f"gate entries never ended: {sorted(self.gates_open)}")
        assert not errors, "\n".join(errors[:20])
