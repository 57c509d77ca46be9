# ============================================================================
# lcache_ref.py
# Transaction-level reference model of the leaf cache
# ============================================================================

OP_START, OP_STOP, OP_RESTART, OP_EXPIRE, OP_HARVEST = 0, 1, 2, 3, 4
OP_SWEEP, OP_REBUILD, OP_FENCE_CLEAR = 5, 6, 7
OP_NAMES = ["START", "STOP", "RESTART", "EXPIRE", "HARVEST", "SWEEP", "REBUILD", "FENCE_CLEAR"]
RES_DONE, RES_PARKED, RES_RETRY = 0, 1, 2
ST_OK, ST_STALE, ST_NOT_OWNER, ST_FENCED = 0x00, 0x06, 0x07, 0x09
FREE, ARMED, RESERVED, UNWRITTEN = 0, 1, 2, 3
EV_EXPIRED, EV_LOST = 0x01, 0x02
ERR_FILL, ERR_WRITEBACK = 1, 2
TIME_MASK = (1 << 32) - 1
GEN_MASK = 0xFFF
HARVEST_TAKE = 4
INVALID = (0, 0, 0)


def serial_key(deadline, now):
    value = (deadline - now) & TIME_MASK
    return value - (1 << 32) if value >> 31 else value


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


class CacheGeometry:
    def __init__(self, dut):
        self.block_bits = len(dut.root_lcache_prefetch_block)
        upd_bits = len(dut.lcache_level_upd)
        # update_t: upd, node, valid, deadline, slot, pop, gate, gate_id
        self.slot_bits = upd_bits - 1 - self.block_bits - 33 - 8
        self.d_bits = self.slot_bits - self.block_bits
        self.d = 1 << self.d_bits
        self.blocks = 1 << self.block_bits
        self.ports = (len(dut.cfg) - 89) // 4
        self.line_bits = len(dut.lcache_alloc_line) - 1 - self.block_bits - self.d_bits - 1
        self.cache_blocks = 1 << self.line_bits
        b, d = self.block_bits, self.d_bits
        win = len(dut.lcache_order_result) - 2 - 8 - (d + 1)
        self.cfg = Struct(("prefetch_lead", 16), ("enable", 1), ("prescaler", 32), ("leaf_base", 40),
                          ("wrr", 4 * self.ports))
        self.op = Struct(("kind", 4), ("win", win), ("replay", 1), ("block", b), ("offset", d),
                         ("gen", 12), ("owner", 6), ("deadline", 32), ("tag", 12), ("gate", 1),
                         ("gate_id", 6))
        self.result = Struct(("win", win), ("result", 2), ("status", 8), ("freed", self.d_bits + 1))
        self.fill = Struct(("block", b))
        self.update = Struct(("upd", 1), ("node", b), ("valid", 1), ("deadline", 32),
                             ("slot", self.slot_bits), ("pop", 1), ("gate", 1), ("gate_id", 6))
        self.harvest = Struct(("block", b), ("valid", HARVEST_TAKE),
                              *[(f"offset{k}", d) for k in reversed(range(HARVEST_TAKE))],
                              *[(f"gen{k}", 12) for k in reversed(range(HARVEST_TAKE))])
        self.count = Struct(("block", b), ("dec", 1), ("amount", d + 1))
        self.line = Struct(("line", self.line_bits), ("resident", 1), ("block", b),
                           ("free_count", d + 1))
        self.event = Struct(("reserved", 4), ("tag", 12), ("owner", 8), ("status", 8),
                            ("fire_tick", 32), ("deadline", 32), ("handle", 32))
        self.addr = Struct(("id", 5), ("addr", 40), ("len", 8), ("size", 3))
        self.wbeat = Struct(("data", 512), ("strb", 64), ("last", 1))
        self.rbeat = Struct(("id", 5), ("data", 512), ("resp", 2), ("last", 1))
        self.bresp = Struct(("id", 5), ("resp", 2))
        self.fence = Struct(("block", b), ("fenced", 1), ("free_count", d + 1))
        self.err = Struct(("kind", 4), ("addr", 40), ("owner_known", 1), ("owner", 6))

    def __str__(self):
        return f"D={self.d} blocks={self.blocks} CACHE_BLOCKS={self.cache_blocks}"


# ----------------------------------------------------------------------------
# Leaf entries
# ----------------------------------------------------------------------------


def entry_word(state, gen, owner=0, deadline=0, tag=0):
    return (tag << 52) | (state << 50) | (owner << 44) | (gen << 32) | deadline


def entry_fields(word):
    return ((word >> 50) & 3, (word >> 32) & GEN_MASK, (word >> 44) & 0x3F,
            word & TIME_MASK, (word >> 52) & 0xFFF)


def entry_agrees(got, want):
    """Only state and generation of an entry without a timer have a meaning."""
    if entry_fields(want)[0] == ARMED:
        return got == want
    return entry_fields(got)[:2] == entry_fields(want)[:2]


class LeafRef:
    """Every leaf entry and every block's stored minimum. Operations are
    applied in execution order, and each returns what the leaf cache must
    emit for it."""

    def __init__(self, g, now):
        self.g = g
        self.now = now
        self.words = {}
        self.stored = {}
        self.initial = {}
        self.fenced = set()
        self.written = set()
        self.freed = 0
        self.unfenced = None

    def word(self, slot):
        return self.words.get(slot, 0)

    def minimum(self, block):
        best = None
        for slot in range(block * self.g.d, (block + 1) * self.g.d):
            state, _, _, deadline, _ = entry_fields(self.word(slot))
            if state == ARMED:
                rank = (serial_key(deadline, self.now), slot)
                if best is None or rank < best[0]:
                    best = (rank, (1, deadline, slot))
        return best[1] if best else INVALID

    def touch(self, block):
        if block not in self.stored:
            self.initial[block] = self.minimum(block)
            self.stored[block] = self.initial[block]

    def fence(self, block, row=None):
        """A failed fill or writeback fences the block and invalidates its
        last-level entry. A failed writeback delivers the ARMED entries of the
        row that its buffer held as LOST events, in slot order. Returns the
        update and the events."""
        self.touch(block)
        self.fenced.add(block)
        self.stored[block] = INVALID
        events = []
        for offset, word in enumerate(row or []):
            state, gen, owner, deadline, tag = entry_fields(word)
            if state == ARMED:
                events.append({"handle": (gen << 20) | (block * self.g.d + offset),
                               "deadline": deadline, "fire_tick": self.now, "owner": owner,
                               "tag": tag, "status": EV_LOST})
        update = {"upd": 1, "node": block, "valid": 0, "deadline": 0, "slot": 0, "pop": 0,
                  "gate": 0, "gate_id": 0}
        return update, events

    def hide(self, block):
        """A parked EXPIRE marks its block's last-level entry invalid until it
        runs."""
        return {"upd": 1, "node": block, "valid": 0, "deadline": 0, "slot": 0, "pop": 0,
                "gate": 0, "gate_id": 0}

    def _fenced(self, op):
        """An operation of a fenced block changes nothing in its entries but
        one. A START leaves as a LOST event and writes its entry to memory,
        RESERVED with its own generation. Markers still return."""
        kind = op["kind"]
        events = []
        if kind == OP_START:
            slot = op["block"] * self.g.d + op["offset"]
            self.words[slot] = entry_word(RESERVED, op["gen"], op["owner"], op["deadline"],
                                          op["tag"])
            self.written.add(slot)
            events.append({"handle": (op["gen"] << 20) | (op["block"] * self.g.d + op["offset"]),
                           "deadline": op["deadline"], "fire_tick": self.now,
                           "owner": op["owner"], "tag": op["tag"], "status": EV_LOST})
        pop = int(kind == OP_EXPIRE)
        gate = int(kind in (OP_START, OP_RESTART))
        update = None
        if pop or gate:
            update = {"upd": 0, "node": op["block"], "valid": 0, "deadline": 0, "slot": 0,
                      "pop": pop, "gate": gate, "gate_id": op["gate_id"] if gate else 0}
        return ST_FENCED, events, 0, update

    def execute(self, op):
        """Apply one executed operation. Returns (status, events, count
        delta, update or None); a HARVEST is applied by harvest()."""
        g = self.g
        block = op["block"]
        self.touch(block)
        self.written = set()
        self.freed = 0
        self.unfenced = None
        if op["kind"] == OP_FENCE_CLEAR:
            return self._clear(op)
        if block in self.fenced:
            return self._fenced(op)
        slot = block * g.d + op["offset"]
        state, gen, owner, deadline, tag = entry_fields(self.word(slot))
        kind = op["kind"]
        status, events, delta = ST_OK, [], 0
        if kind == OP_START:
            self.words[slot] = entry_word(ARMED, op["gen"], op["owner"], op["deadline"], op["tag"])
        elif kind in (OP_STOP, OP_RESTART):
            if state != ARMED or gen != op["gen"]:
                status = ST_STALE
            elif owner != op["owner"]:
                status = ST_NOT_OWNER
            elif kind == OP_STOP:
                self.written.add(slot)
                self.words[slot] = entry_word(FREE, gen)
                delta = 1
            else:
                self.written.add(slot)
                self.words[slot] = entry_word(ARMED, gen, owner, op["deadline"], tag)
        elif kind == OP_EXPIRE:
            for each in range(block * g.d, (block + 1) * g.d):
                state, gen, owner, deadline, tag = entry_fields(self.word(each))
                if state == ARMED and deadline == op["deadline"]:
                    events.append({"handle": (gen << 20) | each, "deadline": deadline,
                                   "fire_tick": self.now, "owner": owner, "tag": tag,
                                   "status": EV_EXPIRED})
                    self.words[each] = entry_word(FREE, gen)
                    self.written.add(each)
                    delta += 1
        elif kind == OP_SWEEP:
            for each in range(block * g.d, (block + 1) * g.d):
                state, gen, owner = entry_fields(self.word(each))[:3]
                if state == ARMED and owner == op["owner"]:
                    self.words[each] = entry_word(FREE, gen)
                    self.written.add(each)
                    delta += 1
            self.freed = delta
        if kind == OP_START:
            self.written.add(slot)
        return status, events, delta, self._update(op)

    def _clear(self, op):
        """A fence clear that read its block: every ARMED entry leaves as a
        LOST event in slot order, ARMED and RESERVED entries turn FREE with
        their generations, and the block is unfenced. A fence clear of a
        block without a fence changes nothing."""
        g = self.g
        block = op["block"]
        if block not in self.fenced:
            return ST_OK, [], 0, None
        events = []
        for each in range(block * g.d, (block + 1) * g.d):
            state, gen, owner, deadline, tag = entry_fields(self.word(each))
            if state == ARMED:
                events.append({"handle": (gen << 20) | each, "deadline": deadline,
                               "fire_tick": self.now, "owner": owner, "tag": tag,
                               "status": EV_LOST})
            if state in (ARMED, RESERVED):
                self.words[each] = entry_word(FREE, gen)
                self.written.add(each)
        self.fenced.discard(block)
        free = sum(1 for each in range(block * g.d, (block + 1) * g.d)
                   if entry_fields(self.word(each))[0] in (FREE, UNWRITTEN))
        self.unfenced = (block, free)
        return ST_OK, events, 0, self._update(op)

    def harvest(self, op, reported):
        """Check and apply the slots a HARVEST reported; return the expected
        count delta and the update message."""
        g = self.g
        block = op["block"]
        self.touch(block)
        if block in self.fenced:
            assert not reported, f"HARVEST of fenced block {block} reserved {reported}"
            return 0, None
        free = [s for s in range(block * g.d, (block + 1) * g.d)
                if entry_fields(self.word(s))[0] in (FREE, UNWRITTEN)]
        offsets = [offset for offset, _ in reported]
        assert len(set(offsets)) == len(offsets), f"HARVEST of block {block}: repeated slots"
        assert len(reported) == min(HARVEST_TAKE, len(free)), \
            f"HARVEST of block {block}: {len(reported)} slots, {len(free)} were FREE"
        for offset, gen in reported:
            slot = block * g.d + offset
            state, now_gen = entry_fields(self.word(slot))[:2]
            assert state in (FREE, UNWRITTEN), f"HARVEST took slot {slot} in state {state}"
            assert gen == now_gen, f"HARVEST slot {slot}: generation {gen}, entry has {now_gen}"
            self.words[slot] = entry_word(RESERVED, now_gen)
        return len(reported), self._update(op)

    def _update(self, op):
        block = op["block"]
        minimum = self.minimum(block)
        changed = minimum != self.stored[block] or op["kind"] in (OP_REBUILD, OP_EXPIRE)
        self.stored[block] = minimum
        pop = int(op["kind"] == OP_EXPIRE)
        gate = int(op["kind"] in (OP_START, OP_RESTART))
        if not (changed or pop or gate):
            return None
        valid, deadline, slot = minimum if changed else INVALID
        return {"upd": int(changed), "node": block, "valid": valid, "deadline": deadline,
                "slot": slot, "pop": pop, "gate": gate,
                "gate_id": op["gate_id"] if gate else 0}
