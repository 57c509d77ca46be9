# ============================================================================
# model.py
# Transaction-level reference model of the timer manager
# ============================================================================

import bisect
from collections import deque
from dataclasses import dataclass, field

from sortedcontainers import SortedDict

from . import formats as fmt
from .formats import serial_diff, MASK32


BASE_LAG    = 1 << 30
REBASE_LAG  = 3 << 29

# cycles after a fence in which a START may still be handed a slot of the
# block, because it took the slot from the allocator before the fence
FENCE_SLACK = 32

# cycles of quiet after the last response or event before a NOW write must
# be accepted
NOW_QUIET   = 512

# most possible decision sets kept for the STARTs in flight of one owner
JOINT_STATES = 32768

# error log kinds
ERR_LEAF_READ  = 1
ERR_LEAF_WRITE = 2
ERR_EVENT      = 3
ERR_PROD       = 4


class ModelError(AssertionError):
    pass


# ----------------------------------------------------------------------------
# State records
# ----------------------------------------------------------------------------

@dataclass
class Owner:
    enable: bool = False
    port_mask: int = 0xFF
    quota: int = 0
    ring_base: int = 0
    ring_log2: int = 4
    prod_addr: int = 0
    mod_count: int = 0
    mod_ticks: int = 0
    live: int = 0
    issued: int = 0          # events written (absolute)
    completed: list = field(default_factory=list)   # write response cycles
    written_back: int = 0    # absolute index of the last writeback
    wb_acked: int = 0        # absolute index of the last acknowledged writeback
    wb_pending: deque = field(default_factory=deque)
    consumed: int = 0
    irq_base: int = 0        # wb_acked at the last clear's address handshake
    irq_first_cycle: int = None
    irq_base_late: int = 0   # wb_acked at the last clear's write response
    irq_first_late: int = None
    shadow: int = None       # count before a CONS_INDEX write still in flight
    issue_cycles: list = field(default_factory=list)  # event write address cycles
    start_ok: int = 0
    stop_ok: int = 0
    expire_ok: int = 0
    failed_at: int = None    # cycle of the first ring write error
    fail_acked: int = 0      # wb_acked at the failure
    disable_seen: int = None  # a read showed the enable cleared by the failure
    silent: int = 0          # events discarded without a write
    error_base: tuple = (0, 0)   # ERROR_COUNT range carried over a flush
    flushed_fenced: int = None
    fail_disable_pending: bool = False
    wb_answered: int = 0     # index of the last answered writeback, error or not
    irq_hold: bool = False   # a flush may leave the event interrupt raised
    quota_shadow: int = None  # quota before a QUOTA write still in flight
    released: int = 0        # units released by the CONS_INDEX write in flight

    @property
    def delivered(self):
        return self.wb_acked if self.failed_at is not None else self.issued

    @property
    def size(self):
        return 1 << self.ring_log2

    @property
    def modulus(self):
        return 2 << self.ring_log2

    @property
    def unconsumed(self):
        return self.delivered - self.consumed

    @property
    def count(self):
        return self.live + self.unconsumed

    def ring_slot_address(self, position):
        return self.ring_base + (position % self.size) * 16


@dataclass
class Timer:
    handle: int
    owner: int
    tag: int
    dl_lo: int
    dl_hi: int
    set_cycle: int
    state: str = "live"
    set_answer: int = 0       # cycle of the answer of the START or RESTART that set it
    pending: int = 0          # STOP or RESTART accepted and not answered
    must_end: bool = False    # its slot was reused or a STOP found it expired
    created_cycle: int = 0
    end_cycle: int = 0
    key: tuple = None
    frozen: bool = False      # in a fenced block, out of the heap
    lost_ok: bool = False     # a LOST event may come before any fence clear
    lost_due: bool = False    # a LOST event must come
    armed_seen: bool = False  # its leaf entry is known to be ARMED
    group: list = field(default_factory=list)

    @property
    def slot(self):
        return fmt.handle_slot(self.handle)


@dataclass
class Pending:
    cmd: fmt.Command
    port: int
    cycle: int
    now_lo: int
    now_hi: int
    ingress: int = None
    quota_lo: int = 0
    quota_hi: int = 0
    quota: int = 0
    overlap_starts: int = 0
    overlap_stops: int = 0
    live_all: int = 0
    slots_low: int = None     # fewest slots that could be taken at one point
    samples: list = field(default_factory=list)   # live timers and STARTs in flight
    outcome: int = None
    timer: Timer = None
    maybe_bad_owner: bool = False
    serial: int = 0
    quota_min: int = 0        # quotas the START may be decided against
    quota_max: int = 0


@dataclass
class QuotaTrack:
    """Decisions that the STARTs in flight of one owner may have taken.

    A state is a frozenset of (serial, mark) pairs, with mark P for a START
    that passed the QUOTA check and holds its unit, R for one that passed and
    returned its unit (FULL) and Q for one refused. A START missing from a
    state has not been decided yet.
    """

    starts: dict = field(default_factory=dict)
    states: set = field(default_factory=lambda: {frozenset()})
    low: int = 0
    high: int = 0
    suspended: bool = False
    answers: list = field(default_factory=list)


@dataclass
class Fence:
    """One fenced period of a leaf block."""

    start: int                # cycle of the error response
    cause: str                # "fill" or "writeback"
    issued: int = None        # FENCE_CLEAR write issued
    entered: int = None       # FENCE_CLEAR write answered
    end: int = None           # the clear's read returned OKAY
    retries: int = 0
    racing: bool = False      # a clear in flight at the error may act or not


@dataclass
class MemoryError_:
    cycle: int
    kind: int
    address: int
    owner: int = None

    def info(self):
        known = self.owner is not None
        return ((1 << 31) | (int(known) << 16) | ((self.owner or 0) << 8) | self.kind)


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------

class UtmModel:
    """Plain sorted map of live timers, checked against the design's traffic.

    Every method that takes a transaction raises ModelError on a disagreement
    (or records it, with strict=False). Times are testbench cycles; now is
    bracketed by the caller's TimeBase.
    """

    def __init__(self, geometry, timebase, read_latency=200, write_latency=200,
                 strict=True, log=None):
        self.geo = geometry
        self.time = timebase
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.strict = strict
        self.log = log
        self.observed_latency = None
        self.errors = []
        self.reset()

    def reset(self):
        self.owners = [Owner() for _ in range(self.geo.owners)]
        self.timers = {}
        self.slot_handle = {}
        self.slot_gen = {}
        self.live = SortedDict()
        self.base = (-BASE_LAG) & MASK32
        self.pending = [deque() for _ in range(self.geo.ports)]
        self.unclaimed = {}
        self.last_event = None
        self.last_event_cycle = 0
        self.expired_cycles = []
        self.stats = {"responses": 0, "events": 0, "started": 0, "stopped": 0,
                      "restarted": 0, "late_max": 0}
        self.status_seen = {}
        self.lateness = []
        self.frozen = {}
        self.fences = {}
        self.wb_failed = set()
        self.lost_order = {}
        self.racing_clears = {}
        self.mem_errors = []
        self.irq_clears = []
        self.irq_enable = False
        self.enable = False
        self.sweep = None
        self.sweep_idle_seen = True
        self.last_activity = 0
        self.linearize = False
        self.prod_bound = False
        self.tracks = [QuotaTrack() for _ in range(self.geo.owners)]
        self.serial = 0
        self.full_mark = None
        self.full_records = []
        self.late_ties = []

    # ------------------------------------------------------------------------
    # Reporting
    # ------------------------------------------------------------------------

    def fail(self, message):
        self.errors.append(message)
        if self.log:
            self.log.error(message)
        if self.strict:
            raise ModelError(message)

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    # ------------------------------------------------------------------------
    # Sorted map of live timers
    # ------------------------------------------------------------------------

    # Keys are distances past a base tick that trails now, so the map order
    # is the serial order at now for any timer less than BASE_LAG overdue.
    # The base moves up and every key is rebuilt once now runs REBASE_LAG
    # past it, before a deadline near the horizon can pass 2^32 from the base.

    def _distance(self, deadline):
        return (deadline - self.base) & MASK32

    def _follow(self, cycle):
        now_lo, _ = self.time.now_range(cycle)
        if self.live and (now_lo - self.base) & MASK32 <= REBASE_LAG:
            return
        self.base = (now_lo - BASE_LAG) & MASK32
        timers = list(self.live.values())
        self.live.clear()
        for timer in timers:
            self._insert(timer)

    def _insert(self, timer):
        timer.key = (self._distance(timer.dl_lo), timer.slot, timer.handle)
        self.live[timer.key] = timer

    def _remove(self, timer):
        if timer.key is not None:
            self.live.pop(timer.key, None)
            timer.key = None

    def live_count(self):
        return len(self.live)

    def due_timers(self, cycle):
        self._follow(cycle)
        _, now_hi = self.time.now_range(cycle)
        for timer in self.live.values():
            if serial_diff(timer.dl_lo, now_hi) > 0:
                break
            yield timer

    def earliest(self):
        if not self.live:
            return None
        return self.live.peekitem(0)[1]

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    def owner_write(self, owner, offset, value):
        """Apply an accepted owner register write and say whether it is."""
        state = self.owners[owner]
        ring_register = offset in (fmt.OWN_RING_BASE_LO, fmt.OWN_RING_BASE_HI,
                                   fmt.OWN_RING_SIZE, fmt.OWN_PROD_ADDR_LO,
                                   fmt.OWN_PROD_ADDR_HI)
        if ring_register and (state.enable or state.count != 0):
            return False
        if offset == fmt.OWN_CTRL:
            state.enable = bool(value & 1)
            state.fail_disable_pending = False
            state.port_mask = (value >> 8) & 0xFF
        elif offset == fmt.OWN_QUOTA:
            quota = value & 0x1FFFFF
            if quota > state.size:
                return False
            state.quota = quota
            for entry in self.tracks[owner].starts.values():
                entry.quota_min = min(entry.quota_min, quota)
                entry.quota_max = max(entry.quota_max, quota)
        elif offset == fmt.OWN_RING_BASE_LO:
            state.ring_base = (state.ring_base & ~MASK32) | (value & 0xFFFFFFF0)
        elif offset == fmt.OWN_RING_BASE_HI:
            state.ring_base = (state.ring_base & MASK32) | (value & 0xFF) << 32
        elif offset == fmt.OWN_RING_SIZE:
            log2 = value & 0x1F
            if not 4 <= log2 <= 20 or (1 << log2) < state.quota:
                return False
            state.ring_log2 = log2
        elif offset == fmt.OWN_PROD_ADDR_LO:
            state.prod_addr = (state.prod_addr & ~MASK32) | (value & 0xFFFFFFFC)
        elif offset == fmt.OWN_PROD_ADDR_HI:
            state.prod_addr = (state.prod_addr & MASK32) | (value & 0xFF) << 32
        elif offset == fmt.OWN_MODERATION:
            state.mod_count = value & 0xFF
            state.mod_ticks = (value >> 16) & 0xFFFF
        elif offset == fmt.OWN_CONS_INDEX:
            return self._consume(owner, value)
        else:
            return False
        if ring_register:
            self._reset_ring(owner)
        return True

    def _consume(self, owner, value):
        state = self.owners[owner]
        state.released = 0
        modulus = state.modulus
        if value >= modulus:
            return False
        ahead = (value - state.consumed) % modulus
        available = self._consumable(state) - state.consumed
        if ahead > available:
            return False
        state.consumed += ahead
        state.released = ahead
        self._quota_changed(owner)
        return True

    def irq_clear(self, owner, base, late=None):
        """A CONS_INDEX write was answered. base is the acknowledged index at
        its address handshake and late the one at its response (now, unless
        given). A writeback answered between the two may be counted on either
        side of the clear, so irq_allowed counts from base and irq_required
        from late."""
        state = self.owners[owner]
        late = state.wb_acked if late is None else late
        state.irq_hold = False
        state.irq_base = max(state.irq_base, min(base, late))
        state.irq_first_cycle = None if state.wb_acked == state.irq_base else state.irq_first_cycle
        state.irq_base_late = max(state.irq_base_late, late)
        state.irq_first_late = None if state.wb_acked == state.irq_base_late else state.irq_first_late

    def consume_expected(self, owner, value):
        """Whether a CONS_INDEX write of value must be accepted."""
        state = self.owners[owner]
        if value >= state.modulus:
            return False
        ahead = (value - state.consumed) % state.modulus
        return ahead <= self._consumable(state) - state.consumed

    def _consumable(self, state):
        return state.wb_acked if state.failed_at is not None else len(state.completed)

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def accept(self, port, beat, cycle):
        """A command beat was accepted on a port."""
        cmd = fmt.Command.decode(beat)
        now_lo, now_hi = self.time.now_range(cycle)
        self.serial += 1
        entry = Pending(cmd=cmd, port=port, cycle=cycle, now_lo=now_lo, now_hi=now_hi,
                        serial=self.serial)
        entry.ingress = self._ingress(port, cmd)
        if entry.ingress in (None, fmt.BAD_HANDLE, fmt.HORIZON):
            # the enable that a ring failure clears is seen at some cycle
            # after the error response, and only a read of it fixes that
            # cycle; its BAD_OWNER goes ahead of the later ingress checks
            state = self.owners[cmd.owner]
            if state.fail_disable_pending and cycle >= state.failed_at:
                entry.maybe_bad_owner = True
        if entry.ingress is None and cmd.opcode == fmt.START:
            owner = self.owners[cmd.owner]
            entry.quota = owner.quota
            entry.quota_min = entry.quota_max = owner.quota
            if owner.quota_shadow is not None:
                entry.quota_min = min(entry.quota_min, owner.quota_shadow)
                entry.quota_max = max(entry.quota_max, owner.quota_shadow)
            self._joint_close(cmd.owner)
            self.tracks[cmd.owner].starts[entry.serial] = entry
            entry.quota_lo = entry.quota_hi = owner.count
            if owner.shadow is not None:
                entry.quota_hi = max(entry.quota_hi, owner.shadow)
            entry.overlap_starts = self._pending_of(cmd.owner, (fmt.START,))
            entry.overlap_stops = self._pending_of(cmd.owner, (fmt.STOP,))
            entry.live_all = self.live_count()
            entry.slots_low = entry.live_all - self._freeable(cycle)
            for queue in self.pending:
                for item in queue:
                    if item.ingress is None and item.cmd.opcode == fmt.START \
                            and item.cmd.owner == cmd.owner:
                        item.overlap_starts += 1
        if entry.ingress is None and cmd.opcode in (fmt.STOP, fmt.RESTART):
            timer = self.timers.get(cmd.handle)
            if timer is not None:
                timer.pending += 1
                entry.timer = timer
            if cmd.opcode == fmt.STOP:
                for queue in self.pending:
                    for item in queue:
                        if item.ingress is None and item.cmd.opcode == fmt.START \
                                and item.cmd.owner == cmd.owner:
                            item.overlap_stops += 1
        self.pending[port].append(entry)
        if entry.ingress is None and cmd.opcode == fmt.START:
            self._sample_high()
            self._note_full(cycle)
        if entry.ingress is None and cmd.opcode == fmt.STOP:
            self._joint_widen(cmd.owner)
        return entry

    def _ingress(self, port, cmd):
        if cmd.opcode not in (fmt.START, fmt.STOP, fmt.RESTART):
            return fmt.BAD_OPCODE
        if cmd.owner >= self.geo.owners:
            return fmt.BAD_OWNER
        owner = self.owners[cmd.owner]
        if not owner.enable or not (owner.port_mask >> port) & 1:
            return fmt.BAD_OWNER
        if cmd.opcode != fmt.START and fmt.handle_slot(cmd.handle) >> self.geo.slot_bits:
            return fmt.BAD_HANDLE
        if cmd.opcode != fmt.STOP and cmd.duration >= fmt.HORIZON_LIMIT:
            return fmt.HORIZON
        return None

    def _pending_of(self, owner, opcodes):
        return sum(1 for queue in self.pending for item in queue
                   if item.ingress is None and item.cmd.opcode in opcodes
                   and item.cmd.owner == owner)

    def _quota_changed(self, owner):
        count = self.owners[owner].count
        for queue in self.pending:
            for item in queue:
                if item.ingress is None and item.cmd.opcode == fmt.START \
                        and item.cmd.owner == owner:
                    item.quota_lo = min(item.quota_lo, count)
                    item.quota_hi = max(item.quota_hi, count)
        self._joint_close(owner)

    def pending_count(self):
        return sum(len(queue) for queue in self.pending)

    # ------------------------------------------------------------------------
    # Responses
    # ------------------------------------------------------------------------

    def response(self, port, beat, cycle):
        rsp = fmt.Response.decode(beat)
        self.stats["responses"] += 1
        if not self.pending[port]:
            self.fail(f"port {port}: response {rsp} with no command outstanding")
            return None
        entry = self.pending[port].popleft()
        entry.outcome = rsp.status
        cmd = entry.cmd
        self.last_activity = max(self.last_activity, cycle)
        name = fmt.OPCODE_NAMES.get(cmd.opcode, f"opcode {cmd.opcode:#x}")
        where = f"port {port} {name} cookie {cmd.cookie:#06x} (accepted cycle {entry.cycle}, answered {cycle})"
        key = (cmd.opcode if cmd.opcode in fmt.OPCODE_NAMES else 0, rsp.status)
        self.status_seen[key] = self.status_seen.get(key, 0) + 1

        self.check(rsp.cookie == cmd.cookie,
                   f"{where}: cookie {rsp.cookie:#06x}, expected {cmd.cookie:#06x} (port order)")
        self.check(rsp.reserved == 0, f"{where}: reserved response bits {rsp.reserved:#x}")

        if entry.ingress is not None:
            if entry.maybe_bad_owner and rsp.status == fmt.BAD_OWNER:
                entry.ingress = fmt.BAD_OWNER
            self.check(rsp.status == entry.ingress,
                       f"{where}: status {fmt.STATUS_NAMES.get(rsp.status, rsp.status)}, "
                       f"expected {fmt.STATUS_NAMES[entry.ingress]}")
            expected_handle = 0 if cmd.opcode == fmt.START else cmd.handle
            self.check(rsp.handle == expected_handle,
                       f"{where}: handle {rsp.handle:#010x}, expected {expected_handle:#010x}")
            return rsp
        if entry.maybe_bad_owner and rsp.status == fmt.BAD_OWNER:
            if entry.timer is not None:
                entry.timer.pending -= 1
            expected_handle = 0 if cmd.opcode == fmt.START else cmd.handle
            self.check(rsp.handle == expected_handle,
                       f"{where}: handle {rsp.handle:#010x}, expected {expected_handle:#010x}")
            if cmd.opcode == fmt.START:
                self._joint_answer(entry, rsp.status, where)
                self._quota_changed(cmd.owner)
                self._recheck_full(entry)
            return rsp
        # an insert's deadline is fixed from now at some cycle between its
        # acceptance and its response (when it takes its pop-gate entry)
        if cmd.opcode in (fmt.START, fmt.RESTART):
            entry.now_hi = self.time.now_range(cycle)[1]
        if cmd.opcode == fmt.START:
            self._joint_answer(entry, rsp.status, where)
            self._start_response(entry, rsp, cycle, where)
            self._joint_settle(cmd.owner)
            self._recheck_full(entry)
        else:
            self._leaf_response(entry, rsp, cycle, where)
        return rsp

    def _start_response(self, entry, rsp, cycle, where):
        cmd = entry.cmd
        owner = self.owners[cmd.owner]
        lo = entry.quota_lo - entry.overlap_stops
        hi = entry.quota_hi + entry.overlap_starts
        status = rsp.status
        if status == fmt.QUOTA:
            self.check(hi >= entry.quota,
                       f"{where}: QUOTA with count at most {hi} below quota {entry.quota}")
            self.check(rsp.handle == 0, f"{where}: failed START returned handle {rsp.handle:#x}")
            return
        self.check(lo < entry.quota or status not in (fmt.OK, fmt.FULL),
                   f"{where}: {fmt.STATUS_NAMES.get(status, status)} with count at least "
                   f"{lo} at quota {entry.quota}")
        if status == fmt.FULL:
            self.check(rsp.handle == 0, f"{where}: FULL returned handle {rsp.handle:#x}")
            record = {"entry": entry, "where": where,
                      "samples": [(self.live_count(), tuple(self._starts_in_flight()))] + entry.samples,
                      "fenced": self.geo.d * self.fenced_blocks(entry.cycle, cycle, surely=False)}
            possible = self._full_possible(record)
            self.check(possible >= self.geo.slots,
                       f"{where}: FULL with at most {possible} of {self.geo.slots} slots used")
            if possible >= self.geo.slots and any(other.outcome is None
                                                  for _, starts in record["samples"]
                                                  for other in starts):
                self.full_records.append(record)
            self._quota_changed(cmd.owner)
            return
        if status != fmt.OK:
            self.fail(f"{where}: START answered {fmt.STATUS_NAMES.get(status, status)}")
            return

        # the other STARTs in flight may take their slots after this one
        lowest = self._sample_low(cycle, entry)
        fenced = self.geo.d * self.fenced_blocks(entry.cycle, cycle, surely=True)
        must_full = lowest + fenced >= self.geo.slots
        self.check(not must_full, f"{where}: OK while at least {lowest} slots outside "
                                  f"{fenced // self.geo.d} fenced blocks hold a live timer "
                                  f"throughout")
        handle = rsp.handle
        slot = fmt.handle_slot(handle)
        gen = fmt.handle_gen(handle)
        if slot >= self.geo.slots:
            self.fail(f"{where}: slot {slot:#x} beyond {self.geo.slots} slots")
            return
        expected_gen = (self.slot_gen.get(slot, 0) + 1) % fmt.GEN_MOD
        self.check(gen == expected_gen,
                   f"{where}: slot {slot:#x} generation {gen}, expected {expected_gen}")
        previous = self.timers.get(self.slot_handle.get(slot))
        if previous is not None and previous.state == "live":
            _, now_hi = self.time.now_range(cycle)
            due = serial_diff(previous.dl_lo, now_hi) <= 0
            ending = any(item.timer is previous and item.ingress is None
                         and self._command_may_end(item, now_hi)
                         for queue in self.pending for item in queue)
            if due or ending or previous.group or previous.lost_due or self._flush_walking(previous.owner):
                previous.must_end = True
            else:
                self.fail(f"{where}: slot {slot:#x} handed out while it holds live timer "
                          f"{previous.handle:#010x} (deadline {previous.dl_lo})")
        dl_lo = (entry.now_lo + cmd.duration) & MASK32
        dl_hi = (entry.now_hi + cmd.duration) & MASK32
        timer = Timer(handle=handle, owner=cmd.owner, tag=cmd.tag, dl_lo=dl_lo, dl_hi=dl_hi,
                      set_cycle=entry.cycle, created_cycle=cycle, set_answer=cycle)
        self.timers[handle] = timer
        self.slot_handle[slot] = handle
        self.slot_gen[slot] = gen
        owner.live += 1
        owner.start_ok += 1
        self.stats["started"] += 1
        block = slot // self.geo.d
        fence = self.fence(block)
        if fence is not None and fence.start <= cycle:
            self.check(entry.cycle <= fence.start + FENCE_SLACK,
                       f"{where}: slot {slot:#x} of block {block} handed out {entry.cycle - fence.start} "
                       f"cycles after the block was fenced")
            self._freeze(timer, fence)
        else:
            # A START that took its slot just before a fence that has since
            # been cleared may have been delivered LOST, or armed and lost
            # at the clear. One that took it after the clear is a timer.
            timer.lost_ok = any(episode.start <= cycle and entry.cycle <= episode.start + FENCE_SLACK
                                for episode in self.fences.get(block, [])
                                if episode.end is not None and episode.end >= entry.cycle)
            self._follow(cycle)
            self._insert(timer)
        self._claim(timer)

    def pending_starts(self):
        return sum(1 for queue in self.pending for item in queue
                   if item.ingress is None and item.cmd.opcode == fmt.START)

    # ------------------------------------------------------------------------
    # Joint QUOTA decisions of one owner
    # ------------------------------------------------------------------------

    # Every START of an owner is decided at one point of its interval against
    # the owner's count, and a START that passes adds one unit to the count
    # that every later decision sees, until it answers, or until it returns
    # the unit when it answers FULL. The other changes of the count (STOPs in
    # flight, consumption, events) are folded into the range [low, high] that
    # the count outside the STARTs in flight took since the last step. The
    # track keeps every set of decisions that some order allows, and each
    # answer keeps only the sets in which that START decided as answered.

    def _joint_base(self, owner_index):
        owner = self.owners[owner_index]
        count = owner.count
        stops = self._pending_of(owner_index, (fmt.STOP,))
        # the release of a CONS_INDEX write in flight may not have taken effect
        high = count if owner.shadow is None else count + owner.released
        return count - stops, high

    def _joint_widen(self, owner_index):
        track = self.tracks[owner_index]
        low, high = self._joint_base(owner_index)
        track.low = min(track.low, low)
        track.high = max(track.high, high)

    def _joint_settle(self, owner_index):
        track = self.tracks[owner_index]
        track.low, track.high = self._joint_base(owner_index)

    def _joint_suspend(self, owner_index):
        track = self.tracks[owner_index]
        if not track.suspended:
            self.stats["joint_suspended"] = self.stats.get("joint_suspended", 0) + 1
        track.suspended = True
        track.states = None

    def _joint_close(self, owner_index):
        """Let the STARTs in flight decide in any order since the last step."""
        track = self.tracks[owner_index]
        self._joint_widen(owner_index)
        # a failed ring returns its units at no point that the bench sees
        if self.owners[owner_index].failed_at is not None:
            self._joint_suspend(owner_index)
        if track.starts and not track.suspended:
            returnable = {serial for serial, entry in track.starts.items()
                          if self.full_mark is not None and self.full_mark >= entry.cycle}
            seen = set(track.states)
            frontier = list(seen)
            while frontier and len(seen) <= JOINT_STATES:
                state = frontier.pop()
                marks = dict(state)
                held = sum(1 for mark in marks.values() if mark == "P")
                for serial, entry in track.starts.items():
                    mark = marks.get(serial)
                    options = []
                    if mark is None:
                        if track.low + held < entry.quota_max:
                            options.append(state | {(serial, "P")})
                        if track.high + held >= entry.quota_min:
                            options.append(state | {(serial, "Q")})
                    elif mark == "P" and serial in returnable:
                        options.append((state - {(serial, "P")}) | {(serial, "R")})
                    for option in options:
                        if option not in seen:
                            seen.add(option)
                            frontier.append(option)
            if len(seen) > JOINT_STATES:
                self._joint_suspend(owner_index)
            else:
                track.states = seen
        self._joint_settle(owner_index)

    def _joint_answer(self, entry, status, where):
        owner_index = entry.cmd.owner
        track = self.tracks[owner_index]
        if entry.serial not in track.starts:
            return
        self._joint_close(owner_index)
        name = fmt.STATUS_NAMES.get(status, str(status))
        track.answers.append(f"{where} {name}")
        if len(track.starts) > 1:
            self.stats["joint_answers"] = self.stats.get("joint_answers", 0) + 1
        if not track.suspended:
            wanted = {fmt.OK: ("P",), fmt.FULL: ("P", "R"), fmt.QUOTA: ("Q",)}.get(status, (None,))
            kept = set()
            for state in track.states:
                if dict(state).get(entry.serial) in wanted:
                    kept.add(frozenset(item for item in state if item[0] != entry.serial))
            if kept:
                track.states = kept
            else:
                self.fail(f"{where}: {name} cannot follow the other answers to STARTs of owner "
                          f"{owner_index} in flight with it (count {track.low}..{track.high} "
                          f"outside them, quota {entry.quota_min}..{entry.quota_max}): "
                          + "; ".join(track.answers[-8:]))
                self._joint_suspend(owner_index)
        del track.starts[entry.serial]
        if not track.starts:
            track.states = {frozenset()}
            track.suspended = False
            track.answers = []

    # ------------------------------------------------------------------------
    # FULL answers against the STARTs they counted on
    # ------------------------------------------------------------------------

    def _note_full(self, cycle):
        """Mark the cycle if every slot may be taken at it."""
        taken = self.live_count() + self.pending_starts()
        fenced = self.geo.d * self.fenced_blocks(cycle, cycle, surely=False)
        if taken + fenced >= self.geo.slots:
            self.full_mark = cycle

    def _full_possible(self, record):
        entry = record["entry"]
        taken = max(live + sum(1 for other in starts if other is not entry
                               and other.outcome in (None, fmt.OK))
                    for live, starts in record["samples"])
        return taken + record["fenced"]

    def _recheck_full(self, answered):
        """A FULL that counted on a START now answered otherwise than OK may
        have had a slot free at every point."""
        for record in list(self.full_records):
            samples = record["samples"]
            if not any(other is answered for _, starts in samples for other in starts):
                continue
            possible = self._full_possible(record)
            if possible < self.geo.slots:
                self.fail(f"{record['where']}: FULL with at most {possible} of {self.geo.slots} "
                          f"slots used, once the STARTs it overlapped answered")
                self.full_records.remove(record)
            elif all(other.outcome is not None for _, starts in samples for other in starts):
                self.full_records.remove(record)

    # ------------------------------------------------------------------------
    # Slot bounds of STARTs in flight
    # ------------------------------------------------------------------------

    # A START may take effect at any point of its interval, and so may every
    # command, expiry and START that overlaps it. It may answer OK when some
    # point leaves a slot free and FULL when some point leaves none, so each
    # START in flight keeps the fewest slots that could be taken at one point,
    # and samples of the live timers and STARTs in flight for the most. A
    # START in flight counts toward the most only if it is answered OK or not
    # yet answered. The fewest is sampled just before every OK of a START and
    # the most just after every accepted START, since only those raise them.

    def _starts_in_flight(self):
        for queue in self.pending:
            for item in queue:
                if item.ingress is None and item.cmd.opcode == fmt.START:
                    yield item

    def _freeable(self, cycle):
        """Live timers that could have ended by this cycle."""
        handles = {timer.handle for timer in self.due_timers(cycle)}
        _, now_hi = self.time.now_range(cycle)
        for queue in self.pending:
            for item in queue:
                timer = item.timer
                if item.ingress is not None or timer is None or timer.key is None:
                    continue
                if self._command_may_end(item, now_hi):
                    handles.add(timer.handle)
        flushed = {index for index in range(self.geo.owners) if self._flush_walking(index)}
        if flushed:
            handles.update(timer.handle for timer in self.live.values() if timer.owner in flushed)
        return len(handles)

    def _command_may_end(self, item, now_hi):
        """A STOP or RESTART in flight may have ended its timer by now."""
        timer = item.timer
        if timer.group:
            return True
        if timer.owner != item.cmd.owner:
            return False
        if item.cmd.opcode == fmt.STOP:
            return True
        # a RESTART ends its timer only by expiry at its new deadline
        return serial_diff((item.now_lo + item.cmd.duration) & MASK32, now_hi) <= 0

    def _sample_low(self, cycle, answered):
        """Fold the present fewest taken slots into the STARTs in flight and
        the one being answered, and return that one's bound."""
        lowest = self.live_count() - self._freeable(cycle)
        for item in list(self._starts_in_flight()) + [answered]:
            item.slots_low = min(item.slots_low, lowest)
        return answered.slots_low

    def _sample_high(self):
        live = self.live_count()
        starts = tuple(self._starts_in_flight())
        for item in starts:
            item.samples.append((live, starts))

    def _leaf_response(self, entry, rsp, cycle, where):
        cmd = entry.cmd
        status = rsp.status
        self.check(rsp.handle == cmd.handle,
                   f"{where}: handle {rsp.handle:#010x}, expected {cmd.handle:#010x}")
        if entry.timer is not None:
            entry.timer.pending -= 1
        name = fmt.STATUS_NAMES.get(status, str(status))
        block = fmt.handle_slot(cmd.handle) // self.geo.d
        may_fenced, may_open = self.fence_window(block, entry.cycle, cycle)
        timer = self.timers.get(cmd.handle)
        if status == fmt.FENCED:
            self.check(may_fenced, f"{where}: FENCED, but block {block} was not fenced while "
                                   f"the command was in flight")
            self._group_ready(timer, cycle)
            return
        if not may_open:
            self.fail(f"{where}: {name} for block {block}, fenced from before the command "
                      f"was accepted until its response")
            self._group_ready(timer, cycle)
            return
        if (self.linearize and timer is not None and timer is entry.timer
                and timer.state == "live" and not timer.frozen):
            timer.group.append((entry, rsp, cycle, where))
            self._group_ready(timer, cycle)
            return
        self._leaf_apply(entry, rsp, cycle, where, timer)

    def _leaf_apply(self, entry, rsp, cycle, where, timer):
        cmd = entry.cmd
        status = rsp.status
        _, now_hi = self.time.now_range(cycle)
        name = fmt.STATUS_NAMES.get(status, str(status))

        if timer is not None and timer.state != "live" and timer.end_cycle > entry.cycle \
                and timer.owner != cmd.owner and status == fmt.NOT_OWNER:
            # ran before the timer ended while the command was in flight
            return
        if timer is None or timer.state != "live":
            history = "never started" if timer is None else f"{timer.state}, owner {timer.owner}"
            self.check(status == fmt.STALE,
                       f"{where}: {name} for handle {cmd.handle:#010x} of owner {cmd.owner} "
                       f"with no live timer ({history})")
            return

        # a timer answered after this command was accepted may be created after it ran
        due = serial_diff(timer.dl_lo, now_hi) <= 0
        if timer.frozen:
            fence = self._last_fence(timer.slot // self.geo.d)
            if fence is not None:
                _, fence_hi = self.time.now_range(fence.start)
                due = serial_diff(timer.dl_lo, fence_hi) <= 0
        if status == fmt.STALE:
            cleared = timer.frozen and self._cleared(timer.slot // self.geo.d, cycle)
            cleared = cleared or (self._flush_walking(timer.owner, entry) and not timer.frozen)
            self.check(due or cleared or timer.created_cycle > entry.cycle,
                       f"{where}: STALE for live timer {timer.handle:#010x} due at "
                       f"{timer.dl_lo}, now at most {now_hi}")
            if due or cleared:
                timer.must_end = True
            return
        if timer.owner != cmd.owner:
            self.check(status == fmt.NOT_OWNER,
                       f"{where}: {name} from owner {cmd.owner} for a timer of owner {timer.owner}")
            return
        if status != fmt.OK:
            self.fail(f"{where}: {name} for a live timer of the same owner")
            return
        if cmd.opcode == fmt.STOP:
            self._end(timer, "stopped", cycle)
            self.owners[timer.owner].stop_ok += 1
            self.stats["stopped"] += 1
            return
        timer.armed_seen = True
        if not timer.frozen:
            timer.lost_ok = False
        self._remove(timer)
        timer.dl_lo = (entry.now_lo + cmd.duration) & MASK32
        timer.dl_hi = (entry.now_hi + cmd.duration) & MASK32
        timer.set_cycle = entry.cycle
        timer.set_answer = cycle
        if not timer.frozen:
            self._follow(cycle)
            self._insert(timer)
        self.stats["restarted"] += 1
        self._claim(timer)

    # ------------------------------------------------------------------------
    # Commands on one handle from several ports
    # ------------------------------------------------------------------------

    # The commands of one handle that overlap in time are judged together
    # once none is left in flight. Each takes effect at one point between
    # its acceptance and its response, and commands of one port keep port
    # order, so any serial order that respects both is allowed. The group
    # passes when one such order gives every status that was seen.

    def _group_ready(self, timer, cycle):
        if timer is None or timer.pending or not timer.group:
            return
        group, timer.group = timer.group, []
        if len(group) == 1 or timer.state != "live" or timer.frozen:
            for entry, rsp, at, where in group:
                self._leaf_apply(entry, rsp, at, where, self.timers.get(entry.cmd.handle))
            return
        self._resolve_group(timer, group, cycle)

    def _resolve_group(self, timer, group, cycle):
        count = len(group)
        before = [set() for _ in range(count)]
        for i, (first, _, answered, _) in enumerate(group):
            for j, (second, _, _, _) in enumerate(group):
                if i == j:
                    continue
                if answered < second.cycle or (first.port == second.port and first.cycle < second.cycle):
                    before[j].add(i)
        finals = set()
        problems = []

        def apply(index, alive, deadline):
            entry, rsp, answered, _ = group[index]
            cmd = entry.cmd
            if alive:
                _, now_hi = self.time.now_range(answered)
                if serial_diff(deadline[1], now_hi) <= 0:
                    problems.append(f"handle {timer.handle:#010x} may be due while its "
                                    f"commands from several ports are in flight")
                    return None
            if not alive:
                expected = fmt.STALE
            elif cmd.owner != timer.owner:
                expected = fmt.NOT_OWNER
            else:
                expected = fmt.OK
            if rsp.status != expected:
                return None
            if expected == fmt.OK and cmd.opcode == fmt.STOP:
                return False, deadline
            if expected == fmt.OK:
                return True, ((entry.now_lo + cmd.duration) & MASK32,
                              (entry.now_hi + cmd.duration) & MASK32, entry.cycle)
            return alive, deadline

        def search(done, alive, deadline):
            if len(done) == count:
                finals.add((alive, deadline))
                return
            for index in range(count):
                if index in done or not before[index] <= done:
                    continue
                result = apply(index, alive, deadline)
                if result is not None:
                    search(done | {index}, *result)

        search(frozenset(), True, (timer.dl_lo, timer.dl_hi, timer.set_cycle))
        self.stats["groups"] = self.stats.get("groups", 0) + 1
        by_response = sorted(range(count), key=lambda index: group[index][2])
        state = (True, (timer.dl_lo, timer.dl_hi, timer.set_cycle))
        for index in by_response:
            state = apply(index, *state) if state is not None else None
        if state is None:
            self.stats["reordered"] = self.stats.get("reordered", 0) + 1
        where = "; ".join(f"{item[3]} {fmt.STATUS_NAMES.get(item[1].status, item[1].status)}"
                          for item in group)
        if problems:
            self.fail(problems[0])
            return
        if not finals:
            self.fail(f"no serial order of the commands on handle {timer.handle:#010x} gives "
                      f"their statuses: {where}")
            return
        stops = sum(1 for entry, rsp, _, _ in group
                    if entry.cmd.opcode == fmt.STOP and rsp.status == fmt.OK)
        restarts = sum(1 for entry, rsp, _, _ in group
                       if entry.cmd.opcode == fmt.RESTART and rsp.status == fmt.OK)
        self.stats["restarted"] += restarts
        alive = {item[0] for item in finals}
        if alive != {True}:
            self._end(timer, "stopped", cycle)
            self.owners[timer.owner].stop_ok += stops
            self.stats["stopped"] += stops
            return
        if restarts:
            timer.armed_seen = True
        self._remove(timer)
        deadlines = [item[1] for item in finals]
        timer.dl_lo = min(deadlines, key=lambda item: self._distance(item[0]))[0]
        timer.dl_hi = max(deadlines, key=lambda item: self._distance(item[1]))[1]
        timer.set_cycle = max(item[2] for item in deadlines)
        self._follow(cycle)
        self._insert(timer)
        self._claim(timer)

    def _end(self, timer, how, cycle, deadline=None):
        timer.state = how
        timer.end_cycle = cycle
        self._remove(timer)
        if self.late_ties:
            self._settle_ties(timer, deadline)
        self.frozen.pop(timer.handle, None)
        self.owners[timer.owner].live -= 1
        self._joint_widen(timer.owner)
        if how == "stopped":
            self._quota_changed(timer.owner)

    # ------------------------------------------------------------------------
    # Events
    # ------------------------------------------------------------------------

    def event_write(self, owner_index, address, data, cycle):
        """An event write to a ring; cycle is that of its address handshake."""
        event = fmt.Event.decode(data)
        owner = self.owners[owner_index]
        where = f"event {event.handle:#010x} of owner {owner_index} at cycle {cycle}"
        self.stats["events"] += 1
        self.last_activity = max(self.last_activity, cycle)
        failed = owner.failed_at is not None and cycle >= owner.failed_at
        if not failed:
            self.check(address == owner.ring_slot_address(owner.issued),
                       f"{where}: written at {address:#x}, expected ring position "
                       f"{owner.issued % owner.modulus} at {owner.ring_slot_address(owner.issued):#x}")
            self.check(owner.issued - owner.consumed < owner.size,
                       f"{where}: ring overflow, {owner.issued - owner.consumed} unconsumed of {owner.size}")
        owner.issued += 1
        owner.issue_cycles.append(cycle)
        self._quota_changed(owner_index)
        self.check(event.status in (fmt.EXPIRED, fmt.LOST),
                   f"{where}: status {event.status:#x}, neither EXPIRED nor LOST")
        self.check(event.reserved == 0, f"{where}: reserved bits {event.reserved:#x}")
        self.check(event.owner == owner_index, f"{where}: owner field {event.owner}")
        if event.status == fmt.LOST:
            self.stats["lost"] = self.stats.get("lost", 0) + 1
            self._lost_event(event, cycle, where)
            return event

        now_lo, now_hi = self.time.now_range(cycle)
        self.check(serial_diff(now_hi, event.deadline) >= 0,
                   f"{where}: written before its deadline {event.deadline} (now at most {now_hi})")
        self.check(serial_diff(event.fire_tick, event.deadline) >= 0,
                   f"{where}: fire tick {event.fire_tick} before deadline {event.deadline}")
        self.check(serial_diff(now_hi, event.fire_tick) >= 0,
                   f"{where}: fire tick {event.fire_tick} ahead of now (at most {now_hi})")
        if self.last_event is not None:
            last = self.last_event
            order = serial_diff(event.deadline, last.deadline)
            self.check(order >= 0,
                       f"{where}: deadline {event.deadline} after deadline {last.deadline} "
                       f"of event {last.handle:#010x}")
            same_block = (fmt.handle_slot(event.handle) // self.geo.d
                          == fmt.handle_slot(last.handle) // self.geo.d)
            # A timer set after the last event was written, or one in the
            # slot that event freed, was written after that EXPIRE ran and is
            # expired again later.
            timer = self.timers.get(event.handle)
            # A timer already due when its insert was answered can be written
            # after the EXPIRE of its deadline ran, as above.
            set_later = (timer is not None and timer.set_cycle > self.last_event_cycle) \
                or fmt.handle_slot(event.handle) == fmt.handle_slot(last.handle) \
                or (timer is not None and serial_diff(
                    event.deadline, self.time.now_range(timer.set_answer)[1]) <= 0)
            if order == 0 and same_block and not set_later:
                self.check(fmt.handle_slot(event.handle) > fmt.handle_slot(last.handle),
                           f"{where}: ties of one block out of slot order")
        self.last_event = event
        self.last_event_cycle = cycle
        self.expired_cycles.append(cycle)

        timer = self.timers.get(event.handle)
        if timer is not None and timer.state != "live":
            self.fail(f"{where}: timer already ended ({timer.state})")
            return event
        if timer is not None and timer.frozen and not self._due_at_fence(timer):
            self.fail(f"{where}: EXPIRED event of a timer in fenced block "
                      f"{timer.slot // self.geo.d}, not due when the block was fenced")
            return event
        if timer is not None and self._matches(timer, event):
            self._fire(timer, event, cycle)
            return event
        self.unclaimed.setdefault(event.handle, []).append((event, cycle))
        return event

    def _lost_event(self, event, cycle, where):
        """A LOST event: outside the deadline order, for a timer of a fenced block."""
        slot = fmt.handle_slot(event.handle)
        block = slot // self.geo.d
        fence = self._last_fence(block)
        _, now_hi = self.time.now_range(cycle)
        self.check(serial_diff(now_hi, event.fire_tick) >= 0,
                   f"{where}: LOST fire tick {event.fire_tick} ahead of now (at most {now_hi})")
        if fence is None:
            self.fail(f"{where}: LOST event for block {block}, which was never fenced")
            return
        fence_lo, _ = self.time.now_range(fence.start)
        self.check(serial_diff(event.fire_tick, fence_lo) >= 0,
                   f"{where}: LOST fire tick {event.fire_tick} before the fence at now {fence_lo}")
        timer = self.timers.get(event.handle)
        # A START whose entry never reached memory as ARMED is lost by its
        # own leaf write, not by the clear, so it is outside the clear's order.
        by_clear = timer is None or timer.armed_seen
        if fence.end is not None and fence.end <= cycle and by_clear:
            last = self.lost_order.get(block, -1)
            if fence.cause == "fill":
                self.check(slot > last, f"{where}: LOST events of fence clear of block {block} "
                                        f"out of slot order (slot {slot:#x} after {last:#x})")
            self.lost_order[block] = slot
        if timer is not None and timer.state != "live":
            self.fail(f"{where}: LOST event for a timer that already ended ({timer.state})")
            return
        if timer is None:
            self.unclaimed.setdefault(event.handle, []).append((event, cycle))
            return
        self._lose(timer, event, cycle, where)

    def _lose(self, timer, event, cycle, where):
        self.check(timer.lost_ok or (timer.frozen and timer.lost_due),
                   f"{where}: LOST event for a timer that is "
                   f"{'not in a fenced block' if not timer.frozen else 'fenced and not cleared'}")
        self.check(self._matches(timer, event),
                   f"{where}: LOST deadline {event.deadline}, timer's {timer.dl_lo}..{timer.dl_hi}")
        self.check(event.owner == timer.owner, f"{where}: owner {event.owner}, timer's {timer.owner}")
        self.check(event.tag == timer.tag, f"{where}: tag {event.tag:#x}, timer's {timer.tag:#x}")
        self._end(timer, "lost", cycle)

    def _matches(self, timer, event):
        return (serial_diff(event.deadline, timer.dl_lo) >= 0
                and serial_diff(timer.dl_hi, event.deadline) >= 0)

    def _claim(self, timer):
        waiting = self.unclaimed.get(timer.handle)
        if not waiting:
            return
        for index, (event, cycle) in enumerate(waiting):
            if self._matches(timer, event):
                del waiting[index]
                if not waiting:
                    del self.unclaimed[timer.handle]
                if event.status == fmt.LOST:
                    self._lose(timer, event, cycle, f"LOST event {event.handle:#010x} at cycle {cycle}")
                else:
                    self._fire(timer, event, cycle)
                return

    def _late_event(self, timer, event, where, late, backlog, due_cycle):
        """An event later than the bound from the events written since its
        deadline. Events of the same deadline written after it were due and
        unwritten at that moment too, and each widens its bound. A live timer
        set by then whose deadline may still be this one is such a tie if it
        fires with this deadline, so the judgement waits for enough of them."""
        needed = 0
        while late > self.late_bound(backlog + needed):
            needed += 1
        candidates = {other.handle for other in self.live.values()
                      if other is not timer and other.set_cycle <= due_cycle
                      and serial_diff(other.dl_lo, event.deadline) <= 0
                      and serial_diff(other.dl_hi, event.deadline) >= 0}
        message = (f"{where}: written {late} cycles after its deadline, bound "
                   f"{self.late_bound(backlog)} with {backlog} events ahead")
        if len(candidates) < needed:
            self.fail(f"{message}, and {len(candidates)} live timers may still fire with "
                      f"deadline {event.deadline}, {needed} needed")
            return
        self.late_ties.append({"message": message, "deadline": event.deadline,
                               "needed": needed, "ties": 0, "candidates": candidates})

    def _settle_ties(self, timer, deadline=None):
        """A timer ended, with an EXPIRED event of deadline, or otherwise."""
        for record in list(self.late_ties):
            if timer.handle not in record["candidates"]:
                continue
            record["candidates"].discard(timer.handle)
            if deadline == record["deadline"]:
                record["ties"] += 1
            if record["ties"] >= record["needed"]:
                self.late_ties.remove(record)
            elif record["ties"] + len(record["candidates"]) < record["needed"]:
                self.late_ties.remove(record)
                self.fail(f"{record['message']}, and only {record['ties']} events of deadline "
                          f"{record['deadline']} followed it, {record['needed']} needed")

    def _fire(self, timer, event, cycle):
        where = f"event {event.handle:#010x} at cycle {cycle}"
        self.check(event.owner == timer.owner, f"{where}: owner {event.owner}, timer's {timer.owner}")
        self.check(event.tag == timer.tag, f"{where}: tag {event.tag:#x}, timer's {timer.tag:#x}")
        timer.dl_lo = timer.dl_hi = event.deadline
        due_cycle = self._due_cycle(timer)
        if due_cycle is not None:
            late = cycle - due_cycle
            backlog = (bisect.bisect_left(self.expired_cycles, cycle)
                       - bisect.bisect_right(self.expired_cycles, due_cycle))
            bound = self.late_bound(max(backlog, 0))
            self.lateness.append(late)
            self.stats["late_max"] = max(self.stats["late_max"], late)
            if late > bound:
                self._late_event(timer, event, where, late, backlog, due_cycle)
        self._end(timer, "fired", cycle, event.deadline)

    def late_bound(self, backlog):
        latency = max(self.read_latency, self.write_latency, self.latency_seen())
        return 1024 + 4 * latency + (latency + 64) * backlog

    def latency_seen(self):
        """Longest memory answer so far, which the caller may supply."""
        return self.observed_latency() if self.observed_latency else 0

    def _due_cycle(self, timer):
        reach = self.time.cycle_reaching(timer.dl_hi)
        if reach is None:
            return None
        return max(reach, timer.set_cycle)

    # ------------------------------------------------------------------------
    # Ring write responses and producer index
    # ------------------------------------------------------------------------

    def event_done(self, owner_index, cycle, ok=True, expired=True):
        owner = self.owners[owner_index]
        self.check(len(owner.completed) < owner.issued,
                   f"owner {owner_index}: event write response with no event write")
        owner.completed.append(cycle)
        if ok and expired:
            owner.expire_ok += 1

    def prod_bound_cycles(self):
        latency = max(self.read_latency, self.write_latency, self.latency_seen())
        return 1024 + 2 * latency

    def prod_write(self, owner_index, value, strobe_ok, cycle):
        owner = self.owners[owner_index]
        where = f"producer index {value} of owner {owner_index} at cycle {cycle}"
        self.check(strobe_ok, f"{where}: shape or strobes wrong")
        done = bisect.bisect_left(owner.completed, cycle)
        modulus = owner.modulus
        self.check(value < modulus, f"{where}: beyond twice the ring size")
        ahead = (value - owner.written_back) % modulus
        absolute = owner.written_back + ahead
        self.check(absolute <= done,
                   f"{where}: covers {absolute} events, only {done} write responses had returned")
        if owner.failed_at is not None:
            later = [index for index in range(owner.written_back, absolute)
                     if owner.issue_cycles[index] > owner.failed_at]
            self.check(not later, f"{where}: covers events written after the ring failed at "
                                  f"cycle {owner.failed_at}")
        elif self.prod_bound:
            bound = self.prod_bound_cycles()
            for index in range(owner.written_back, absolute):
                waited = cycle - owner.completed[index]
                self.check(waited <= bound,
                           f"{where}: event {index} covered {waited} cycles after its write "
                           f"response, bound {bound}")
        owner.written_back = absolute
        owner.wb_pending.append(absolute)

    def prod_done(self, owner_index, cycle, ok=True):
        owner = self.owners[owner_index]
        if not owner.wb_pending:
            self.fail(f"owner {owner_index}: producer write response with no write")
            return
        covered = owner.wb_pending.popleft()
        owner.wb_answered = max(owner.wb_answered, covered)
        if not ok:
            return
        owner.wb_acked = max(owner.wb_acked, covered)
        if owner.wb_acked > owner.irq_base and owner.irq_first_cycle is None:
            owner.irq_first_cycle = cycle
        if owner.wb_acked > owner.irq_base_late and owner.irq_first_late is None:
            owner.irq_first_late = cycle

    # ------------------------------------------------------------------------
    # Fences
    # ------------------------------------------------------------------------

    def fence(self, block):
        """The open fence of a block, or None."""
        episodes = self.fences.get(block)
        if episodes and episodes[-1].end is None:
            return episodes[-1]
        return None

    def _last_fence(self, block):
        episodes = self.fences.get(block)
        return episodes[-1] if episodes else None

    def _cleared(self, block, cycle):
        fence = self._last_fence(block)
        return fence is not None and fence.end is not None and fence.end <= cycle

    def _due_at_fence(self, timer):
        fence = self._last_fence(timer.slot // self.geo.d)
        if fence is None:
            return False
        _, now_hi = self.time.now_range(fence.start)
        return serial_diff(timer.dl_lo, now_hi) <= 0

    def fenced_blocks(self, first, last, surely):
        """Blocks fenced at some point of [first, last], or throughout it."""
        count = 0
        for episodes in self.fences.values():
            for fence in episodes:
                if surely:
                    hit = fence.start <= first and fence.end is None and fence.issued is None
                else:
                    hit = fence.start <= last and (fence.end is None or fence.end >= first)
                if hit:
                    count += 1
                    break
        return count

    def fence_window(self, block, first, last):
        """Whether an operation in flight from first to last may find its
        block fenced, and whether it may find it open.

        A fence holds from its error response. An operation accepted after
        the write response of a successful FENCE_CLEAR is ordered after the
        clear, and one ordered after it completes after the clear's read.
        """
        episodes = self.fences.get(block)
        if not episodes:
            return False, True
        may_fenced = False
        may_open = first < episodes[0].start
        for index, fence in enumerate(episodes):
            until = fence.entered if fence.end is not None else None
            if fence.start <= last and (until is None or first < until):
                may_fenced = True
            if fence.end is not None:
                following = episodes[index + 1].start if index + 1 < len(episodes) else None
                if fence.end <= last and (following is None or first < following):
                    may_open = True
        return may_fenced, may_open

    def _block_timers(self, block):
        d = self.geo.d
        for slot in range(block * d, block * d + d):
            timer = self.timers.get(self.slot_handle.get(slot))
            if timer is not None and timer.state == "live":
                yield timer

    def _freeze(self, timer, fence):
        self._remove(timer)
        timer.frozen = True
        self.frozen[timer.handle] = timer
        if fence is not None:
            if fence.cause == "writeback":
                timer.lost_due = True
            else:
                timer.lost_ok = not timer.armed_seen

    def _fence(self, block, cycle, cause):
        fence = Fence(start=cycle, cause=cause)
        issued = self.racing_clears.get(block)
        if issued is not None:
            # judged when it enters the window, which may follow this error
            fence.issued = issued
            fence.racing = True
        self.fences.setdefault(block, []).append(fence)
        for timer in list(self._block_timers(block)):
            if not timer.frozen:
                self._freeze(timer, fence)
            elif cause == "writeback":
                timer.lost_due = True
        self._note_full(cycle)
        return fence

    def block_read(self, block, cycle):
        """A read of a leaf block was issued."""
        fence = self.fence(block)
        self.check(fence is None or fence.issued is not None,
                   f"cycle {cycle}: read of leaf block {block}, fenced since cycle "
                   f"{fence and fence.start}, with no fence clear")

    def block_read_done(self, block, address, ok, cycle):
        """The last beat of a leaf block read, with its response."""
        fence = self.fence(block)
        if not ok:
            self._memory_error(cycle, ERR_LEAF_READ, address)
            if fence is None:
                self._fence(block, cycle, "fill")
            elif fence.issued is not None:
                fence.issued = fence.entered = None
                fence.retries += 1
            return
        if fence is not None and fence.issued is not None:
            fence.end = cycle
            self.lost_order[block] = -1
            for timer in self._block_timers(block):
                if timer.frozen:
                    timer.lost_due = True

    def leaf_entry_written(self, slot, data):
        """An entry of a leaf block write with its strobes set."""
        entry = fmt.LeafEntry.decode(data)
        if entry.armed:
            timer = self.timers.get(fmt.handle_of(slot, entry.gen))
            if timer is not None and timer.state == "live":
                timer.armed_seen = True

    def writeback_error(self, block, address, cycle):
        self._memory_error(cycle, ERR_LEAF_WRITE, address)
        self.wb_failed.add(block)
        if self.fence(block) is None:
            self._fence(block, cycle, "writeback")

    def block_zeroed(self, block):
        """Software zeroed a leaf block in memory, which sets every generation to 0."""
        d = self.geo.d
        for slot in range(block * d, block * d + d):
            self.slot_gen.pop(slot, None)
        self.wb_failed.discard(block)

    def fence_clear_issued(self, block, cycle):
        """A FENCE_CLEAR write was issued. Returns whether the block is fenced."""
        fence = self.fence(block)
        if fence is None:
            return False
        if fence.issued is None:
            fence.issued = cycle
        return True

    def fence_clear_racing(self, block, cycle):
        """A FENCE_CLEAR issued while a fence of its block may be set
        before the clear enters the window. Returns whether the block is
        fenced already."""
        self.racing_clears[block] = cycle
        return self.fence_clear_issued(block, cycle)

    def racing_clear_unused(self, block):
        """The racing clear of a block fenced after its issue read nothing,
        so it entered the window before the fence and the fence stays."""
        fence = self.fence(block)
        if fence is not None and fence.racing and fence.end is None:
            fence.issued = fence.entered = None
            fence.racing = False

    def fence_clear_entered(self, block, cycle):
        self.racing_clears.pop(block, None)
        for fence in reversed(self.fences.get(block, [])):
            if fence.issued is not None and fence.entered is None:
                fence.entered = cycle
                return

    # ------------------------------------------------------------------------
    # Memory errors, error log and interrupt
    # ------------------------------------------------------------------------

    def _memory_error(self, cycle, kind, address, owner=None):
        self.mem_errors.append(MemoryError_(cycle, kind, address, owner))

    def irq_error_cleared(self, first, last):
        """A write of 1 to IRQ_STATUS[0], issued at first and answered at last."""
        self.irq_clears.append((first, last))

    def error_count(self):
        return min(len(self.mem_errors), MASK32)

    def error_log_options(self):
        """Possible (ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI, IRQ_STATUS[0]).

        An error between the issue and the response of a clear may fall on
        either side of it.
        """
        options = set()
        for late in (False, True):
            marks = [(error.cycle, 1, error) for error in self.mem_errors]
            for first, last in self.irq_clears:
                marks.append((last if late else first, 0, None))
            info = address = 0
            valid = False
            for _, kind, error in sorted(marks, key=lambda mark: (mark[0], mark[1])):
                if kind == 0:
                    valid = False
                elif not valid:
                    info, address, valid = error.info(), error.address, True
            if not valid:
                # a clear leaves the fields of the last logged error or zeroes them
                options.add((0, 0, 0, 0))
                info &= ~(1 << 31)
            options.add((info, address & MASK32, (address >> 32) & 0xFF, int(valid)))
        return options

    def irq_error_possible(self):
        """Whether IRQ_STATUS[0] may be set now."""
        return any(value[3] for value in self.error_log_options())

    # ------------------------------------------------------------------------
    # Ring write errors
    # ------------------------------------------------------------------------

    def ring_error(self, owner_index, kind, address, cycle):
        """An event or producer-index write of the owner was answered with an error."""
        self._memory_error(cycle, kind, address, owner_index)
        owner = self.owners[owner_index]
        if owner.failed_at is None:
            owner.failed_at = cycle
            owner.fail_acked = owner.wb_acked
            owner.fail_disable_pending = True

    def ring_disable_seen(self, owner_index, cycle):
        """A read of OWNER_CTRL, issued at cycle, showed the enable cleared."""
        owner = self.owners[owner_index]
        if owner.failed_at is not None and getattr(owner, "fail_disable_pending", False):
            owner.fail_disable_pending = False
            owner.disable_seen = cycle
            owner.enable = False

    def _discard_failed(self, cycle):
        """Timers of failed rings that surely expired, or lost, end unseen."""
        now_lo, _ = self.time.now_range(cycle)
        for timer in list(self.timers.values()):
            if timer.state != "live":
                continue
            owner = self.owners[timer.owner]
            if owner.failed_at is None:
                continue
            due = not timer.frozen and serial_diff(timer.dl_hi, now_lo) <= 0 and not timer.pending
            if due or timer.lost_due:
                self._end(timer, "discarded", cycle)
                owner.silent += 1

    def ring_options(self, owner_index):
        """Possible (COUNT, PROD_INDEX, ERROR_COUNT low, ERROR_COUNT high)."""
        owner = self.owners[owner_index]
        low, high = owner.error_base
        if owner.failed_at is None:
            return {(owner.count, len(owner.completed) % owner.modulus, low, high)}
        options = set()
        for acked in {owner.fail_acked, owner.wb_acked}:
            errors = owner.issued - acked + owner.silent
            options.add((owner.live + acked - owner.consumed, acked % owner.modulus,
                         low + errors, high + errors))
        return options

    def _reset_ring(self, owner_index):
        owner = self.owners[owner_index]
        options = self.ring_options(owner_index)
        owner.error_base = (min(item[2] for item in options), max(item[3] for item in options))
        owner.issued = owner.consumed = owner.written_back = owner.wb_acked = 0
        owner.wb_answered = 0
        owner.irq_hold = False
        owner.flushed_fenced = None
        owner.completed = []
        owner.issue_cycles = []
        owner.wb_pending.clear()
        owner.irq_base = owner.irq_base_late = 0
        owner.irq_first_cycle = owner.irq_first_late = None
        owner.failed_at = None
        owner.fail_acked = 0
        owner.silent = 0
        owner.disable_seen = None
        owner.fail_disable_pending = False

    # ------------------------------------------------------------------------
    # Owner flush and rebuild
    # ------------------------------------------------------------------------

    def sweep_expected(self, value):
        """'accept', 'refuse' or 'either' for a write of SWEEP_CTRL."""
        owner = value & 0x3F
        flush = (value >> 8) & 1
        rebuild = (value >> 9) & 1
        if owner >= self.geo.owners or flush + rebuild != 1:
            return "refuse"
        if flush and self.owners[owner].enable:
            return "refuse"
        if self.sweep is not None and not self.sweep_idle_seen:
            return "either"
        return "accept"

    def _flushing(self, owner_index):
        """A flush of the owner may be walking, so its timers may be gone."""
        sweep = self.sweep
        return (sweep is not None and sweep["flush"] and sweep["owner"] == owner_index
                and not self.sweep_idle_seen)

    def _flush_walking(self, owner_index, command=None):
        """The walk of a flush of the owner may have freed timers by now, or
        before the command took effect. It starts only once the commands of
        the owner in flight at the write have answered."""
        if not self._flushing(owner_index):
            return False
        waiting = self.sweep["waiting"]
        return (all(entry is not command for entry in waiting)
                and all(entry.outcome is not None for entry in waiting))

    def sweep_started(self, value, cycle):
        owner = value & 0x3F
        waiting = [item for queue in self.pending for item in queue
                   if item.ingress is None and item.cmd.owner == owner]
        self.sweep = {"owner": owner, "flush": bool((value >> 8) & 1), "start": cycle,
                      "waiting": waiting}
        self.sweep_idle_seen = False

    def sweep_idle(self, cycle):
        """SWEEP_STATUS read with busy clear; returns the fenced timers a flush keeps."""
        if self.sweep is None or self.sweep_idle_seen:
            return None
        self.sweep_idle_seen = True
        if not self.sweep["flush"]:
            return None
        return self._finish_flush(self.sweep["owner"], cycle)

    def _finish_flush(self, owner_index, cycle):
        owner = self.owners[owner_index]
        where = f"flush of owner {owner_index} ended by cycle {cycle}"
        waiting = self._pending_of(owner_index, (fmt.START, fmt.STOP, fmt.RESTART))
        self.check(not waiting, f"{where}: {waiting} commands of the owner still in flight")
        self.check(len(owner.completed) == owner.issued,
                   f"{where}: {owner.issued - len(owner.completed)} event writes unanswered")
        self.check(not owner.wb_pending, f"{where}: a producer-index write unanswered")
        _, now_hi = self.time.now_range(cycle)
        maybe_expired = 0
        for timer in list(self.timers.values()):
            if timer.state == "live" and timer.owner == owner_index and not timer.frozen:
                if serial_diff(timer.dl_lo, now_hi) <= 0:
                    maybe_expired += 1
                self._end(timer, "flushed", cycle)
        failed = owner.failed_at is not None
        self._reset_ring(owner_index)
        if failed:
            low, high = owner.error_base
            owner.error_base = (low, high + maybe_expired)
        kept = sum(1 for timer in self.frozen.values()
                   if timer.owner == owner_index and timer.state == "live")
        owner.flushed_fenced = kept
        owner.irq_hold = True
        self._quota_changed(owner_index)
        return kept

    # ------------------------------------------------------------------------
    # NOW writes
    # ------------------------------------------------------------------------

    def now_write_expected(self, first, last):
        """'accept', 'refuse' or 'either' for a NOW write issued at first and
        answered at last, judged at last."""
        if self.enable:
            return "refuse"
        for queue in self.pending:
            for entry in queue:
                if entry.cycle < first:
                    return "refuse"
        _, now_hi = self.time.now_range(last)
        if any(serial_diff(timer.dl_lo, now_hi) > 0 for timer in self.live.values()):
            return "refuse"
        if self.live or self.last_activity + NOW_QUIET > first:
            return "either"
        for owner in self.owners:
            if len(owner.completed) != owner.issued:
                return "either"
        return "accept"

    # ------------------------------------------------------------------------
    # Interrupts
    # ------------------------------------------------------------------------

    def irq_allowed(self, owner_index, cycle):
        # a writeback answered with an error may count its events or not
        owner = self.owners[owner_index]
        if owner.irq_hold:
            return True
        counted = max(owner.wb_acked, owner.wb_answered) - owner.irq_base
        if counted <= 0:
            return False
        if counted >= max(1, owner.mod_count):
            return True
        if owner.mod_ticks and owner.irq_first_cycle is not None:
            _, hi = self.time.now_range(cycle)
            lo_first, _ = self.time.now_range(owner.irq_first_cycle)
            return serial_diff(hi, lo_first) >= owner.mod_ticks
        return False

    def irq_required(self, owner_index, cycle, grace=8):
        owner = self.owners[owner_index]
        counted = owner.wb_acked - owner.irq_base_late
        if counted <= 0:
            return False
        if counted >= max(1, owner.mod_count):
            return True
        if owner.mod_ticks and owner.irq_first_late is not None:
            lo, _ = self.time.now_range(cycle - grace)
            _, hi_first = self.time.now_range(owner.irq_first_late)
            return serial_diff(lo, hi_first) > owner.mod_ticks
        return False

    # ------------------------------------------------------------------------
    # Checks over time
    # ------------------------------------------------------------------------

    def overdue(self, cycle):
        """Live timers whose event is later than the stated bound, each with
        its due cycle, the bound and the events written since it was due."""
        late = []
        done_before = len(self.expired_cycles)
        for timer in self.due_timers(cycle):
            if (timer.pending or self.owners[timer.owner].failed_at is not None
                    or self._flushing(timer.owner)):
                continue
            due_cycle = self._due_cycle(timer)
            if due_cycle is None:
                continue
            backlog = done_before - bisect.bisect_right(self.expired_cycles, due_cycle)
            if cycle - due_cycle > self.late_bound(backlog):
                late.append((timer, due_cycle, self.late_bound(backlog), backlog))
        return late

    def check_overdue(self, cycle):
        for timer, due_cycle, bound, backlog in self.overdue(cycle):
            self.fail(f"timer {timer.handle:#010x} of owner {timer.owner} with deadline "
                      f"{timer.dl_lo} has no event at cycle {cycle}, due at cycle {due_cycle}, "
                      f"bound {bound} cycles with {backlog} events written since")
        if self.prod_bound:
            bound = self.prod_bound_cycles()
            for index, owner in enumerate(self.owners):
                if owner.failed_at is not None or owner.written_back >= len(owner.completed):
                    continue
                # the writeback is recorded when its data arrives, a few
                # cycles after its address handshake
                waited = cycle - owner.completed[owner.written_back]
                self.check(waited <= bound + 64,
                           f"owner {index}: event {owner.written_back} not covered by a producer "
                           f"index writeback {waited} cycles after its write response, bound {bound}")

    def check_quiescent(self, cycle):
        """Nothing in flight: every answer and event must be accounted for."""
        for port, queue in enumerate(self.pending):
            self.check(not queue, f"port {port}: {len(queue)} commands without a response")
        for handle, waiting in self.unclaimed.items():
            for event, at in waiting:
                self.fail(f"event {handle:#010x} deadline {event.deadline} at cycle {at} "
                          f"matches no timer")
        self._discard_failed(cycle)
        for timer in self.timers.values():
            if timer.state == "live" and timer.must_end:
                self.fail(f"timer {timer.handle:#010x} was found expired or lost its slot "
                          f"and never ended")
            if timer.state == "live" and timer.lost_due:
                self.fail(f"timer {timer.handle:#010x} of fenced block {timer.slot // self.geo.d} "
                          f"never got its LOST event")
        self.check_overdue(cycle)
        for record in self.late_ties:
            self.fail(f"{record['message']}, and {record['ties']} events of deadline "
                      f"{record['deadline']} followed it, {record['needed']} needed")
        self.late_ties = []
        for index, owner in enumerate(self.owners):
            self.check(len(owner.completed) == owner.issued,
                       f"owner {index}: {owner.issued - len(owner.completed)} event writes unanswered")
            if owner.failed_at is None:
                self.check(owner.written_back == owner.issued,
                           f"owner {index}: producer index written back {owner.written_back}, "
                           f"events {owner.issued}")

    def rings_settled(self):
        """Every event write answered, and every ring that has not failed
        written back up to its last event.

        A failed ring never covers its later events by a writeback, so only
        its write responses are waited for.
        """
        for owner in self.owners:
            if len(owner.completed) != owner.issued:
                return False
            if owner.failed_at is None and owner.written_back != owner.issued:
                return False
        return True

    def prod_index(self, owner_index):
        owner = self.owners[owner_index]
        return self._consumable(owner) % owner.modulus

    def quota_count(self, owner_index):
        return self.owners[owner_index].count

    # ------------------------------------------------------------------------
    # Leaf region
    # ------------------------------------------------------------------------

    def leaf_mismatches(self, read_block, blocks=None):
        """Blocks whose memory image disagrees with the live timers."""
        bad = []
        d = self.geo.d
        live_by_slot = {timer.slot: timer for timer in self.live.values()}
        if blocks is None:
            blocks = range(self.geo.blocks)
        else:
            blocks = sorted(set(blocks) | {slot // d for slot in live_by_slot})
        # fenced blocks and blocks whose LOST events are still due hold
        # what memory last accepted, which the model does not follow
        skip = set(self.wb_failed)
        skip.update(block for block in self.fences if self.fence(block) is not None)
        skip.update(timer.slot // d for timer in self.frozen.values() if timer.state == "live")
        for block in blocks:
            if block in skip:
                continue
            data = read_block(block)
            problems = []
            for offset in range(d):
                slot = block * d + offset
                entry = fmt.LeafEntry.decode(data[offset * 8:offset * 8 + 8])
                timer = live_by_slot.get(slot)
                if timer is None:
                    if entry.armed:
                        problems.append(f"slot {slot:#x} ARMED with no live timer")
                    elif entry.gen != self.slot_gen.get(slot, 0):
                        problems.append(f"slot {slot:#x} generation {entry.gen}, "
                                        f"last {self.slot_gen.get(slot, 0)}")
                    continue
                if not entry.armed:
                    problems.append(f"slot {slot:#x} state {entry.state} for live timer")
                    continue
                if (entry.gen != fmt.handle_gen(timer.handle) or entry.owner != timer.owner
                        or entry.tag != timer.tag or not self._deadline_ok(timer, entry.deadline)):
                    problems.append(f"slot {slot:#x} holds {entry}, timer {timer}")
            if problems:
                bad.append((block, problems))
        return bad

    def _deadline_ok(self, timer, deadline):
        return (serial_diff(deadline, timer.dl_lo) >= 0
                and serial_diff(timer.dl_hi, deadline) >= 0)

    def root_check(self, valid, deadline, slot):
        """Problem with the root registers at quiescence, or None."""
        if not self.live:
            return None if not valid else f"root valid ({slot:#x}) with no live timer"
        if not valid:
            return "root invalid with live timers"
        first_hi = min(self._distance(timer.dl_hi) for timer in self.live.values())
        candidates = [timer for timer in self.live.values()
                      if self._distance(timer.dl_lo) <= first_hi]
        exact = all(timer.dl_lo == timer.dl_hi for timer in candidates)
        if exact:
            best = min(candidates, key=lambda timer: (self._distance(timer.dl_lo), timer.slot))
            if deadline != best.dl_lo or slot != best.slot:
                return (f"root {deadline}/{slot:#x}, expected {best.dl_lo}/{best.slot:#x}")
            return None
        for timer in candidates:
            if timer.slot == slot and self._deadline_ok(timer, deadline):
                return None
        return f"root {deadline}/{slot:#x} is none of the earliest timers"
