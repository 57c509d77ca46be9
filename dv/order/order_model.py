# ============================================================================
# order_model.py
# Formats and sequential leaf model for the window tests
# ============================================================================

import os

OPC_START, OPC_STOP, OPC_RESTART = 0x01, 0x02, 0x03
ST_OK, ST_STALE, ST_NOT_OWNER, ST_FULL, ST_FENCED = 0x00, 0x06, 0x07, 0x08, 0x09
OP_START, OP_STOP, OP_RESTART, OP_EXPIRE, OP_HARVEST = 0, 1, 2, 3, 4
OP_SWEEP, OP_REBUILD, OP_FENCE_CLEAR = 5, 6, 7
RES_DONE, RES_PARKED, RES_RETRY = 0, 1, 2
FREE, ARMED, RESERVED = 0, 1, 2
HARVEST_TAKE = 4
GEN_MASK = 0xFFF

# window entries: commands, EXPIREs, then the held HARVEST and FENCE_CLEAR
WIN_COMMAND, WIN_EXPIRE = 64, 16
WINDOW = WIN_COMMAND + WIN_EXPIRE + 2
WIN_BITS = (WINDOW - 1).bit_length()


class Geometry:
    def __init__(self):
        defines = dict(item.split("=") for item in os.environ.get("UTM_DEFINES", "").split())
        self.d = int(defines.get("UTM_D", 32))
        self.levels = int(defines.get("UTM_LEVELS", 4))
        self.ports = int(defines.get("UTM_PORTS", 8))
        self.cache_blocks = int(defines.get("UTM_CACHE_BLOCKS", 64))
        self.d_bits = self.d.bit_length() - 1
        self.slot_bits = self.levels * self.d_bits
        self.block_bits = self.slot_bits - self.d_bits
        self.blocks = 1 << self.block_bits
        self.port_bits = max(1, (self.ports - 1).bit_length())
        self.line_bits = (self.cache_blocks - 1).bit_length()


# ----------------------------------------------------------------------------
# Packed structs, first field in the most significant bits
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


class Formats:
    def __init__(self, geometry):
        g = geometry
        self.win_cmd = Struct(("opcode", 8), ("port", g.port_bits), ("rob", 4), ("owner", 6),
                              ("handle", 32), ("deadline", 32), ("tag", 12), ("gate_id", 6))
        self.completion = Struct(("port", g.port_bits), ("rob", 4), ("status", 8),
                                 ("handle", 32))
        self.expire = Struct(("block", g.block_bits), ("deadline", 32))
        self.stash = Struct(("slot", g.slot_bits), ("gen", 12))
        self.harvest = Struct(("handover", 1), ("block", g.block_bits))
        self.leaf_op = Struct(("handover", 1), ("kind", 4), ("win", WIN_BITS), ("replay", 1), ("block", g.block_bits),
                              ("offset", g.d_bits), ("gen", 12), ("owner", 6),
                              ("deadline", 32), ("tag", 12), ("gate", 1), ("gate_id", 6))
        self.result = Struct(("win", WIN_BITS), ("result", 2), ("status", 8), ("freed", g.d_bits + 1))
        self.fill = Struct(("block", g.block_bits))
        self.harvest_rsp = Struct(("handover", 1), ("block", g.block_bits), ("valid", HARVEST_TAKE),
                                  *[(f"offset{k}", g.d_bits) for k in reversed(range(HARVEST_TAKE))],
                                  *[(f"gen{k}", 12) for k in reversed(range(HARVEST_TAKE))])
        self.count = Struct(("block", g.block_bits), ("dec", 1), ("amount", g.d_bits + 1))
        self.line = Struct(("line", g.line_bits), ("resident", 1), ("block", g.block_bits),
                           ("free_count", g.d_bits + 1))
        self.fence = Struct(("block", g.block_bits), ("fenced", 1), ("free_count", g.d_bits + 1))
        self.fence_clear = Struct(("block", g.block_bits))
        self.sweep_op = Struct(("kind", 4), ("block", g.block_bits), ("owner", 6))
        self.sweep_done = Struct(("fenced", 1), ("freed", g.d_bits + 1))


def handle_of(gen, slot):
    return ((gen & GEN_MASK) << 20) | slot


# ----------------------------------------------------------------------------
# Leaf blocks
# ----------------------------------------------------------------------------

class Entry:
    def __init__(self):
        self.state = FREE
        self.gen = 0
        self.owner = 0
        self.deadline = 0
        self.tag = 0


class Leaf:
    """Leaf entries and the effect of each operation, in the order applied."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.entries = {}
        self.events = []
        self.lost = []
        self.fenced = set()

    def entry(self, slot):
        if slot not in self.entries:
            self.entries[slot] = Entry()
        return self.entries[slot]

    def reserve(self, slot):
        self.entry(slot).state = RESERVED

    def start(self, slot, gen, owner, deadline, tag):
        if slot // self.geometry.d in self.fenced:
            # the response has been sent, so the timer leaves as a LOST event
            self.lost.append((slot, gen, deadline))
            return ST_OK
        entry = self.entry(slot)
        entry.state, entry.gen, entry.owner = ARMED, gen, owner
        entry.deadline, entry.tag = deadline, tag
        return ST_OK

    def check(self, slot, gen, owner):
        if slot // self.geometry.d in self.fenced:
            return ST_FENCED
        entry = self.entry(slot)
        if entry.state != ARMED or entry.gen != gen:
            return ST_STALE
        if entry.owner != owner:
            return ST_NOT_OWNER
        return ST_OK

    def stop(self, slot, gen, owner):
        status = self.check(slot, gen, owner)
        if status == ST_OK:
            self.entry(slot).state = FREE
        return status

    def restart(self, slot, gen, owner, deadline):
        status = self.check(slot, gen, owner)
        if status == ST_OK:
            self.entry(slot).deadline = deadline
        return status

    def fence_clear(self, block):
        """Deliver every ARMED entry as LOST, free ARMED and RESERVED entries."""
        d = self.geometry.d
        if block not in self.fenced:
            return ST_OK
        for slot in range(block * d, block * d + d):
            entry = self.entry(slot)
            if entry.state == ARMED:
                self.lost.append((slot, entry.gen, entry.deadline))
            entry.state = FREE
        self.fenced.discard(block)
        return ST_OK

    def sweep(self, block, owner, rebuild=False):
        """Free the owner's ARMED entries without events; returns status, freed."""
        d = self.geometry.d
        if block in self.fenced:
            return ST_FENCED, 0
        freed = 0
        for slot in range(block * d, block * d + d):
            entry = self.entry(slot)
            if not rebuild and entry.state == ARMED and entry.owner == owner:
                entry.state = FREE
                freed += 1
        return ST_OK, freed

    def expire(self, block, deadline):
        d = self.geometry.d
        if block in self.fenced:
            return ST_OK
        for slot in range(block * d, block * d + d):
            entry = self.entry(slot)
            if entry.state == ARMED and entry.deadline == deadline:
                entry.state = FREE
                self.events.append((slot, entry.gen, deadline))
        return ST_OK

    def harvest(self, block, start):
        d = self.geometry.d
        taken = []
        if block in self.fenced:
            return taken
        for step in range(d):
            slot = block * d + (start + step) % d
            entry = self.entry(slot)
            if entry.state == FREE and len(taken) < HARVEST_TAKE:
                entry.state = RESERVED
                taken.append((slot, entry.gen))
        return taken

    def snapshot(self):
        return {slot: (e.state, e.gen, e.owner, e.deadline if e.state == ARMED else 0)
                for slot, e in self.entries.items() if e.state != FREE or e.gen}
