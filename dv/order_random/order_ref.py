# ============================================================================
# order_ref.py
# Reference model of the operation window and its neighbours
# ============================================================================

from dataclasses import dataclass, field

OPC_START, OPC_STOP, OPC_RESTART = 0x01, 0x02, 0x03
OP_START, OP_STOP, OP_RESTART, OP_EXPIRE, OP_HARVEST = 0, 1, 2, 3, 4
OP_SWEEP, OP_REBUILD, OP_FENCE_CLEAR = 5, 6, 7
OP_NAMES = {OP_START: "START", OP_STOP: "STOP", OP_RESTART: "RESTART", OP_EXPIRE: "EXPIRE",
            OP_HARVEST: "HARVEST", OP_SWEEP: "SWEEP", OP_REBUILD: "REBUILD",
            OP_FENCE_CLEAR: "FENCE_CLEAR"}
KIND_OF_OPCODE = {OPC_START: OP_START, OPC_STOP: OP_STOP, OPC_RESTART: OP_RESTART}
RES_DONE, RES_PARKED, RES_RETRY = 0, 1, 2
ST_OK, ST_STALE, ST_NOT_OWNER, ST_FULL, ST_FENCED = 0x00, 0x06, 0x07, 0x08, 0x09
WIN_SWEEP = 4
FREE, ARMED, RESERVED = 0, 1, 2
GEN_MASK = 0xFFF
# window entries: commands, EXPIREs, then the held HARVEST and FENCE_CLEAR
WIN_COMMAND, WIN_EXPIRE = 64, 16
WIN_BITS = (WIN_COMMAND + WIN_EXPIRE + 2 - 1).bit_length()
HARVEST_TAKE = 4


# ----------------------------------------------------------------------------
# Packed structs, first field most significant
# ----------------------------------------------------------------------------


class Struct:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


class OrderGeometry:
    def __init__(self, dut):
        self.block_bits = len(dut.alloc_order_harvest) - 1
        self.slot_bits = len(dut.alloc_order_stash) - 12
        self.d_bits = self.slot_bits - self.block_bits
        self.d = 1 << self.d_bits
        self.port_bits = len(dut.order_ingress_cpl) - 4 - 8 - 32
        self.ports = 1 << self.port_bits
        self.blocks = 1 << self.block_bits
        self.win_cmd = Struct(("opcode", 8), ("port", self.port_bits), ("rob", 4),
                              ("owner", 6), ("handle", 32), ("deadline", 32), ("tag", 12),
                              ("gate_id", 6))
        self.completion = Struct(("port", self.port_bits), ("rob", 4), ("status", 8),
                                 ("handle", 32))
        self.expire = Struct(("block", self.block_bits), ("deadline", 32))
        self.stash = Struct(("slot", self.slot_bits), ("gen", 12))
        self.harvest = Struct(("handover", 1), ("block", self.block_bits))
        self.leaf_op = Struct(("handover", 1), ("kind", 4), ("win", WIN_BITS), ("replay", 1),
                              ("block", self.block_bits), ("offset", self.d_bits), ("gen", 12),
                              ("owner", 6), ("deadline", 32), ("tag", 12), ("gate", 1),
                              ("gate_id", 6))
        self.result = Struct(("win", WIN_BITS), ("result", 2), ("status", 8), ("freed", self.d_bits + 1))
        self.fill = Struct(("block", self.block_bits))
        self.fence_clear = Struct(("block", self.block_bits))
        self.sweep_op = Struct(("kind", 4), ("block", self.block_bits), ("owner", 6))
        self.sweep_done = Struct(("fenced", 1), ("freed", self.d_bits + 1))

    def __str__(self):
        return f"D={self.d} blocks={self.blocks} ports={self.ports}"


def handle_of(gen, slot):
    return ((gen & GEN_MASK) << 20) | slot


# ----------------------------------------------------------------------------
# Operations in the window
# ----------------------------------------------------------------------------


@dataclass
class Operation:
    """One command or internal operation from admission to its end."""

    seq: int
    kind: int
    cycle: int
    port: int = 0
    rob: int = 0
    owner: int = 0
    slot: int = 0
    gen: int = 0
    deadline: int = 0
    tag: int = 0
    gate_id: int = 0
    block: int = None
    stamp: tuple = None
    fixed: bool = False
    full_seen: bool = False
    state: str = "queued"
    issued: bool = False
    status: int = None
    completions: int = 0
    retired: int = 0
    gate_freed: bool = False
    state_cycle: int = 0
    win: int = None
    merged_into: "Operation" = None
    merged: list = field(default_factory=list)
    outcome: str = None
    freed: int = 0

    @property
    def is_command(self):
        return self.kind in (OP_START, OP_STOP, OP_RESTART)

    @property
    def handle(self):
        return handle_of(self.gen, self.slot)

    def __str__(self):
        text = f"#{self.seq}@{self.cycle} {OP_NAMES[self.kind]}"
        if self.block is not None:
            text += f" block {self.block}"
        if self.kind in (OP_STOP, OP_RESTART, OP_START):
            text += f" slot {self.slot} gen {self.gen} owner {self.owner}"
        if self.kind in (OP_SWEEP, OP_REBUILD):
            text += f" owner {self.owner}"
        if self.kind in (OP_RESTART, OP_START, OP_EXPIRE):
            text += f" deadline {self.deadline}"
        return text


class WindowRef:
    """Per-block order of every admitted operation and the rule of issue.

    Operations of one block are kept in window order, and a START joins its
    block when it takes its stash slot. Operations that join a block in one
    cycle with equal rank have no defined order between them, and the design
    fixes it by issuing one of them first or by merging a RESTART across the
    others. An EXPIRE ranks before a command of its cycle.
    """

    def __init__(self, g):
        self.g = g
        self.queues = {}
        self.seq = 0
        self.fixes = 0

    def admit(self, operation, cycle, rank):
        operation.stamp = (cycle, rank, operation.seq)
        self.queues.setdefault(operation.block, []).append(operation)
        self._sort(operation.block)

    def new(self, kind, cycle, **fields):
        self.seq += 1
        return Operation(seq=self.seq, kind=kind, cycle=cycle, **fields)

    def pending(self, block):
        return [o for o in self.queues.get(block, []) if o.state not in ("done", "merged")]

    def older_open(self, o):
        queue = self.queues.get(o.block, [])
        return [x for x in queue[:queue.index(o)] if x.state not in ("done", "merged")]

    def younger_issued(self, o):
        queue = self.queues.get(o.block, [])
        return [x for x in queue[queue.index(o) + 1:] if x.issued]

    def _sort(self, block):
        self.queues[block].sort(key=lambda o: o.stamp)

    def _fix(self, o):
        """Place o after the operations of its tie already placed and ahead
        of those still tied with it."""
        if o.fixed:
            return
        self.fixes += 1
        o.stamp = (o.stamp[0], o.stamp[1], self.fixes - (1 << 62))
        o.fixed = True
        self._sort(o.block)

    @staticmethod
    def _leading(ops):
        """The operations of a block's order that may stand first."""
        first = ops[0]
        if first.fixed:
            return [first]
        return [o for o in ops if not o.fixed and o.stamp[:2] == first.stamp[:2]]

    def match_issue(self, op, picked):
        """The window operation that an issued leaf_op_t stands for, with the
        older RESTARTs merged into it. An operation may issue behind older
        ones of its block that were in the leaf cache when the window picked
        it (cycle picked), but not behind one that was then parked, retried or
        not yet issued. A retried operation issues again only while no
        operation of its block is in the leaf cache."""
        block = op["block"]
        queue = self.pending(block)
        assert queue, f"issue of {op_text(op)}: no operation of block {block} waits"
        lead = 0
        while lead < len(queue) and (queue[lead].state == "inflight"
                                     or (queue[lead].state in ("retry", "parked")
                                         and queue[lead].state_cycle > picked)):
            lead += 1
        rest = queue[lead:]
        assert rest, f"issued {op_text(op)} while every operation of block {block} is issued"
        group = None
        for candidate in self._leading(rest):
            if candidate.state == "parked":
                continue
            group = self._merge_group(candidate, rest, op)
            if group is not None:
                break
        if group is None:
            raise AssertionError(
                f"issued {op_text(op)}, but the oldest waiting operation of block {block} is "
                f"{rest[0]} ({rest[0].state}); open: "
                f"{[f'{o} {o.state}' for o in queue[:4]]}")
        for member in group:
            self._fix(member)
        head = group[0]
        if head.state == "retry":
            busy = [o for o in queue if o.state == "inflight"]
            assert not busy, (f"retried {head} issued again while {busy[0]} of its block is "
                              f"in the leaf cache")
        want_replay = int(head.state == "notified")
        assert op["replay"] == want_replay, \
            f"{head} issued with replay {op['replay']}, expected {want_replay}"
        return group

    def _merge_group(self, candidate, queue, op):
        # a reissue keeps its window entry, and a first issue takes an entry
        # that no issued operation holds
        if candidate.issued and op["win"] != candidate.win:
            return None
        if not candidate.issued and any(o.issued and o.win == op["win"]
                                        for q in self.queues.values() for o in q
                                        if o.state not in ("done", "merged")):
            return None
        if op["kind"] != candidate.kind or not self._fields_match(candidate, op, merged=True):
            return None
        if candidate.kind != OP_RESTART:
            return [candidate] if self._fields_match(candidate, op) else None
        if op["gate_id"] == candidate.gate_id and op["deadline"] == candidate.deadline:
            return [candidate]
        if candidate.issued:
            return None

        # each merged RESTART must be able to stand next in the block's order
        group = [candidate]
        rest = [o for o in queue if o is not candidate]
        key = (candidate.slot, candidate.gen, candidate.owner)
        while rest:
            choices = [o for o in self._leading(rest) if o.kind == OP_RESTART
                       and not o.issued and o.state == "queued"
                       and (o.slot, o.gen, o.owner) == key]
            if not choices:
                return None
            younger = choices[0]
            group.append(younger)
            rest.remove(younger)
            if op["gate_id"] == younger.gate_id and op["deadline"] == younger.deadline:
                return group
        return None

    def _fields_match(self, o, op, merged=False):
        d_mask = self.g.d - 1
        if o.kind in (OP_START, OP_STOP, OP_RESTART):
            if (op["offset"], op["gen"], op["owner"]) != (o.slot & d_mask, o.gen, o.owner):
                return False
        if o.kind == OP_START:
            return (op["deadline"], op["tag"], op["gate"], op["gate_id"]) == \
                (o.deadline, o.tag, 1, o.gate_id)
        if o.kind == OP_RESTART:
            return op["gate"] == 1 and (merged or (op["deadline"], op["gate_id"])
                                        == (o.deadline, o.gate_id))
        if o.kind == OP_EXPIRE:
            return op["gate"] == 0 and op["deadline"] == o.deadline
        if o.kind in (OP_SWEEP, OP_REBUILD):
            return op["gate"] == 0 and op["owner"] == o.owner
        return op["gate"] == 0


def op_text(op):
    return (f"{OP_NAMES.get(op['kind'], op['kind'])}(block {op['block']} offset {op['offset']} "
            f"gen {op['gen']} owner {op['owner']} deadline {op['deadline']} "
            f"gate {op['gate']}/{op['gate_id']} win {op['win']} replay {op['replay']})")


# ----------------------------------------------------------------------------
# Leaf entries, applied in execution order
# ----------------------------------------------------------------------------


class LeafEntries:
    def __init__(self, d):
        self.d = d
        self.entries = {}
        self.fenced = set()
        self.lost = []

    def get(self, slot):
        return self.entries.get(slot, [FREE, 0, 0, 0, 0])

    def set(self, slot, state, gen, owner=0, deadline=0, tag=0):
        self.entries[slot] = [state, gen & GEN_MASK, owner, deadline, tag]

    def execute(self, o, rng):
        """Apply one operation and return its leaf status and, for a HARVEST,
        the slots it reserved, or for a sweep the number of entries it freed."""
        base = o.block * self.d
        if o.block in self.fenced:
            # nothing of a fenced block changes but by a fence clear
            if o.kind == OP_START:
                self.lost.append((o.slot, o.gen, o.deadline))
            if o.kind == OP_FENCE_CLEAR:
                for slot in range(base, base + self.d):
                    state, gen, _, deadline, _ = self.get(slot)
                    if state == ARMED:
                        self.lost.append((slot, gen, deadline))
                    if state in (ARMED, RESERVED):
                        self.set(slot, FREE, gen)
                self.fenced.discard(o.block)
                return ST_OK, []
            if o.kind in (OP_SWEEP, OP_REBUILD):
                return ST_FENCED, 0
            if o.kind in (OP_STOP, OP_RESTART):
                return ST_FENCED, []
            return ST_OK, []
        if o.kind == OP_FENCE_CLEAR:
            return ST_OK, []
        if o.kind in (OP_SWEEP, OP_REBUILD):
            freed = 0
            for slot in range(base, base + self.d):
                state, gen, owner = self.get(slot)[:3]
                if o.kind == OP_SWEEP and state == ARMED and owner == o.owner:
                    self.set(slot, FREE, gen)
                    freed += 1
            return ST_OK, freed
        if o.kind == OP_START:
            state, gen = self.get(o.slot)[:2]
            if state == FREE:
                # a fence clear ordered ahead freed the slot, so the START
                # leaves as a LOST event and the slot keeps its generation
                self.lost.append((o.slot, o.gen, o.deadline))
                self.set(o.slot, FREE, o.gen)
                return ST_OK, []
            assert state == RESERVED, f"{o}: slot in state {state} at its leaf write"
            self.set(o.slot, ARMED, o.gen, o.owner, o.deadline, o.tag)
            return ST_OK, []
        if o.kind in (OP_STOP, OP_RESTART):
            state, gen, owner, deadline, tag = self.get(o.slot)
            if state != ARMED or gen != o.gen:
                return ST_STALE, []
            if owner != o.owner:
                return ST_NOT_OWNER, []
            if o.kind == OP_STOP:
                self.set(o.slot, FREE, gen)
            else:
                self.set(o.slot, ARMED, gen, owner, o.deadline, tag)
            return ST_OK, []
        if o.kind == OP_EXPIRE:
            for slot in range(base, base + self.d):
                state, gen, _, deadline, _ = self.get(slot)
                if state == ARMED and deadline == o.deadline:
                    self.set(slot, FREE, gen)
            return ST_OK, []
        taken = []
        start = rng.randrange(self.d)
        for step in range(self.d):
            slot = base + (start + step) % self.d
            state, gen = self.get(slot)[:2]
            if state == FREE and len(taken) < HARVEST_TAKE:
                self.set(slot, RESERVED, gen)
                taken.append((slot, (gen + 1) & GEN_MASK))
        return ST_OK, taken
