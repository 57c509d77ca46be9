# ============================================================================
# csr_model.py
# Reference model of the register map
# ============================================================================

import os

OKAY = 0
SLVERR = 2
COUNT_BITS = 21
RING_IDX_BITS = 21
OWNER_BASE = 0x1000
OWNER_STRIDE = 0x40


class Geometry:
    def __init__(self):
        defines = dict(item.split("=") for item in os.environ.get("UTM_DEFINES", "").split())
        self.d = int(defines.get("UTM_D", 32))
        self.levels = int(defines.get("UTM_LEVELS", 4))
        self.ports = int(defines.get("UTM_PORTS", 8))
        self.owners = int(defines.get("UTM_OWNERS", 64))
        self.cache_blocks = int(defines.get("UTM_CACHE_BLOCKS", 64))
        self.slot_bits = self.levels * (self.d.bit_length() - 1)
        self.block_bits = self.slot_bits - (self.d.bit_length() - 1)


# ----------------------------------------------------------------------------
# Register map: name, offset, access, reset, writable mask
# ----------------------------------------------------------------------------

GLOBAL_REGS = [
    ("ID", 0x00, "RO", 0x544D5531, 0),
    ("GEOMETRY", 0x04, "RO", None, 0),
    ("CTRL", 0x08, "RW", 0, 0x1),
    ("STATUS", 0x0C, "RO", 0, 0),
    ("PRESCALE", 0x10, "RW", 1, 0xFFFFFFFF),
    ("NOW", 0x14, "NOW", 0, 0xFFFFFFFF),
    ("ROOT_DL", 0x18, "RO", 0, 0),
    ("ROOT_SLOT", 0x1C, "RO", 0, 0),
    ("LEAF_BASE_LO", 0x20, "RW", 0, 0xFFFFF000),
    ("LEAF_BASE_HI", 0x24, "RW", 0, 0xFF),
    ("WRR_WEIGHT", 0x28, "RW", None, None),
    ("PREFETCH_LEAD", 0x2C, "RW", 320, 0xFFFF),
    ("FENCE_CLEAR", 0x30, "FENCE", 0, 0),
    ("SWEEP_CTRL", 0x34, "SWEEP", 0, 0x33F),
    ("SWEEP_STATUS", 0x38, "RO", 0, 0),
    ("IRQ_STATUS", 0x40, "W1C", 0, 0x1),
    ("IRQ_ENABLE", 0x44, "RW", 0, 0x1),
    ("ERR_INFO", 0x50, "RO", 0, 0),
    ("ERR_ADDR_LO", 0x54, "RO", 0, 0),
    ("ERR_ADDR_HI", 0x58, "RO", 0, 0),
    ("ERR_COUNT", 0x5C, "RO", 0, 0),
]

OWNER_REGS = [
    ("OWNER_CTRL", 0x00, "RW", 0x0000FF00, 0x0000FF01),
    ("QUOTA", 0x04, "RW", 0, 0x001FFFFF),
    ("RING_BASE_LO", 0x08, "RW", 0, 0xFFFFFFF0),
    ("RING_BASE_HI", 0x0C, "RW", 0, 0xFF),
    ("RING_SIZE", 0x10, "RW", 4, 0x1F),
    ("PROD_ADDR_LO", 0x14, "RW", 0, 0xFFFFFFFC),
    ("PROD_ADDR_HI", 0x18, "RW", 0, 0xFF),
    ("MODERATION", 0x1C, "RW", 0, 0xFFFF00FF),
    ("PROD_INDEX", 0x20, "RO", 0, 0),
    ("CONS_INDEX", 0x24, "CONS", 0, 0),
    ("COUNT", 0x28, "RO", 0, 0),
    ("RING_STATUS", 0x2C, "RO", 0, 0),
    ("START_COUNT", 0x30, "RO", 0, 0),
    ("STOP_COUNT", 0x34, "RO", 0, 0),
    ("EXPIRE_COUNT", 0x38, "RO", 0, 0),
    ("ERROR_COUNT", 0x3C, "RO", 0, 0),
]

UNMAPPED = [0x3C, 0x48, 0x4C, 0x60, 0x100, 0xFFC]
COUNTER_REGS = ("START_COUNT", "STOP_COUNT", "EXPIRE_COUNT", "ERROR_COUNT")
MASK32 = 0xFFFFFFFF

# error kinds of the log
ERR_FILL, ERR_WRITEBACK, ERR_EVENT, ERR_PROD = 1, 2, 3, 4

RING_REGS = ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "PROD_ADDR_LO", "PROD_ADDR_HI")


def owner_address(owner, name):
    offset = {entry[0]: entry[1] for entry in OWNER_REGS}[name]
    return OWNER_BASE + owner * OWNER_STRIDE + offset


def global_address(name):
    return {entry[0]: entry[1] for entry in GLOBAL_REGS}[name]


class Ring:
    def __init__(self):
        self.prod = 0
        self.cons = 0
        self.failed = 0


class CsrModel:
    def __init__(self, geometry):
        self.geometry = geometry
        self.values = {}
        self.count = [0] * geometry.owners
        self.rings = [Ring() for _ in range(geometry.owners)]
        self.now = 0
        self.root = (0, 0, 0)
        self.root_idle = 1
        self.ingress_idle = 1
        self.init_done = 0
        self.sweep_busy = 0
        self.sweep_fenced = 0
        self.reset()

    def reset(self):
        g = self.geometry
        self.irq_status = 0
        self.err_log = (0, 0, 0, 0)          # kind, address, owner known, owner
        self.err_count = 0
        self.counters = [dict.fromkeys(COUNTER_REGS, 0) for _ in range(g.owners)]
        self.values = {}
        for name, offset, access, value, _ in GLOBAL_REGS:
            self.values[offset] = value
        self.values[global_address("GEOMETRY")] = (g.d | g.levels << 8 | g.ports << 12 |
                                                  g.owners << 16 | g.cache_blocks << 24)
        self.values[global_address("WRR_WEIGHT")] = sum(1 << (4 * p) for p in range(g.ports))
        for owner in range(g.owners):
            for name, offset, access, value, _ in OWNER_REGS:
                self.values[OWNER_BASE + owner * OWNER_STRIDE + offset] = value

    def entry(self, address):
        """(name, access, writable mask, owner) of an address, None when unmapped."""
        address &= 0xFFFC
        if address < 0x1000:
            for name, offset, access, _, mask in GLOBAL_REGS:
                if offset == address:
                    if name == "WRR_WEIGHT":
                        mask = (1 << (4 * self.geometry.ports)) - 1
                    return name, access, mask, None
            return None
        owner = (address - OWNER_BASE) // OWNER_STRIDE
        if address < OWNER_BASE or owner >= self.geometry.owners:
            return None
        for name, offset, access, _, mask in OWNER_REGS:
            if offset == address % OWNER_STRIDE:
                return name, access, mask, owner
        return None

    # ------------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------------

    def read(self, address):
        entry = self.entry(address)
        if entry is None:
            return SLVERR, 0
        name, access, mask, owner = entry
        kind, err_address, known, err_owner = self.err_log
        live = {"STATUS": self.init_done, "NOW": self.now, "ROOT_DL": self.root[1],
                "ROOT_SLOT": self.root[0] << 31 | self.root[2],
                "SWEEP_STATUS": self.sweep_fenced << 8 | self.sweep_busy,
                "IRQ_STATUS": self.irq_status,
                "ERR_INFO": self.irq_status << 31 | known << 16 | err_owner << 8 | kind,
                "ERR_ADDR_LO": err_address & MASK32, "ERR_ADDR_HI": err_address >> 32,
                "ERR_COUNT": self.err_count, "FENCE_CLEAR": 0}
        if name in live:
            return OKAY, live[name]
        if owner is not None:
            ring = self.rings[owner]
            live = {"PROD_INDEX": ring.prod, "CONS_INDEX": ring.cons,
                    "COUNT": self.count[owner], "RING_STATUS": ring.failed}
            live.update(self.counters[owner])
            if name in live:
                return OKAY, live[name]
        return OKAY, self.values[address & 0xFFFC]

    # ------------------------------------------------------------------------
    # Writes: (response, forwarded consumer index or None)
    # ------------------------------------------------------------------------

    def owner_value(self, owner, name):
        return self.values[owner_address(owner, name)]

    def write(self, address, data):
        entry = self.entry(address)
        if entry is None:
            return SLVERR, None
        name, access, mask, owner = entry
        if access == "RO":
            return SLVERR, None
        if name == "NOW":
            if self.values[global_address("CTRL")] & 1 or not self.root_idle \
                    or not self.ingress_idle:
                return SLVERR, None
            self.now = data
            return OKAY, None
        if name == "FENCE_CLEAR":
            return OKAY, None
        if name == "IRQ_STATUS":
            if data & 1:
                self.irq_status = 0
            return OKAY, None
        if name == "SWEEP_CTRL":
            if self.sweep_refused(data):
                return SLVERR, None
        if name == "CONS_INDEX":
            ring_log2 = self.owner_value(owner, "RING_SIZE")
            if data >> (ring_log2 + 1):
                return SLVERR, None
            return None, (owner, data)
        if owner is not None:
            idle = not (self.owner_value(owner, "OWNER_CTRL") & 1) and self.count[owner] == 0
            if name == "QUOTA" and (data & mask) > 1 << self.owner_value(owner, "RING_SIZE"):
                return SLVERR, None
            if name in RING_REGS and not idle:
                return SLVERR, None
            if name == "RING_SIZE":
                size = data & 0x1F
                if size < 4 or size > 20 or (1 << size) < self.owner_value(owner, "QUOTA"):
                    return SLVERR, None
        self.values[address & 0xFFFC] = data & mask
        return OKAY, None

    def sweep_refused(self, data):
        owner, flush, rebuild = data & 0x3F, (data >> 8) & 1, (data >> 9) & 1
        if self.sweep_busy or owner >= self.geometry.owners or flush == rebuild:
            return True
        return bool(flush and self.owner_value(owner, "OWNER_CTRL") & 1)

    def fence_block(self, data):
        return data & ((1 << self.geometry.block_bits) - 1)

    # ------------------------------------------------------------------------
    # Reports from the units, all of one cycle
    # ------------------------------------------------------------------------

    def errors(self, reports, cleared=False):
        '''Memory error reports of one cycle, the leaf cache's first. A clear
        of IRQ_STATUS in the same cycle comes before them.'''
        if cleared:
            self.irq_status = 0
        for report in reports:
            if not self.irq_status:
                self.err_log = report
            self.irq_status = 1
            self.err_count = min(self.err_count + 1, MASK32)

    def command_stat(self, owner, start, stop):
        counters = self.counters[owner]
        if start:
            counters["START_COUNT"] = (counters["START_COUNT"] + 1) & MASK32
        if stop:
            counters["STOP_COUNT"] = (counters["STOP_COUNT"] + 1) & MASK32

    def event_stat(self, owner, expired, discarded):
        counters = self.counters[owner]
        if expired:
            counters["EXPIRE_COUNT"] = (counters["EXPIRE_COUNT"] + 1) & MASK32
        counters["ERROR_COUNT"] = (counters["ERROR_COUNT"] + discarded) & MASK32

    def ring_fail(self, owner):
        address = owner_address(owner, "OWNER_CTRL")
        self.values[address] &= ~1
        self.rings[owner].failed = 1

    def consume(self, owner, index):
        """Event-queue decision on a forwarded index: refused when beyond the producer."""
        ring = self.rings[owner]
        modulus = 2 << self.owner_value(owner, "RING_SIZE")
        if (index - ring.cons) % modulus > (ring.prod - ring.cons) % modulus:
            return True
        ring.cons = index
        return False
