# ============================================================================
# evq_model.py
# Reference model of the event rings
# ============================================================================

from collections import deque

RING_IDX_BITS = 21
COUNT_BITS = 21
EVENT_BYTES = 16
EXPIRED = 0x01
LOST = 0x02


def index_mask(log2):
    """Indices count modulo twice the ring size."""
    return (2 << log2) - 1


def event_address(base, log2, index):
    return base + (index % (1 << log2)) * EVENT_BYTES


def event_bytes(handle, deadline, fire, status, owner, tag):
    """Four little-endian words: handle, deadline, fire tick, status/owner/tag."""
    word3 = status | (owner << 8) | (tag << 16)
    return b"".join(w.to_bytes(4, "little") for w in (handle, deadline, fire, word3))


def cons_write(old, new, prod, log2):
    """Outcome of a CONS_INDEX write: (refused, events released)."""
    mask = index_mask(log2)
    if new & ~mask:
        return True, 0
    amount = (new - old) & mask
    if amount > ((prod - old) & mask):
        return True, 0
    return False, amount


class Owner:
    """One owner's ring as software sees it."""

    def __init__(self, base, log2, prod_addr, mod_count=0, mod_ticks=0):
        self.base = base
        self.log2 = log2
        self.prod_addr = prod_addr
        self.mod_count = mod_count
        self.mod_ticks = mod_ticks
        self.sent = []          # events in the order they were handed over
        self.written = 0        # event writes seen
        self.responded = 0      # event write responses returned
        self.prod_seen = 0      # unbounded index of the last producer writeback
        self.cons = 0           # consumer index (modulo twice the size)
        self.consumed = 0       # unbounded count of consumed events
        self.prod_pending = deque()  # writeback values awaiting responses
        self.prod_acked = 0     # index of the last answered writeback
        self.counted = 0        # events counted towards the interrupt
        self.prod_unbounded = deque()  # the same writebacks as unbounded indices
        self.covered = 0        # unbounded index of the last OKAY writeback
        self.statuses = deque() # statuses of written events awaiting responses
        self.failed = False

    @property
    def size(self):
        return 1 << self.log2

    @property
    def mask(self):
        return index_mask(self.log2)

    def unconsumed(self):
        return len(self.sent) - self.consumed

    def discarded(self):
        '''A failed ring discards every event not covered by an OKAY writeback.'''
        return len(self.sent) - self.covered if self.failed else 0

    def shown_prod(self):
        '''PROD_INDEX: responses returned, or the last OKAY writeback once failed.'''
        return (self.covered if self.failed else self.responded) & self.mask

    def prod_index(self):
        return self.responded & self.mask

    def next_write(self):
        """Address and bytes of the next event write of this owner."""
        index = self.written
        return event_address(self.base, self.log2, index), self.sent[index]

    def check_prod(self, value):
        """A writeback may only cover events whose responses have returned,
        and never goes backwards."""
        behind = (self.responded - value) & self.mask
        unbounded = self.responded - behind
        assert unbounded >= self.prod_seen, \
            f"producer index {value} went back from {self.prod_seen & self.mask}"
        self.prod_seen = unbounded
        self.prod_unbounded.append(unbounded)

    # ------------------------------------------------------------------------
    # Interrupt
    # ------------------------------------------------------------------------

    def count_writeback(self, value):
        """An answered writeback counts the events it newly covers."""
        self.counted += (value - self.prod_acked) & self.mask
        self.prod_acked = value

    def clear_irq(self):
        self.counted = 0

    def irq_due(self):
        """Count rule: moderation count 0 or 1 means every event."""
        return self.counted >= max(1, self.mod_count)

    def irq_allowed(self):
        """The tick rule can raise the interrupt on any counted event."""
        return self.irq_due() or (self.mod_ticks != 0 and self.counted > 0)
