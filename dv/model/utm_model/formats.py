# ============================================================================
# formats.py
# Beat, event and leaf entry layouts of the timer manager
# ============================================================================

from dataclasses import dataclass

MASK32 = 0xFFFFFFFF

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------

START = 0x01
STOP = 0x02
RESTART = 0x03

OK = 0x00
BAD_OPCODE = 0x01
BAD_OWNER = 0x02
BAD_HANDLE = 0x03
HORIZON = 0x04
QUOTA = 0x05
STALE = 0x06
NOT_OWNER = 0x07
FULL = 0x08
FENCED = 0x09

STATUS_NAMES = {
    OK: "OK", BAD_OPCODE: "BAD_OPCODE", BAD_OWNER: "BAD_OWNER",
    BAD_HANDLE: "BAD_HANDLE", HORIZON: "HORIZON", QUOTA: "QUOTA",
    STALE: "STALE", NOT_OWNER: "NOT_OWNER", FULL: "FULL", FENCED: "FENCED",
}
OPCODE_NAMES = {START: "START", STOP: "STOP", RESTART: "RESTART"}

EXPIRED = 0x01
LOST = 0x02

ENT_FREE = 0
ENT_ARMED = 1
ENT_RESERVED = 2
ENT_UNWRITTEN = 3

GEN_MOD = 1 << 12
HORIZON_LIMIT = 1 << 31

# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------

ID_VALUE = 0x544D5531

REG_ID = 0x0000
REG_GEOMETRY = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_PRESCALE = 0x0010
REG_NOW = 0x0014
REG_ROOT_DL = 0x0018
REG_ROOT_SLOT = 0x001C
REG_LEAF_BASE_LO = 0x0020
REG_LEAF_BASE_HI = 0x0024
REG_WRR_WEIGHT = 0x0028
REG_PREFETCH_LEAD = 0x002C
PREFETCH_LEAD_RESET = 320
REG_FENCE_CLEAR = 0x0030
REG_SWEEP_CTRL = 0x0034
REG_SWEEP_STATUS = 0x0038
REG_IRQ_STATUS = 0x0040
REG_IRQ_ENABLE = 0x0044
REG_ERR_INFO = 0x0050
REG_ERR_ADDR_LO = 0x0054
REG_ERR_ADDR_HI = 0x0058
REG_ERR_COUNT = 0x005C

OWNER_BASE = 0x1000
OWNER_STRIDE = 0x40

OWN_CTRL = 0x00
OWN_QUOTA = 0x04
OWN_RING_BASE_LO = 0x08
OWN_RING_BASE_HI = 0x0C
OWN_RING_SIZE = 0x10
OWN_PROD_ADDR_LO = 0x14
OWN_PROD_ADDR_HI = 0x18
OWN_MODERATION = 0x1C
OWN_PROD_INDEX = 0x20
OWN_CONS_INDEX = 0x24
OWN_COUNT = 0x28
OWN_RING_STATUS = 0x2C
OWN_START_COUNT = 0x30
OWN_STOP_COUNT = 0x34
OWN_EXPIRE_COUNT = 0x38
OWN_ERROR_COUNT = 0x3C


def owner_reg(owner, offset):
    return OWNER_BASE + owner * OWNER_STRIDE + offset


# ----------------------------------------------------------------------------
# Geometry
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class Geometry:
    d: int = 32
    levels: int = 4
    ports: int = 8
    owners: int = 64
    cache_blocks: int = 64

    @property
    def d_bits(self):
        return self.d.bit_length() - 1

    @property
    def slot_bits(self):
        return self.levels * self.d_bits

    @property
    def slots(self):
        return 1 << self.slot_bits

    @property
    def blocks(self):
        return self.slots // self.d

    @property
    def block_bytes(self):
        return 8 * self.d

    @property
    def leaf_bytes(self):
        return self.blocks * self.block_bytes

    def register_value(self):
        return (self.d | self.levels << 8 | self.ports << 12
                | self.owners << 16 | self.cache_blocks << 24)

    @classmethod
    def from_register(cls, value):
        return cls(d=value & 0xFF, levels=(value >> 8) & 0xF,
                   ports=(value >> 12) & 0xF, owners=(value >> 16) & 0xFF,
                   cache_blocks=(value >> 24) & 0xFF)


# ----------------------------------------------------------------------------
# Handles and beats
# ----------------------------------------------------------------------------

def handle_of(slot, gen):
    return ((gen % GEN_MOD) << 20) | slot


def handle_slot(handle):
    return handle & 0xFFFFF


def handle_gen(handle):
    return (handle >> 20) & 0xFFF


@dataclass
class Command:
    opcode: int
    owner: int = 0
    cookie: int = 0
    handle: int = 0
    duration: int = 0
    tag: int = 0
    reserved: int = 0

    def encode(self):
        word0 = (self.opcode & 0xFF) | (self.owner & 0xFF) << 8 | (self.cookie & 0xFFFF) << 16
        word3 = (self.tag & 0xFFF) | (self.reserved & 0xFFFFF) << 12
        return (word0 | (self.handle & MASK32) << 32
                | (self.duration & MASK32) << 64 | word3 << 96)

    @classmethod
    def decode(cls, beat):
        word0 = beat & MASK32
        word3 = (beat >> 96) & MASK32
        return cls(opcode=word0 & 0xFF, owner=(word0 >> 8) & 0xFF,
                   cookie=(word0 >> 16) & 0xFFFF, handle=(beat >> 32) & MASK32,
                   duration=(beat >> 64) & MASK32, tag=word3 & 0xFFF,
                   reserved=word3 >> 12)


@dataclass
class Response:
    status: int
    cookie: int
    handle: int
    reserved: int = 0

    def encode(self):
        return ((self.status & 0xFF) | (self.reserved & 0xFF) << 8
                | (self.cookie & 0xFFFF) << 16 | (self.handle & MASK32) << 32)

    @classmethod
    def decode(cls, beat):
        return cls(status=beat & 0xFF, reserved=(beat >> 8) & 0xFF,
                   cookie=(beat >> 16) & 0xFFFF, handle=(beat >> 32) & MASK32)


@dataclass
class Event:
    handle: int
    deadline: int
    fire_tick: int
    status: int
    owner: int
    tag: int
    reserved: int = 0

    def encode(self):
        word3 = ((self.status & 0xFF) | (self.owner & 0xFF) << 8
                 | (self.tag & 0xFFF) << 16 | (self.reserved & 0xF) << 28)
        return (self.handle | self.deadline << 32 | self.fire_tick << 64
                | word3 << 96).to_bytes(16, "little")

    @classmethod
    def decode(cls, data):
        value = int.from_bytes(bytes(data[:16]), "little")
        word3 = (value >> 96) & MASK32
        return cls(handle=value & MASK32, deadline=(value >> 32) & MASK32,
                   fire_tick=(value >> 64) & MASK32, status=word3 & 0xFF,
                   owner=(word3 >> 8) & 0xFF, tag=(word3 >> 16) & 0xFFF,
                   reserved=word3 >> 28)


@dataclass
class LeafEntry:
    deadline: int = 0
    gen: int = 0
    owner: int = 0
    state: int = ENT_FREE
    tag: int = 0

    def encode(self):
        return (self.deadline | self.gen << 32 | self.owner << 44
                | self.state << 50 | self.tag << 52).to_bytes(8, "little")

    @classmethod
    def decode(cls, data):
        value = int.from_bytes(bytes(data[:8]), "little")
        return cls(deadline=value & MASK32, gen=(value >> 32) & 0xFFF,
                   owner=(value >> 44) & 0x3F, state=(value >> 50) & 0x3,
                   tag=(value >> 52) & 0xFFF)

    @property
    def armed(self):
        return self.state == ENT_ARMED


# ----------------------------------------------------------------------------
# Serial time
# ----------------------------------------------------------------------------

def serial_diff(a, b):
    """a - b as a signed 32-bit number."""
    diff = (a - b) & MASK32
    return diff - (1 << 32) if diff & 0x80000000 else diff
