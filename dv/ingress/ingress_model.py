# ============================================================================
# ingress_model.py
# Reference model of command checks, quota and beat formats
# ============================================================================

import os

OPC_START = 0x01
OPC_STOP = 0x02
OPC_RESTART = 0x03

ST_OK = 0x00
ST_BAD_OPCODE = 0x01
ST_BAD_OWNER = 0x02
ST_BAD_HANDLE = 0x03
ST_HORIZON = 0x04
ST_QUOTA = 0x05
ST_STALE = 0x06
ST_NOT_OWNER = 0x07
ST_FULL = 0x08
ST_FENCED = 0x09

COUNT_BITS = 21
RSP_DEPTH = 16
MASK32 = 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Geometry
# ----------------------------------------------------------------------------

class Geometry:
    def __init__(self):
        defines = dict(item.split("=") for item in os.environ.get("UTM_DEFINES", "").split())
        self.d = int(defines.get("UTM_D", 32))
        self.levels = int(defines.get("UTM_LEVELS", 4))
        self.ports = int(defines.get("UTM_PORTS", 8))
        self.owners = int(defines.get("UTM_OWNERS", 64))
        self.slot_bits = self.levels * (self.d.bit_length() - 1)
        self.port_bits = max(1, (self.ports - 1).bit_length())


# ----------------------------------------------------------------------------
# Beats
# ----------------------------------------------------------------------------

def command_beat(opcode, owner, cookie, handle, duration, tag, reserved=0):
    word0 = (opcode & 0xFF) | ((owner & 0xFF) << 8) | ((cookie & 0xFFFF) << 16)
    word3 = (tag & 0xFFF) | ((reserved & 0xFFFFF) << 12)
    return word0 | (handle & MASK32) << 32 | (duration & MASK32) << 64 | word3 << 96


def response_fields(beat):
    return {"status": beat & 0xFF, "reserved": (beat >> 8) & 0xFF,
            "cookie": (beat >> 16) & 0xFFFF, "handle": (beat >> 32) & MASK32}


class Command:
    def __init__(self, opcode, owner, cookie=0, handle=0, duration=0, tag=0, reserved=0):
        self.opcode = opcode
        self.owner = owner
        self.cookie = cookie
        self.handle = handle
        self.duration = duration
        self.tag = tag
        self.reserved = reserved

    def beat(self):
        return command_beat(self.opcode, self.owner, self.cookie, self.handle, self.duration,
                            self.tag, self.reserved)

    @property
    def is_insert(self):
        return self.opcode in (OPC_START, OPC_RESTART)


# ----------------------------------------------------------------------------
# Owners, checks and quota
# ----------------------------------------------------------------------------

class Owner:
    def __init__(self):
        self.enable = False
        self.port_mask = 0xFF
        self.quota = 0


class IngressModel:
    def __init__(self, geometry):
        self.geometry = geometry
        self.owners = [Owner() for _ in range(geometry.owners)]
        self.count = [0] * geometry.owners

    def check(self, command, port):
        """Status of the ingress checks, in their order; ST_OK when all pass."""
        if command.opcode not in (OPC_START, OPC_STOP, OPC_RESTART):
            return ST_BAD_OPCODE
        if command.owner >= self.geometry.owners:
            return ST_BAD_OWNER
        owner = self.owners[command.owner]
        if not owner.enable or not (owner.port_mask >> port) & 1:
            return ST_BAD_OWNER
        if command.opcode in (OPC_STOP, OPC_RESTART):
            if (command.handle & 0xFFFFF) >> self.geometry.slot_bits:
                return ST_BAD_HANDLE
        if command.is_insert and command.duration >= 1 << 31:
            return ST_HORIZON
        if command.opcode == OPC_START and self.count[command.owner] >= owner.quota:
            return ST_QUOTA
        return ST_OK

    def accept(self, command, port):
        status = self.check(command, port)
        if status == ST_OK and command.opcode == OPC_START:
            self.count[command.owner] += 1
        return status

    def complete(self, command, status):
        """Quota released by a window completion."""
        if command.opcode == OPC_START and status != ST_OK:
            self.count[command.owner] -= 1
        if command.opcode == OPC_STOP and status == ST_OK:
            self.count[command.owner] -= 1

    def release(self, owner, amount):
        self.count[owner] -= amount
        assert self.count[owner] >= 0


def expected_response(command, status, new_handle=0):
    if command.opcode == OPC_START:
        handle = new_handle if status == ST_OK else 0
    else:
        handle = command.handle
    return {"status": status, "reserved": 0, "cookie": command.cookie, "handle": handle}


def pack_owner_cfg(owners):
    """owner_cfg_t array: enable, port mask, quota, then fields ingress ignores."""
    width = 1 + 8 + COUNT_BITS + 40 + 5 + 40 + 8 + 16
    value = 0
    for index, owner in enumerate(owners):
        item = (int(owner.enable) << (width - 1)) | (owner.port_mask << (width - 9)) | \
            (owner.quota << (width - 9 - COUNT_BITS)) | (4 << 64)
        value |= item << (index * width)
    return value


def pack_global_cfg(geometry, enable, weights):
    value = int(enable)
    value = (value << 32) | 1
    value = (value << 40)
    for port in reversed(range(geometry.ports)):
        value = (value << 4) | (weights[port] & 0xF)
    return value


def unpack_win_cmd(geometry, value):
    fields = {}
    layout = [("gate_id", 6), ("tag", 12), ("deadline", 32), ("handle", 32), ("owner", 6),
              ("rob", 4), ("port", geometry.port_bits), ("opcode", 8)]
    for name, bits in layout:
        fields[name] = value & ((1 << bits) - 1)
        value >>= bits
    return fields


def pack_completion(geometry, port, rob, status, handle):
    value = port
    value = (value << 4) | rob
    value = (value << 8) | status
    return (value << 32) | (handle & MASK32)


def pack_release(owner, amount):
    return (owner << COUNT_BITS) | amount


# ----------------------------------------------------------------------------
# Grant order
# ----------------------------------------------------------------------------

class WrrModel:
    """Weighted round-robin of the Interface Specification, section 4.4.

    A port of weight w is granted up to w commands in a row while it has
    commands waiting, and the grant then passes to the next port after it in
    index order, wrapping, that has a command waiting. A weight of 0 acts as
    1. A port whose response stream is held back may be passed over as if it
    had no command waiting. The first grant seen starts a run.
    """

    def __init__(self, weights):
        self.weights = [max(1, weight) for weight in weights]
        self.port = None
        self.run = 0

    def preference(self):
        """Ports in the order the rule offers them the next grant."""
        count = len(self.weights)
        order = [self.port] if self.run < self.weights[self.port] else []
        return order + [(self.port + step) % count for step in range(1, count + 1)]

    def take(self, port, waiting, passable):
        """Follow a grant to port, given the ports with a command waiting and
        those of them that may be passed over. Returns the ports passed over,
        or None if the rule does not allow the grant."""
        if self.port is None:
            self.port = port
            self.run = 1
            return []
        passed = []
        for candidate in self.preference():
            if candidate == port and port in waiting and port not in passed:
                break
            if candidate in waiting:
                if candidate not in passable:
                    return None
                passed.append(candidate)
        else:
            return None
        stay = port == self.port and self.run < self.weights[port] and not passed
        self.run = self.run + 1 if stay else 1
        self.port = port
        return passed

    def expected(self, waiting):
        """The port the strict rule grants next, with no port passed over."""
        if self.port is None:
            return None
        for candidate in self.preference():
            if candidate in waiting:
                return candidate
        return None
