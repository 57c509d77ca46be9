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


BASE_LAG   = 1 << 30
REBASE_LAG = 3 << 29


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
    irq_base: int = 0        # wb_acked at the last clear
    irq_first_cycle: int = None
    shadow: int = None       # count before a CONS_INDEX write still in flight

    @property
    def size(self):
        return 1 << self.ring_log2

    @property
    def modulus(self):
        return 2 << self.ring_log2

    @property
    def unconsumed(self):
        return self.issued - self.consumed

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
    pending: int = 0          # STOP or RESTART accepted and not answered
    must_end: bool = False    # its slot was reused or a STOP found it expired
    created_cycle: int = 0
    end_cycle: int = 0
    key: tuple = None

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
    live_peak: int = 0
    due_all: int = 0
    pending_ends: int = 0
    timer: Timer = None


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
        self.expired_cycles = []
        self.stats = {"responses": 0, "events": 0, "started": 0, "stopped": 0,
                      "restarted": 0, "late_max": 0}
        self.status_seen = {}
        self.lateness = []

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
            state.port_mask = (value >> 8) & 0xFF
        elif offset == fmt.OWN_QUOTA:
            quota = value & 0x1FFFFF
            if quota > state.size:
                return False
            state.quota = quota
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
            state.issued = state.consumed = state.written_back = state.wb_acked = 0
            state.completed = []
            state.irq_base = 0
            state.irq_first_cycle = None
        return True

    def _consume(self, owner, value):
        state = self.owners[owner]
        modulus = state.modulus
        if value >= modulus:
            return False
        ahead = (value - state.consumed) % modulus
        available = len(state.completed) - state.consumed
        if ahead > available:
            return False
        state.consumed += ahead
        self._quota_changed(owner)
        return True

    def irq_clear(self, owner, base):
        """A CONS_INDEX write was answered; base is the acknowledged index
        when it was issued, because later writebacks may count again."""
        state = self.owners[owner]
        state.irq_base = max(state.irq_base, base)
        state.irq_first_cycle = None if state.wb_acked == state.irq_base else state.irq_first_cycle

    def consume_expected(self, owner, value):
        """Whether a CONS_INDEX write of value must be accepted."""
        state = self.owners[owner]
        if value >= state.modulus:
            return False
        ahead = (value - state.consumed) % state.modulus
        return ahead <= len(state.completed) - state.consumed

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------

    def accept(self, port, beat, cycle):
        """A command beat was accepted on a port."""
        cmd = fmt.Command.decode(beat)
        now_lo, now_hi = self.time.now_range(cycle)
        entry = Pending(cmd=cmd, port=port, cycle=cycle, now_lo=now_lo, now_hi=now_hi)
        entry.ingress = self._ingress(port, cmd)
        if entry.ingress is None and cmd.opcode == fmt.START:
            owner = self.owners[cmd.owner]
            entry.quota = owner.quota
            entry.quota_lo = entry.quota_hi = owner.count
            if owner.shadow is not None:
                entry.quota_hi = max(entry.quota_hi, owner.shadow)
            entry.overlap_starts = self._pending_of(cmd.owner, (fmt.START,))
            entry.overlap_stops = self._pending_of(cmd.owner, (fmt.STOP,))
            entry.live_all = self.live_count()
            entry.due_all = sum(1 for _ in self.due_timers(cycle))
            entry.pending_ends = sum(
                1 for queue in self.pending for item in queue
                if item.ingress is None and item.cmd.opcode in (fmt.STOP, fmt.RESTART))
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
        cmd = entry.cmd
        name = fmt.OPCODE_NAMES.get(cmd.opcode, f"opcode {cmd.opcode:#x}")
        where = f"port {port} {name} cookie {cmd.cookie:#06x} (accepted cycle {entry.cycle}, answered {cycle})"
        key = (cmd.opcode if cmd.opcode in fmt.OPCODE_NAMES else 0, rsp.status)
        self.status_seen[key] = self.status_seen.get(key, 0) + 1

        self.check(rsp.cookie == cmd.cookie,
                   f"{where}: cookie {rsp.cookie:#06x}, expected {cmd.cookie:#06x} (port order)")
        self.check(rsp.reserved == 0, f"{where}: reserved response bits {rsp.reserved:#x}")

        if entry.ingress is not None:
            self.check(rsp.status == entry.ingress,
                       f"{where}: status {fmt.STATUS_NAMES.get(rsp.status, rsp.status)}, "
                       f"expected {fmt.STATUS_NAMES[entry.ingress]}")
            expected_handle = 0 if cmd.opcode == fmt.START else cmd.handle
            self.check(rsp.handle == expected_handle,
                       f"{where}: handle {rsp.handle:#010x}, expected {expected_handle:#010x}")
            return rsp
        if cmd.opcode == fmt.START:
            self._start_response(entry, rsp, cycle, where)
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
            possible = max(entry.live_all, entry.live_peak, self.live_count()) + self.pending_starts()
            self.check(possible >= self.geo.slots,
                       f"{where}: FULL with at most {possible} of {self.geo.slots} slots used")
            self._quota_changed(cmd.owner)
            return
        if status != fmt.OK:
            self.fail(f"{where}: START answered {fmt.STATUS_NAMES.get(status, status)}")
            return

        must_full = entry.live_all - entry.due_all - entry.pending_ends >= self.geo.slots
        self.check(not must_full, f"{where}: OK while every slot holds a live timer")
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
            if due or previous.pending:
                previous.must_end = True
            else:
                self.fail(f"{where}: slot {slot:#x} handed out while it holds live timer "
                          f"{previous.handle:#010x} (deadline {previous.dl_lo})")
        dl_lo = (entry.now_lo + cmd.duration) & MASK32
        dl_hi = (entry.now_hi + cmd.duration) & MASK32
        timer = Timer(handle=handle, owner=cmd.owner, tag=cmd.tag, dl_lo=dl_lo, dl_hi=dl_hi,
                      set_cycle=entry.cycle, created_cycle=cycle)
        self.timers[handle] = timer
        self.slot_handle[slot] = handle
        self.slot_gen[slot] = gen
        self._follow(cycle)
        self._insert(timer)
        owner.live += 1
        self.stats["started"] += 1
        live = self.live_count()
        for queue in self.pending:
            for item in queue:
                if item.cmd.opcode == fmt.START and item.live_peak < live:
                    item.live_peak = live
        self._claim(timer)

    def pending_starts(self):
        return sum(1 for queue in self.pending for item in queue
                   if item.ingress is None and item.cmd.opcode == fmt.START)

    def _leaf_response(self, entry, rsp, cycle, where):
        cmd = entry.cmd
        status = rsp.status
        self.check(rsp.handle == cmd.handle,
                   f"{where}: handle {rsp.handle:#010x}, expected {cmd.handle:#010x}")
        timer = self.timers.get(cmd.handle)
        if entry.timer is not None:
            entry.timer.pending -= 1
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
        if status == fmt.STALE:
            self.check(due or timer.created_cycle > entry.cycle,
                       f"{where}: STALE for live timer {timer.handle:#010x} due at "
                       f"{timer.dl_lo}, now at most {now_hi}")
            if due:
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
            self.stats["stopped"] += 1
            return
        self._remove(timer)
        timer.dl_lo = (entry.now_lo + cmd.duration) & MASK32
        timer.dl_hi = (entry.now_hi + cmd.duration) & MASK32
        timer.set_cycle = entry.cycle
        self._follow(cycle)
        self._insert(timer)
        self.stats["restarted"] += 1
        self._claim(timer)

    def _end(self, timer, how, cycle):
        timer.state = how
        timer.end_cycle = cycle
        self._remove(timer)
        self.owners[timer.owner].live -= 1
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
        self.check(address == owner.ring_slot_address(owner.issued),
                   f"{where}: written at {address:#x}, expected ring position "
                   f"{owner.issued % owner.modulus} at {owner.ring_slot_address(owner.issued):#x}")
        self.check(owner.issued - owner.consumed < owner.size,
                   f"{where}: ring overflow, {owner.issued - owner.consumed} unconsumed of {owner.size}")
        owner.issued += 1
        self._quota_changed(owner_index)
        self.check(event.status == fmt.EXPIRED,
                   f"{where}: status {event.status:#x}, only EXPIRED is expected")
        self.check(event.reserved == 0, f"{where}: reserved bits {event.reserved:#x}")
        self.check(event.owner == owner_index, f"{where}: owner field {event.owner}")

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
            if order == 0 and same_block:
                self.check(fmt.handle_slot(event.handle) > fmt.handle_slot(last.handle),
                           f"{where}: ties of one block out of slot order")
        self.last_event = event
        self.expired_cycles.append(cycle)

        timer = self.timers.get(event.handle)
        if timer is not None and timer.state != "live":
            self.fail(f"{where}: timer already ended ({timer.state})")
            return
        if timer is not None and self._matches(timer, event):
            self._fire(timer, event, cycle)
            return
        self.unclaimed.setdefault(event.handle, []).append((event, cycle))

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
                self._fire(timer, event, cycle)
                return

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
            self.check(late <= bound,
                       f"{where}: written {late} cycles after its deadline, bound {bound} "
                       f"with {backlog} events ahead")
        self._end(timer, "fired", cycle)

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

    def event_done(self, owner_index, cycle):
        owner = self.owners[owner_index]
        self.check(len(owner.completed) < owner.issued,
                   f"owner {owner_index}: event write response with no event write")
        owner.completed.append(cycle)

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
        owner.written_back = absolute
        owner.wb_pending.append(absolute)

    def prod_done(self, owner_index, cycle):
        owner = self.owners[owner_index]
        if not owner.wb_pending:
            self.fail(f"owner {owner_index}: producer write response with no write")
            return
        owner.wb_acked = max(owner.wb_acked, owner.wb_pending.popleft())
        if owner.wb_acked > owner.irq_base and owner.irq_first_cycle is None:
            owner.irq_first_cycle = cycle

    # ------------------------------------------------------------------------
    # Interrupts
    # ------------------------------------------------------------------------

    def irq_allowed(self, owner_index, cycle):
        owner = self.owners[owner_index]
        counted = owner.wb_acked - owner.irq_base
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
        counted = owner.wb_acked - owner.irq_base
        if counted <= 0:
            return False
        if counted >= max(1, owner.mod_count):
            return True
        if owner.mod_ticks and owner.irq_first_cycle is not None:
            lo, _ = self.time.now_range(cycle - grace)
            _, hi_first = self.time.now_range(owner.irq_first_cycle)
            return serial_diff(lo, hi_first) > owner.mod_ticks
        return False

    # ------------------------------------------------------------------------
    # Checks over time
    # ------------------------------------------------------------------------

    def overdue(self, cycle):
        """Live timers whose event is later than the stated bound."""
        late = []
        done_before = len(self.expired_cycles)
        for timer in self.due_timers(cycle):
            if timer.pending:
                continue
            due_cycle = self._due_cycle(timer)
            if due_cycle is None:
                continue
            backlog = done_before - bisect.bisect_right(self.expired_cycles, due_cycle)
            if cycle - due_cycle > self.late_bound(backlog):
                late.append(timer)
        return late

    def check_overdue(self, cycle):
        for timer in self.overdue(cycle):
            self.fail(f"timer {timer.handle:#010x} of owner {timer.owner} with deadline "
                      f"{timer.dl_lo} has no event at cycle {cycle}")

    def check_quiescent(self, cycle):
        """Nothing in flight: every answer and event must be accounted for."""
        for port, queue in enumerate(self.pending):
            self.check(not queue, f"port {port}: {len(queue)} commands without a response")
        for handle, waiting in self.unclaimed.items():
            for event, at in waiting:
                self.fail(f"event {handle:#010x} deadline {event.deadline} at cycle {at} "
                          f"matches no timer")
        for timer in self.timers.values():
            if timer.state == "live" and timer.must_end:
                self.fail(f"timer {timer.handle:#010x} was found expired or lost its slot "
                          f"and never ended")
        self.check_overdue(cycle)
        for index, owner in enumerate(self.owners):
            self.check(len(owner.completed) == owner.issued,
                       f"owner {index}: {owner.issued - len(owner.completed)} event writes unanswered")
            self.check(owner.written_back == owner.issued,
                       f"owner {index}: producer index written back {owner.written_back}, "
                       f"events {owner.issued}")

    def prod_index(self, owner_index):
        owner = self.owners[owner_index]
        return len(owner.completed) % owner.modulus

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
        for block in blocks:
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
