# ============================================================================
# utm_coverage.py
# Functional cover points of the top-level bench
# ============================================================================

import json

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from utm_model import formats as fmt

OPCODES = [fmt.START, fmt.STOP, fmt.RESTART, 0]
STATUSES = sorted(fmt.STATUS_NAMES)

# statuses each opcode can legally end in
LEGAL = {
    fmt.START: {fmt.OK, fmt.BAD_OWNER, fmt.HORIZON, fmt.QUOTA, fmt.FULL},
    fmt.STOP: {fmt.OK, fmt.BAD_OWNER, fmt.BAD_HANDLE, fmt.STALE, fmt.NOT_OWNER},
    fmt.RESTART: {fmt.OK, fmt.BAD_OWNER, fmt.BAD_HANDLE, fmt.HORIZON, fmt.STALE, fmt.NOT_OWNER},
    0: {fmt.BAD_OPCODE},
}


def _illegal(pair):
    opcode, status = pair
    return status not in LEGAL[opcode]


@CoverPoint("top.rsp.opcode", xf=lambda op, st, port: op if op in LEGAL else 0, bins=OPCODES)
@CoverPoint("top.rsp.status", xf=lambda op, st, port: st, bins=STATUSES)
@CoverPoint("top.rsp.port", xf=lambda op, st, port: port, bins=list(range(8)))
@CoverCross("top.rsp.opcode_x_status", items=["top.rsp.opcode", "top.rsp.status"],
            ign_bins=[(op, st) for op in OPCODES for st in STATUSES if _illegal((op, st))])
def sample_response(opcode, status, port):
    pass


def _late_bin(late):
    if late < 64:
        return "under 64"
    if late < 512:
        return "under 512"
    if late < 4096:
        return "under 4096"
    return "4096 or more"


@CoverPoint("top.event.owner_low", xf=lambda owner, late: min(owner, 8), bins=list(range(9)))
@CoverPoint("top.event.lateness", xf=lambda owner, late: _late_bin(late),
            bins=["under 64", "under 512", "under 4096", "4096 or more"])
def sample_event(owner, late):
    pass


# ----------------------------------------------------------------------------
# Corner cases of the specification
# ----------------------------------------------------------------------------

MASK32 = 0xFFFFFFFF
LOAD = 8          # commands in flight that count as load for a fill error

CORNERS = [
    "stop at root match, stop won",
    "stop at root match, expiry won",
    "restart at root match, restart won",
    "restart at root match, expiry won",
    "restart raising a block minimum during a sibling fill",
    "stale handle after slot reuse",
    "stop from a non-owner",
    "restart from a non-owner",
    "insert across the tick wrap",
    "event of a timer inserted across the tick wrap",
    "START answered FULL",
    "START answered QUOTA with every slot live",
    "fill error under load",
]


@CoverPoint("top.corner", xf=lambda name: name, bins=CORNERS)
def sample_corner(name):
    pass


def _signed(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Corners:
    """Recognizes the corner cases from the bench's hooks and the model's
    view of each command at acceptance."""

    def __init__(self):
        self.reads = {}
        self.wrapped = set()
        self.raising = []

    def accepted(self, bench, entry):
        if entry is None or entry.ingress is not None:
            return
        cmd, model, geo = entry.cmd, bench.model, bench.geo
        entry.corner_due = False
        entry.corner_raise = False
        timer = entry.timer
        if cmd.opcode in (fmt.STOP, fmt.RESTART) and timer is not None:
            distance = _signed(timer.dl_lo - entry.now_lo)
            entry.corner_due = -2 <= distance <= 2
        if cmd.opcode == fmt.RESTART and timer is not None:
            block = fmt.handle_slot(cmd.handle) // geo.d
            old = timer.dl_lo
            new = (entry.now_lo + cmd.duration) & MASK32
            others = []
            for slot in range(block * geo.d, (block + 1) * geo.d):
                other = model.timers.get(model.slot_handle.get(slot))
                if other is not None and other is not timer and other.state == "live":
                    others.append(_signed(other.dl_lo - entry.now_lo))
            minimum = not others or _signed(old - entry.now_lo) <= min(others)
            raised = _signed(new - old) > 0
            entry.corner_block = block
            entry.corner_d = geo.d
            entry.corner_raise = minimum and raised and any(
                other != block and other // geo.d == block // geo.d for other in self.reads)
            if minimum and raised and not entry.corner_raise:
                # a sibling read that starts before the answer counts too
                # (entries lost to a reset age out)
                self.raising = self.raising[-63:] + [entry]
        if cmd.opcode in (fmt.START, fmt.RESTART) and entry.now_lo + cmd.duration > MASK32:
            entry.corner_wrap = True

    def answered(self, bench, entry, rsp):
        if entry is None or rsp is None:
            return
        cmd, model = entry.cmd, bench.model
        opcode, status = cmd.opcode, rsp.status
        if getattr(entry, "corner_due", False):
            name = "stop" if opcode == fmt.STOP else "restart"
            if status == fmt.OK:
                sample_corner(f"{name} at root match, {name} won")
            elif status == fmt.STALE:
                sample_corner(f"{name} at root match, expiry won")
        self.raising = [other for other in self.raising if other is not entry]
        if getattr(entry, "corner_raise", False) and status == fmt.OK:
            sample_corner("restart raising a block minimum during a sibling fill")
        if status == fmt.STALE and opcode in (fmt.STOP, fmt.RESTART):
            holder = model.slot_handle.get(fmt.handle_slot(cmd.handle))
            if holder is not None and holder != cmd.handle:
                sample_corner("stale handle after slot reuse")
        if status == fmt.NOT_OWNER:
            sample_corner("stop from a non-owner" if opcode == fmt.STOP else "restart from a non-owner")
        if getattr(entry, "corner_wrap", False) and status == fmt.OK:
            sample_corner("insert across the tick wrap")
            self.wrapped.add(rsp.handle)
        if opcode == fmt.START and status == fmt.FULL:
            sample_corner("START answered FULL")
        if opcode == fmt.START and status == fmt.QUOTA and entry.live_all >= bench.geo.slots:
            sample_corner("START answered QUOTA with every slot live")

    def read_started(self, block):
        self.reads[block] = self.reads.get(block, 0) + 1
        for entry in self.raising:
            d = entry.corner_d
            if block != entry.corner_block and block // d == entry.corner_block // d:
                entry.corner_raise = True

    def read_done(self, bench, block, ok):
        count = self.reads.get(block, 0) - 1
        if count > 0:
            self.reads[block] = count
        else:
            self.reads.pop(block, None)
        if not ok and bench.in_flight() >= LOAD:
            sample_corner("fill error under load")

    def event(self, event):
        if event.status == fmt.EXPIRED and event.handle in self.wrapped:
            self.wrapped.discard(event.handle)
            sample_corner("event of a timer inserted across the tick wrap")


corners = Corners()


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def report(log, path="cover_points.json"):
    """Logs every cover point and writes the hits of its bins, accumulated
    over the tests of this run, for the coverage report."""
    hits = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        log.info("coverage %-28s %4d of %4d (%5.1f%%)", name, item.coverage, item.size,
                 item.cover_percentage)
        if isinstance(item, (CoverPoint, CoverCross)):
            hits[name] = {str(key): int(value) for key, value in item.detailed_coverage.items()}
    if path:
        with open(path, "w") as handle:
            json.dump(hits, handle, indent=1, sort_keys=True)
