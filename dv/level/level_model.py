# ============================================================================
# level_model.py
# Reference model of one heap level
# ============================================================================

from dataclasses import dataclass

TIME_MASK = (1 << 32) - 1
GATE_BITS = 6


def key(deadline, now):
    """Signed serial key of a deadline against the time base."""
    k = (deadline - now) & TIME_MASK
    return k - (1 << 32) if k & (1 << 31) else k


# ----------------------------------------------------------------------------
# Geometry
# ----------------------------------------------------------------------------


class Geometry:
    def __init__(self, d, levels, level):
        self.d = d
        self.levels = levels
        self.level = level
        self.d_bits = d.bit_length() - 1
        self.slot_bits = levels * self.d_bits
        self.block_bits = self.slot_bits - self.d_bits
        self.index_bits = (levels - level) * self.d_bits
        self.rows = 1 << ((level - 1) * self.d_bits)
        self.entries = self.rows * d
        # s0 read, s1 merge, a tree stage per two compare levels, write, output
        self.latency = (self.d_bits + 1) // 2 + 3

    @staticmethod
    def from_widths(upd_bits, rd_row_bits, rd_data_bits, level):
        for d in (4, 8, 16, 32, 64):
            d_bits = d.bit_length() - 1
            if rd_row_bits % d_bits:
                continue
            levels = rd_row_bits // d_bits + 1
            slot_bits = levels * d_bits
            if rd_data_bits != d * (33 + slot_bits):
                continue
            if upd_bits != 1 + rd_row_bits + 33 + slot_bits + 2 + GATE_BITS:
                continue
            return Geometry(d, levels, level)
        raise ValueError("port widths match no geometry")


# ----------------------------------------------------------------------------
# Update message (utm_pkg::update_t)
# ----------------------------------------------------------------------------


@dataclass
class Update:
    upd: int = 0
    node: int = 0
    valid: int = 0
    deadline: int = 0
    slot: int = 0
    pop: int = 0
    gate: int = 0
    gate_id: int = 0

    def pack(self, g):
        v = self.upd
        v = (v << g.block_bits) | self.node
        v = (v << 1) | self.valid
        v = (v << 32) | (self.deadline & TIME_MASK)
        v = (v << g.slot_bits) | self.slot
        v = (v << 1) | self.pop
        v = (v << 1) | self.gate
        v = (v << GATE_BITS) | self.gate_id
        return v

    @staticmethod
    def unpack(v, g):
        u = Update()
        u.gate_id = v & ((1 << GATE_BITS) - 1)
        v >>= GATE_BITS
        u.gate = v & 1
        v >>= 1
        u.pop = v & 1
        v >>= 1
        u.slot = v & ((1 << g.slot_bits) - 1)
        v >>= g.slot_bits
        u.deadline = v & TIME_MASK
        v >>= 32
        u.valid = v & 1
        v >>= 1
        u.node = v & ((1 << g.block_bits) - 1)
        v >>= g.block_bits
        u.upd = v & 1
        return u

    def same(self, other):
        """Equal as the receiver sees it: the minimum only counts when upd is
        set, and its deadline and slot only when it is valid."""
        if (self.upd, self.node, self.pop, self.gate) != (other.upd, other.node, other.pop, other.gate):
            return False
        if self.gate and self.gate_id != other.gate_id:
            return False
        if self.upd:
            if self.valid != other.valid:
                return False
            if self.valid and (self.deadline, self.slot) != (other.deadline, other.slot):
                return False
        return True


# ----------------------------------------------------------------------------
# Level
# ----------------------------------------------------------------------------


class LevelModel:
    """Rows of D entries (valid, deadline, index) and each row's stored
    minimum, applied in arrival order."""

    def __init__(self, g):
        self.g = g
        self.reset()

    def reset(self):
        self.entry = {}
        self.row_min = {}

    def entry_of(self, node):
        return self.entry.get(node, (0, 0, 0))

    def slot_of(self, node, index):
        return (node << self.g.index_bits) | index

    def minimum(self, row, now):
        """(valid, deadline, slot) of the row's earliest entry; invalid entries
        lose and equal keys go to the lower position."""
        best = None
        for pos in range(self.g.d):
            node = row * self.g.d + pos
            valid, deadline, index = self.entry_of(node)
            if not valid:
                continue
            if best is None or key(deadline, now) < key(best[1], now):
                best = (1, deadline, self.slot_of(node, index))
        return best if best else (0, 0, 0)

    def apply(self, msg, now):
        """Apply one message; return the message sent up, or None."""
        row = msg.node >> self.g.d_bits
        changed = False
        new = self.row_min.get(row, (0, 0, 0))
        if msg.upd:
            index = msg.slot & ((1 << self.g.index_bits) - 1)
            self.entry[msg.node] = (msg.valid, msg.deadline & TIME_MASK, index)
            old = self.row_min.get(row, (0, 0, 0))
            new = self.minimum(row, now)
            changed = (old[0] != new[0]) or (new[0] and old != new)
            self.row_min[row] = new
        if not (changed or msg.pop or msg.gate):
            return None
        return Update(upd=int(changed), node=row, valid=new[0], deadline=new[1], slot=new[2],
                      pop=msg.pop, gate=msg.gate, gate_id=msg.gate_id)

    def row_entries(self, row):
        """The row as a prefetch read returns it: (valid, deadline, slot) per
        position."""
        out = []
        for pos in range(self.g.d):
            node = row * self.g.d + pos
            valid, deadline, index = self.entry_of(node)
            out.append((valid, deadline, self.slot_of(node, index)))
        return out
