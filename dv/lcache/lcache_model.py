# ============================================================================
# lcache_model.py
# Leaf cache formats and reference model
# ============================================================================

from dataclasses import dataclass, field

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------

OP_START, OP_STOP, OP_RESTART, OP_EXPIRE, OP_HARVEST, OP_SWEEP, OP_REBUILD, OP_FENCE_CLEAR = range(8)
RES_DONE, RES_PARKED, RES_RETRY = range(3)
ST_OK, ST_STALE, ST_NOT_OWNER, ST_FENCED = 0x00, 0x06, 0x07, 0x09
ENT_FREE, ENT_ARMED, ENT_RESERVED, ENT_UNWRITTEN = range(4)
EV_EXPIRED, EV_LOST = 0x01, 0x02
RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3
ERR_FILL, ERR_WRITEBACK = 1, 2

HARVEST_TAKE = 4
WIN_BITS = 7
GATE_BITS = 6
GEN_BITS = 12
OWNER_BITS = 6
TAG_BITS = 12
TIME_BITS = 32
MASK32 = (1 << 32) - 1


def clog2(value):
    return max(0, (value - 1).bit_length())


# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------


class Layout:
    """A packed struct, fields listed from the most significant one."""

    def __init__(self, fields):
        self.fields = []
        offset = 0
        for name, width in reversed(fields):
            self.fields.append((name, width, offset))
            offset += width
        self.width = offset

    def pack(self, **values):
        word = 0
        for name, width, offset in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word |= value << offset
        return word

    def unpack(self, word):
        return {name: (word >> offset) & ((1 << width) - 1) for name, width, offset in self.fields}


@dataclass
class Geometry:
    d: int
    levels: int
    cache_blocks: int

    def __post_init__(self):
        self.d_bits = clog2(self.d)
        self.slot_bits = self.levels * self.d_bits
        self.block_bits = self.slot_bits - self.d_bits
        self.blocks = 1 << self.block_bits
        self.line_bits = clog2(self.cache_blocks)
        self.block_bytes = 8 * self.d
        self.beats = max(1, self.block_bytes // 64)
        self.op = Layout([("handover", 1), ("kind", 4), ("win", WIN_BITS), ("replay", 1), ("block", self.block_bits),
                          ("offset", self.d_bits), ("gen", GEN_BITS), ("owner", OWNER_BITS),
                          ("deadline", 32), ("tag", TAG_BITS), ("gate", 1), ("gate_id", GATE_BITS)])
        self.result = Layout([("win", WIN_BITS), ("result", 2), ("status", 8), ("freed", self.d_bits + 1)])
        self.upd = Layout([("upd", 1), ("node", self.block_bits), ("valid", 1), ("deadline", 32),
                           ("slot", self.slot_bits), ("pop", 1), ("gate", 1), ("gate_id", GATE_BITS)])
        take = [(f"offset{k}", self.d_bits) for k in reversed(range(HARVEST_TAKE))]
        gens = [(f"gen{k}", GEN_BITS) for k in reversed(range(HARVEST_TAKE))]
        self.harvest = Layout([("handover", 1), ("block", self.block_bits), ("valid", HARVEST_TAKE)]
                              + take + gens)
        self.count = Layout([("block", self.block_bits), ("dec", 1), ("amount", self.d_bits + 1)])
        self.line = Layout([("line", self.line_bits), ("resident", 1), ("block", self.block_bits),
                            ("free_count", self.d_bits + 1)])
        self.event = Layout([("reserved", 4), ("tag", 12), ("owner", 8), ("status", 8),
                             ("fire_tick", 32), ("deadline", 32), ("gen", 12), ("slot", 20)])
        self.addr = Layout([("id", 5), ("addr", 40), ("len", 8), ("size", 3)])
        self.wbeat = Layout([("data", 512), ("strb", 64), ("last", 1)])
        self.rbeat = Layout([("id", 5), ("data", 512), ("resp", 2), ("last", 1)])
        self.bresp = Layout([("id", 5), ("resp", 2)])
        self.fence = Layout([("block", self.block_bits), ("fenced", 1),
                             ("free_count", self.d_bits + 1)])
        self.err = Layout([("kind", 4), ("addr", 40), ("owner_known", 1), ("owner", OWNER_BITS)])


# ----------------------------------------------------------------------------
# Leaf entries
# ----------------------------------------------------------------------------


@dataclass
class Entry:
    deadline: int = 0
    gen: int = 0
    owner: int = 0
    state: int = ENT_FREE
    tag: int = 0

    def encode(self):
        return (self.deadline | self.gen << 32 | self.owner << 44 | self.state << 50
                | self.tag << 52)

    @staticmethod
    def decode(word):
        return Entry(word & MASK32, (word >> 32) & 0xFFF, (word >> 44) & 0x3F,
                     (word >> 50) & 0x3, (word >> 52) & 0xFFF)

    def copy(self):
        return Entry(self.deadline, self.gen, self.owner, self.state, self.tag)

    # Only the state and generation of an entry that holds no timer have a
    # meaning, so the other fields are left out of the compare.
    def same_as(self, other):
        if self.state != other.state or self.gen != other.gen:
            return False
        return self.state != ENT_ARMED or self == other


def key(deadline, now):
    value = (deadline - now) & MASK32
    return value - (1 << 32) if value & (1 << 31) else value


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------


@dataclass
class Outcome:
    status: int = ST_OK
    events: list = field(default_factory=list)
    count: tuple = None
    update: dict = None
    free_count: int = 0
    freed: int = 0
    fence: tuple = None
    written: set = field(default_factory=set)


class LeafModel:
    """Leaf entries of every block and the minimum the last level holds."""

    def __init__(self, geo):
        self.geo = geo
        self.blocks = {}
        self.minimum = {}
        self.fenced = set()

    def load(self, block, entries, now):
        self.blocks[block] = [entry.copy() for entry in entries]
        self.minimum[block] = self.block_min(block, now)

    def entries(self, block):
        if block not in self.blocks:
            self.load(block, [Entry() for _ in range(self.geo.d)], 0)
        return self.blocks[block]

    def free_count(self, block):
        return sum(entry.state in (ENT_FREE, ENT_UNWRITTEN) for entry in self.entries(block))

    def block_min(self, block, now):
        best = None
        for offset, entry in enumerate(self.entries(block)):
            if entry.state == ENT_ARMED:
                if best is None or key(entry.deadline, now) < key(best[1], now):
                    best = (offset, entry.deadline)
        if best is None:
            return (0, 0, 0)
        return (1, best[1], (block << self.geo.d_bits) | best[0])

    def event(self, block, offset, entry, status, now):
        return dict(tag=entry.tag, owner=entry.owner, status=status, fire_tick=now,
                    deadline=entry.deadline, gen=entry.gen,
                    slot=(block << self.geo.d_bits) | offset, reserved=0)

    def fence(self, block, now, row=None):
        """A failed fill or writeback fences the block. Its last-level entry
        is invalidated, and a failed writeback delivers the ARMED entries of
        the row it held as LOST events."""
        self.entries(block)
        self.fenced.add(block)
        self.minimum[block] = (0, 0, 0)
        events = []
        for offset, entry in enumerate(row or []):
            if entry.state == ENT_ARMED:
                events.append(self.event(block, offset, entry, EV_LOST, now))
        update = dict(upd=1, node=block, valid=0, deadline=0, slot=0, pop=0, gate=0, gate_id=None)
        return update, events

    def lost_start(self, op, now):
        return dict(tag=op["tag"], owner=op["owner"], status=EV_LOST, fire_tick=now,
                    deadline=op["deadline"], gen=op["gen"],
                    slot=(op["block"] << self.geo.d_bits) | op["offset"], reserved=0)

    def apply_fenced(self, op, now):
        """An operation of a fenced block touches nothing. A START is
        delivered as a LOST event, and markers are still returned."""
        outcome = Outcome(status=ST_FENCED)
        kind = op["kind"]
        if kind == OP_START:
            outcome.events.append(self.lost_start(op, now))
            # the entry is written to memory, RESERVED with the START's generation
            entry = self.entries(op["block"])[op["offset"]]
            entry.gen = op["gen"]
            entry.state = ENT_RESERVED
        pop = kind == OP_EXPIRE
        gate = kind in (OP_START, OP_RESTART) and op["gate"] == 1
        if pop or gate:
            outcome.update = dict(upd=0, node=op["block"], valid=0, deadline=0, slot=0,
                                  pop=int(pop), gate=int(gate),
                                  gate_id=op["gate_id"] if gate else None)
        return outcome

    def apply(self, op, now, harvest=None):
        """Executes one operation. harvest holds the offsets that the unit
        reserved, checked here against the rule."""
        block = op["block"]
        entries = self.entries(block)
        kind = op["kind"]
        if kind == OP_FENCE_CLEAR and block not in self.fenced:
            return Outcome()
        if block in self.fenced and kind != OP_FENCE_CLEAR:
            return self.apply_fenced(op, now)
        outcome = Outcome()
        entry = entries[op["offset"]]

        if kind in (OP_STOP, OP_RESTART):
            if entry.state != ENT_ARMED or entry.gen != op["gen"] or entry.owner != op["owner"]:
                assert not harvest, f"failed STOP handed over {harvest}"
            if entry.state != ENT_ARMED or entry.gen != op["gen"]:
                outcome.status = ST_STALE
            elif entry.owner != op["owner"]:
                outcome.status = ST_NOT_OWNER
            elif kind == OP_STOP and op.get("handover"):
                # the slot reserved is the STOP's own or a FREE one of the block
                assert harvest is not None and len(harvest) == 1, f"handover of {harvest}"
                chosen = harvest[0]
                assert chosen == op["offset"] or entries[chosen].state in (ENT_FREE, ENT_UNWRITTEN), \
                    f"handover reserved slot {chosen}, which is neither the STOP's nor FREE"
                entry.state = ENT_FREE
                entries[chosen].state = ENT_RESERVED
                outcome.written.update((op["offset"], chosen))
            elif kind == OP_STOP:
                entry.state = ENT_FREE
                outcome.count = (0, 1)
                outcome.written.add(op["offset"])
            else:
                entry.deadline = op["deadline"]
                outcome.written.add(op["offset"])
        elif kind == OP_START and entry.state in (ENT_FREE, ENT_UNWRITTEN):
            # a fence clear ordered ahead freed the slot: the START is LOST,
            # and the FREE slot keeps the START's generation
            outcome.events.append(self.lost_start(op, now))
            entry.gen = op["gen"]
            entry.state = ENT_FREE
            outcome.written.add(op["offset"])
        elif kind == OP_START:
            assert entry.state == ENT_RESERVED, "test issued a START into a slot it did not reserve"
            entries[op["offset"]] = Entry(op["deadline"], op["gen"], op["owner"], ENT_ARMED, op["tag"])
            outcome.written.add(op["offset"])
        elif kind == OP_EXPIRE:
            block = op["block"]
            for offset, item in enumerate(entries):
                if item.state == ENT_ARMED and item.deadline == op["deadline"]:
                    item.state = ENT_FREE
                    outcome.written.add(offset)
                    outcome.events.append(dict(
                        tag=item.tag, owner=item.owner, status=EV_EXPIRED, fire_tick=now,
                        deadline=item.deadline, gen=item.gen,
                        slot=(block << self.geo.d_bits) | offset, reserved=0))
            if outcome.events:
                outcome.count = (0, len(outcome.events))
        elif kind == OP_HARVEST:
            free = [i for i, item in enumerate(entries) if item.state in (ENT_FREE, ENT_UNWRITTEN)]
            expect = min(HARVEST_TAKE, len(free))
            assert harvest is not None
            assert len(harvest) == expect, f"harvest took {len(harvest)} of {len(free)} free"
            if harvest:
                start = harvest[0]
                order = sorted(free, key=lambda i: (i - start) % self.geo.d)
                assert harvest == order[:expect], f"harvest {harvest} is not the first free from {start}"
                for offset in harvest:
                    entries[offset].state = ENT_RESERVED
                    outcome.written.add(offset)
                outcome.count = (1, len(harvest))
        elif kind == OP_SWEEP:
            for offset, item in enumerate(entries):
                if item.state == ENT_ARMED and item.owner == op["owner"]:
                    item.state = ENT_FREE
                    outcome.written.add(offset)
                    outcome.freed += 1
            if outcome.freed:
                outcome.count = (0, outcome.freed)
        elif kind == OP_FENCE_CLEAR:
            for offset, item in enumerate(entries):
                if item.state == ENT_ARMED:
                    outcome.events.append(self.event(block, offset, item, EV_LOST, now))
                if item.state in (ENT_ARMED, ENT_RESERVED):
                    item.state = ENT_FREE
                    outcome.written.add(offset)
            self.fenced.discard(block)
            outcome.fence = (0, self.free_count(block))

        outcome.free_count = self.free_count(op["block"])
        new_min = self.block_min(op["block"], now)
        upd = new_min != self.minimum[op["block"]] or kind in (OP_REBUILD, OP_EXPIRE)
        self.minimum[op["block"]] = new_min
        pop = kind == OP_EXPIRE
        gate = kind in (OP_START, OP_RESTART) and op["gate"] == 1
        if upd or pop or gate:
            outcome.update = dict(upd=int(upd), node=op["block"], valid=new_min[0],
                                  deadline=new_min[1], slot=new_min[2], pop=int(pop),
                                  gate=int(gate), gate_id=op["gate_id"] if gate else None)
        return outcome

    def row_bytes(self, block):
        data = bytearray()
        for entry in self.entries(block):
            data += entry.encode().to_bytes(8, "little")
        return bytes(data)


# ----------------------------------------------------------------------------
# Miss registers
# ----------------------------------------------------------------------------

MSHRS = 16
MSHR_HELD = 2
EXPIRE_WAITS = 8


class MshrPool:
    """Which miss gets a register, from the interface specification. Commands
    hold at most 14. An EXPIRE that finds none free waits for the next one
    and comes first while it waits. A prefetch that nothing joined is held
    in its register once its data has arrived, in any free register. Held
    and reading prefetches give registers up one at a time: one for each
    waiting EXPIRE, and one for a command that finds no register free while
    commands hold fewer than 14. Fills listed for the deadline of the group
    that the root has decided are never given up while that group is
    outstanding, and of the others the one listed for the latest deadline
    goes first, whether or not that deadline is already due. A held fill that gives up is installed without
    protection; a reading one is marked, and once its data has arrived it is
    dropped unless an operation joins it before the drop.
    Blocks are listed in the order their registers open."""

    def __init__(self, expire_waits=EXPIRE_WAITS):
        self.expire_waits = expire_waits
        self.group = None
        self.open = {}
        self.deadline = {}
        self.waiting = []
        self.held = []
        self.reading = set()
        self.joined = set()
        self.given = set()
        self.reads = []
        self.released = []
        self.marked = []
        self.dropping = set()

    def shared(self):
        return sum(1 for kind in self.open.values() if kind == "shared")

    def free(self):
        return len(self.open) < MSHRS

    def take(self, block, kind):
        self.open[block] = kind
        self.reads.append(block)
        self.reading.add(block)

    def decided(self, block):
        return self.group is not None and (self.deadline[block] - self.group) & MASK32 == 0

    def candidates(self, now):
        """Fills that may give up, the first to go first."""
        found = [block for block, kind in self.open.items()
                 if kind == "prefetch" and block not in self.joined and block not in self.given
                 and not self.decided(block)]
        return sorted(found, key=lambda block: -key(self.deadline[block], now))

    def give_up(self, now):
        """One fill gives its register up. Returns its block, or None."""
        found = self.candidates(now)
        if not found:
            return None
        block = found[0]
        self.given.add(block)
        if block in self.held:
            self.held.remove(block)
            self.released.append(block)
        else:
            self.marked.append(block)
        return block

    def miss(self, kind, block, now=0):
        if block in self.open or block in self.waiting:
            # a join ends a hold, and outruns a give-up whose data is still out
            if self.open.get(block) == "prefetch":
                self.joined.add(block)
                self.dropping.discard(block)
                if block in self.held:
                    self.held.remove(block)
            return RES_PARKED
        if kind == OP_EXPIRE:
            if self.waiting or not self.free():
                if len(self.waiting) == self.expire_waits:
                    return RES_RETRY
                self.waiting.append(block)
                if len(self.given) < len(self.waiting):
                    self.give_up(now)
                return RES_PARKED
            self.take(block, "held")
            return RES_PARKED
        if self.waiting or not self.free() or self.shared() >= MSHRS - MSHR_HELD:
            if not self.waiting and not self.free() and self.shared() < MSHRS - MSHR_HELD \
                    and not self.given:
                self.give_up(now)
            return RES_RETRY
        self.take(block, "shared")
        return RES_PARKED

    def prefetch(self, block, deadline=0):
        """True when the prefetch is taken. A prefetch of a block with an open
        prefetch takes the new deadline."""
        if block in self.open or block in self.waiting:
            if self.open.get(block) == "prefetch" and block not in self.given:
                self.deadline[block] = deadline
            return True
        if self.waiting or not self.free():
            return False
        self.take(block, "prefetch")
        self.deadline[block] = deadline
        return True

    def filled(self, block, joined=False):
        """A fill's data has arrived. Returns "held", "dropped" or
        "install". A fill to be dropped keeps its register until drop(), and
        an operation that misses on it before then joins it and installs it."""
        self.reading.discard(block)
        if joined:
            self.joined.add(block)
        if self.open[block] != "prefetch" or block in self.joined:
            return "install"
        if block in self.given:
            self.dropping.add(block)
            return "dropped"
        self.held.append(block)
        return "held"

    def drop(self, block):
        """The drop of a given-up fill takes effect. Returns False when a
        join came first, so the fill installs instead."""
        if block not in self.dropping:
            return False
        self.dropping.discard(block)
        self.close(block)
        return True

    def close(self, block):
        """An install or drop frees the block's register, which goes to the
        first waiting EXPIRE."""
        del self.open[block]
        self.deadline.pop(block, None)
        self.joined.discard(block)
        self.given.discard(block)
        if block in self.held:
            self.held.remove(block)
        if self.waiting:
            self.take(self.waiting.pop(0), "held")


# ----------------------------------------------------------------------------
# Read order
# ----------------------------------------------------------------------------


class ReadOrder:
    """Order of fills at the read port, from the interface specification:
    EXPIRE fills first, and within each class the fill whose register opened
    first. A fill that an EXPIRE joins is an EXPIRE fill from the join on.

    Each fill is given by the cycle from which it can be read, the cycle
    from which it is an EXPIRE fill (None for never) and the cycle its read
    is accepted. The one request register takes the next fill in the cycle
    the read ahead of it is accepted, or in the cycle the fill becomes ready
    when the register is empty, and holds it until it is accepted. Cycles
    taken from results are known to within a cycle, so a fill competes only
    from a cycle after it was ready, and a join counts from a cycle after it."""

    def __init__(self, margin=1):
        self.margin = margin
        self.fills = []

    def open(self, block, ready, expire=False):
        fill = dict(block=block, order=len(self.fills), ready=ready,
                    expire=ready if expire else None, read=None, load=None)
        self.fills.append(fill)
        return fill

    def join(self, fill, cycle):
        if fill["expire"] is None:
            fill["expire"] = cycle

    def read(self, block, cycle):
        """The read of a block is accepted. Returns its fill, or None when no
        open fill of the block waits for one."""
        for fill in self.fills:
            if fill["block"] == block and fill["read"] is None:
                fill["read"] = cycle
                return fill
        return None

    def rank(self, fill, cycle):
        urgent = fill["expire"] is not None and fill["expire"] <= cycle
        return (0 if urgent else 1, fill["order"])

    def loads(self):
        done = sorted((fill for fill in self.fills if fill["read"] is not None),
                      key=lambda fill: fill["read"])
        previous = None
        for fill in done:
            fill["load"] = fill["ready"] if previous is None else max(fill["ready"], previous)
            previous = fill["read"]
        return done

    def faults(self):
        """Loads that passed over a ready fill of better rank."""
        found = []
        for fill in self.loads():
            cycle = fill["load"]
            for other in self.fills:
                if other is fill or other["ready"] > cycle - self.margin:
                    continue
                if other["read"] is not None and other["read"] < fill["read"]:
                    continue
                if self.rank(other, cycle - self.margin) < self.rank(fill, cycle + self.margin):
                    found.append((fill["block"], other["block"], cycle))
        return found

    def waits(self):
        """For each fill, the reads accepted while it waited and their bound.
        By the rule, those reads are at most: the one already in the request
        register when the fill became ready, reads of fills opened before it,
        and reads of fills that were EXPIRE fills while it was not. Returns
        (block, reads, bound, cycles) for each fill read."""
        done = self.loads()
        result = []
        for fill in done:
            during = [other for other in done
                      if fill["ready"] < other["read"] < fill["read"]]
            ahead = [other for other in during
                     if other["order"] < fill["order"]
                     or self.rank(other, other["load"] + self.margin)[0]
                     < self.rank(fill, other["load"] - self.margin)[0]]
            result.append((fill["block"], len(during), 1 + len(ahead),
                           fill["read"] - fill["ready"]))
        return result
