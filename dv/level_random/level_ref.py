# ============================================================================
# level_ref.py
# Transaction-level reference model of one heap level
# ============================================================================

from dataclasses import dataclass

TIME_MASK = (1 << 32) - 1
GATE_BITS = 6
INVALID = (0, 0, 0)


def serial_key(deadline, now):
    value = (deadline - now) & TIME_MASK
    return value - (1 << 32) if value >> 31 else value


# ----------------------------------------------------------------------------
# Geometry
# ----------------------------------------------------------------------------


class LevelGeometry:
    def __init__(self, d, levels, level):
        self.d = d
        self.levels = levels
        self.level = level
        self.d_bits = d.bit_length() - 1
        self.slot_bits = levels * self.d_bits
        self.block_bits = self.slot_bits - self.d_bits
        self.rows = d ** (level - 1)
        self.entries = d ** level
        self.subtree = d ** (levels - level)
        self.min_bits = 33 + self.slot_bits

    @classmethod
    def from_ports(cls, dut):
        """Geometry from the port widths of utm_level and its LEVEL."""
        block_bits = len(dut.root_rd_row)
        d_bits = len(dut.child_upd) - 42 - 2 * block_bits
        levels = block_bits // d_bits + 1
        return cls(1 << d_bits, levels, int(dut.LEVEL.value))

    def __str__(self):
        return f"D={self.d} LEVELS={self.levels} LEVEL={self.level}"


# ----------------------------------------------------------------------------
# Update message (update_t, first field most significant)
# ----------------------------------------------------------------------------


@dataclass
class Message:
    upd: int = 0
    node: int = 0
    valid: int = 0
    deadline: int = 0
    slot: int = 0
    pop: int = 0
    gate: int = 0
    gate_id: int = 0

    @property
    def minimum(self):
        return (self.valid, self.deadline, self.slot) if self.valid else INVALID

    def pack(self, g):
        value = self.upd
        value = (value << g.block_bits) | self.node
        value = (value << 1) | self.valid
        value = (value << 32) | self.deadline
        value = (value << g.slot_bits) | self.slot
        value = (value << 1) | self.pop
        value = (value << 1) | self.gate
        return (value << GATE_BITS) | self.gate_id

    @classmethod
    def unpack(cls, value, g):
        fields = {}
        for name, width in (("gate_id", GATE_BITS), ("gate", 1), ("pop", 1),
                            ("slot", g.slot_bits), ("deadline", 32), ("valid", 1),
                            ("node", g.block_bits), ("upd", 1)):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return cls(**fields)

    def markers(self):
        return (self.pop, self.gate, self.gate_id if self.gate else 0)


def unpack_row(value, g):
    row = []
    for position in range(g.d):
        bits = (value >> (position * g.min_bits)) & ((1 << g.min_bits) - 1)
        slot = bits & ((1 << g.slot_bits) - 1)
        deadline = (bits >> g.slot_bits) & TIME_MASK
        valid = bits >> (g.slot_bits + 32)
        row.append((1, deadline, slot) if valid else INVALID)
    return row


# ----------------------------------------------------------------------------
# Level
# ----------------------------------------------------------------------------


class LevelRef:
    """Rows of minima with their stored row minimum.

    The model applies each message in arrival order and returns the message
    that the level must forward, or None.
    """

    def __init__(self, g):
        self.g = g
        self.reset()

    def reset(self):
        self.rows = {}
        self.stored = {}

    def row(self, index):
        return self.rows.get(index, [INVALID] * self.g.d)

    def row_minimum(self, index, now):
        best = None
        for position, entry in enumerate(self.row(index)):
            rank = (0, serial_key(entry[1], now), position) if entry[0] else (1, 0, position)
            if best is None or rank < best[0]:
                best = (rank, entry)
        return best[1]

    def winner(self, index, now):
        entries = self.row(index)
        return entries.index(self.row_minimum(index, now))

    def apply(self, message, now):
        row = message.node >> self.g.d_bits
        changed = False
        if message.upd:
            entries = list(self.row(row))
            entries[message.node & (self.g.d - 1)] = message.minimum
            self.rows[row] = entries
            minimum = self.row_minimum(row, now)
            changed = minimum != self.stored.get(row, INVALID)
            self.stored[row] = minimum
        if not (changed or message.pop or message.gate):
            return None
        valid, deadline, slot = self.stored.get(row, INVALID) if changed else INVALID
        return Message(upd=int(changed), node=row, valid=valid, deadline=deadline, slot=slot,
                       pop=message.pop, gate=message.gate,
                       gate_id=message.gate_id if message.gate else 0)
