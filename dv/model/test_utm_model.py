# ============================================================================
# test_utm_model.py
# Self-tests of the reference model against a serial executor
# ============================================================================

import random
import unittest

from utm_model import formats as fmt
from utm_model import Geometry, Command, Event, LeafEntry, TimeBase, UtmModel, ModelError

GEOMETRY  = Geometry(d=4, levels=2, ports=2, owners=2, cache_blocks=4)
RING_BASE = 0x10000
WRAP      = 1 << 32


class SerialDesign:
    """A design that does everything at once, for feeding the model."""

    def __init__(self, geometry, seed=1, origin=0):
        self.geo = geometry
        self.random = random.Random(seed)
        self.origin = origin
        self.entries = {}
        self.gens = {}
        self.counts = {}
        self.issued = {}
        self.fenced = set()
        self.ignore_fences = False

    def now(self, cycle):
        return (self.origin + cycle) & fmt.MASK32

    def execute(self, port, cmd, cycle, model):
        owner = model.owners[cmd.owner] if cmd.owner < self.geo.owners else None
        if cmd.opcode not in (fmt.START, fmt.STOP, fmt.RESTART):
            return fmt.Response(fmt.BAD_OPCODE, cmd.cookie, cmd.handle)
        if owner is None or not owner.enable:
            return fmt.Response(fmt.BAD_OWNER, cmd.cookie, 0 if cmd.opcode == fmt.START else cmd.handle)
        if cmd.opcode == fmt.START:
            if cmd.duration >= 1 << 31:
                return fmt.Response(fmt.HORIZON, cmd.cookie, 0)
            if owner.count + self.counts.get(cmd.owner, 0) >= owner.quota:
                return fmt.Response(fmt.QUOTA, cmd.cookie, 0)
            free = [slot for slot in range(self.geo.slots) if slot not in self.entries
                    and slot // self.geo.d not in self.fenced]
            if not free:
                return fmt.Response(fmt.FULL, cmd.cookie, 0)
            slot = self.random.choice(free)
            gen = (self.gens.get(slot, 0) + 1) % fmt.GEN_MOD
            self.gens[slot] = gen
            handle = fmt.handle_of(slot, gen)
            self.entries[slot] = [handle, cmd.owner, cmd.tag, (self.now(cycle) + cmd.duration) & fmt.MASK32]
            return fmt.Response(fmt.OK, cmd.cookie, handle)
        slot = fmt.handle_slot(cmd.handle)
        if slot >> self.geo.slot_bits:
            return fmt.Response(fmt.BAD_HANDLE, cmd.cookie, cmd.handle)
        if cmd.opcode == fmt.RESTART and cmd.duration >= 1 << 31:
            return fmt.Response(fmt.HORIZON, cmd.cookie, cmd.handle)
        if slot // self.geo.d in self.fenced and not self.ignore_fences:
            return fmt.Response(fmt.FENCED, cmd.cookie, cmd.handle)
        entry = self.entries.get(slot)
        if entry is None or entry[0] != cmd.handle:
            return fmt.Response(fmt.STALE, cmd.cookie, cmd.handle)
        if entry[1] != cmd.owner:
            return fmt.Response(fmt.NOT_OWNER, cmd.cookie, cmd.handle)
        if cmd.opcode == fmt.STOP:
            del self.entries[slot]
        else:
            entry[3] = (self.now(cycle) + cmd.duration) & fmt.MASK32
        return fmt.Response(fmt.OK, cmd.cookie, cmd.handle)

    def expire(self, cycle):
        now = self.now(cycle)
        due = sorted((fmt.serial_diff(entry[3], now), slot) for slot, entry in self.entries.items()
                     if fmt.serial_diff(entry[3], now) <= 0 and slot // self.geo.d not in self.fenced)
        events = []
        for _, slot in due:
            handle, owner, tag, deadline = self.entries.pop(slot)
            events.append(Event(handle, deadline, now, fmt.EXPIRED, owner, tag))
        return events

    def root(self, cycle):
        now = self.now(cycle)
        live = [(fmt.serial_diff(entry[3], now), slot) for slot, entry in self.entries.items()
                if slot // self.geo.d not in self.fenced]
        if not live:
            return None
        _, slot = min(live)
        return self.entries[slot][3], slot

    def flush(self, owner, cycle, model, keep_one=False):
        """Disable, flush and enable an owner; returns the fenced timers kept."""
        model.owner_write(owner, fmt.OWN_CTRL, 0xFF00)
        model.sweep_started(0x100 | owner, cycle)
        kept = 0
        for slot, entry in list(self.entries.items()):
            if entry[1] != owner:
                continue
            if slot // self.geo.d in self.fenced:
                kept += 1
            elif keep_one:
                keep_one = False
            else:
                del self.entries[slot]
        reported = model.sweep_idle(cycle + 50)
        model.owner_write(owner, fmt.OWN_CTRL, 0xFF01)
        return kept, reported

    def fence(self, block, cycle, model):
        model.block_read(block, cycle)
        model.block_read_done(block, 0x1000 + block * 8 * self.geo.d, False, cycle + 1)
        self.fenced.add(block)

    def clear(self, block, cycle, model, deliver_lost=True):
        """A good fence clear; returns the LOST events in slot order."""
        model.fence_clear_issued(block, cycle)
        model.fence_clear_entered(block, cycle + 1)
        model.block_read(block, cycle + 2)
        model.block_read_done(block, 0x1000 + block * 8 * self.geo.d, True, cycle + 3)
        self.fenced.discard(block)
        events = []
        for slot in range(block * self.geo.d, block * self.geo.d + self.geo.d):
            if slot in self.entries:
                handle, owner, tag, deadline = self.entries.pop(slot)
                events.append(Event(handle, deadline, self.now(cycle + 3), fmt.LOST, owner, tag))
        return events if deliver_lost else []


def make_model(origin=0):
    timebase = TimeBase(1)
    timebase.calibrate([(0, 0, origin), (10, 10, (origin + 10) & fmt.MASK32)])
    model = UtmModel(GEOMETRY, timebase, read_latency=20, write_latency=20)
    for owner in range(GEOMETRY.owners):
        model.owner_write(owner, fmt.OWN_RING_BASE_LO, RING_BASE + owner * 0x1000)
        model.owner_write(owner, fmt.OWN_RING_SIZE, 5)
        model.owner_write(owner, fmt.OWN_QUOTA, 12)
        model.owner_write(owner, fmt.OWN_CTRL, 0xFF01)
    return model


def deliver(model, event, cycle):
    owner = model.owners[event.owner]
    address = owner.ring_slot_address(owner.issued)
    model.event_write(event.owner, address, event.encode(), cycle)
    model.event_done(event.owner, cycle + 1)
    model.prod_write(event.owner, owner.issued % owner.modulus, True, cycle + 2)
    model.prod_done(event.owner, cycle + 3)


def ticks_to(model, deadline, cycle):
    return (deadline - model.time.now_range(cycle)[0]) & fmt.MASK32


def start(model, slot, deadline, cycle):
    """A START on slot's first handle, answered at once."""
    duration = ticks_to(model, deadline, cycle)
    model.accept(0, Command(fmt.START, 0, slot, 0, duration, slot).encode(), cycle)
    handle = fmt.handle_of(slot, 1)
    model.response(0, fmt.Response(fmt.OK, slot, handle).encode(), cycle)
    return handle


def run(model, design, steps, seed=1, mutate=None, check_root=False, fault_every=0,
        flush_every=0):
    """Drive random commands through the serial design and feed the model."""
    rng = random.Random(seed)
    handles = []
    cycle = 20
    for step in range(steps):
        cycle += rng.randint(1, 6)
        port = rng.randrange(GEOMETRY.ports)
        owner = rng.randrange(GEOMETRY.owners + 1) if rng.random() < 0.05 else rng.randrange(GEOMETRY.owners)
        kind = rng.random()
        if kind < 0.4 or not handles:
            cmd = Command(fmt.START, owner, step, 0, rng.choice([0, 3, 20, 60, 400, 3000]), rng.randrange(4096))
        elif kind < 0.7:
            cmd = Command(fmt.STOP, owner, step, rng.choice(handles))
        elif kind < 0.95:
            cmd = Command(fmt.RESTART, owner, step, rng.choice(handles), rng.choice([0, 5, 40, 500]))
        else:
            cmd = Command(rng.choice([0, 7]), owner, step, rng.randrange(1 << 32), 0)
        model.accept(port, cmd.encode(), cycle)
        rsp = design.execute(port, cmd, cycle, model)
        if mutate:
            rsp = mutate("response", rsp) or rsp
        model.response(port, rsp.encode(), cycle + 2)
        if cmd.opcode == fmt.START and rsp.status == fmt.OK:
            handles.append(rsp.handle)
        cycle += 3
        for event in design.expire(cycle):
            if mutate:
                event = mutate("event", event) or event
            deliver(model, event, cycle)
            cycle += 4
        if fault_every and step % fault_every == fault_every - 1:
            block = rng.randrange(GEOMETRY.blocks)
            if block in design.fenced:
                for event in design.clear(block, cycle, model, deliver_lost=not mutate):
                    deliver(model, event, cycle + 5)
                    cycle += 4
            else:
                design.fence(block, cycle, model)
            cycle += 8
        if flush_every and step % flush_every == flush_every - 1:
            kept, reported = design.flush(rng.randrange(GEOMETRY.owners), cycle, model,
                                          keep_one=bool(mutate))
            model.check(kept == reported, f"flush kept {kept} fenced timers, model {reported}")
            cycle += 60
        if check_root and design.root(cycle):
            problem = model.root_check(True, *design.root(cycle))
            if problem:
                model.fail(f"cycle {cycle}: {problem}")
        for owner in range(GEOMETRY.owners):
            state = model.owners[owner]
            if state.unconsumed and rng.random() < 0.5:
                assert model.owner_write(owner, fmt.OWN_CONS_INDEX, len(state.completed) % state.modulus)
    cycle += 200
    for event in design.expire(cycle):
        deliver(model, event, cycle)
    for block in sorted(design.fenced):
        for event in design.clear(block, cycle, model, deliver_lost=not mutate):
            deliver(model, event, cycle + 5)
            cycle += 4
    return cycle + 10


class ModelSelfTest(unittest.TestCase):

    def test_serial_design_passes(self):
        for seed in range(5):
            model = make_model()
            design = SerialDesign(GEOMETRY, seed)
            cycle = run(model, design, 400, seed)
            model.check_quiescent(cycle)
            self.assertFalse(model.errors)
            seen = {status for _, status in model.status_seen}
            for status in (fmt.OK, fmt.STALE, fmt.NOT_OWNER, fmt.BAD_OWNER, fmt.BAD_OPCODE):
                self.assertIn(status, seen)

    def test_serial_design_across_wrap(self):
        for seed in range(5):
            origin = (-1500 - 300 * seed) & fmt.MASK32
            model = make_model(origin)
            design = SerialDesign(GEOMETRY, seed, origin)
            cycle = run(model, design, 400, seed, check_root=True)
            model.check_quiescent(cycle)
            self.assertFalse(model.errors)

    def test_serial_design_with_fences(self):
        for seed in range(5):
            model = make_model()
            design = SerialDesign(GEOMETRY, seed)
            cycle = run(model, design, 400, seed, check_root=True, fault_every=37)
            model.check_quiescent(cycle)
            self.assertFalse(model.errors)
            self.assertTrue(model.stats.get("lost"))
            seen = {status for _, status in model.status_seen}
            self.assertIn(fmt.FENCED, seen)

    def test_serial_design_with_flushes(self):
        for seed in range(5):
            model = make_model()
            design = SerialDesign(GEOMETRY, seed)
            cycle = run(model, design, 400, seed, check_root=True, fault_every=29, flush_every=41)
            model.check_quiescent(cycle)
            self.assertFalse(model.errors)
            self.assertTrue(any(timer.state == "flushed" for timer in model.timers.values()))

    def test_flush_leaves_a_timer(self):
        model = make_model()
        design = SerialDesign(GEOMETRY, 4)
        with self.assertRaises(ModelError):
            cycle = run(model, design, 400, 4, mutate=lambda kind, item: None, flush_every=41)
            model.check_quiescent(cycle)

    def test_fences_ignored(self):
        model = make_model()
        design = SerialDesign(GEOMETRY, 2)
        design.ignore_fences = True
        with self.assertRaises(ModelError):
            cycle = run(model, design, 400, 2, fault_every=37)
            model.check_quiescent(cycle)

    def test_fence_clear_without_lost(self):
        model = make_model()
        design = SerialDesign(GEOMETRY, 3)
        with self.assertRaises(ModelError):
            cycle = run(model, design, 400, 3, mutate=lambda kind, item: None, fault_every=37)
            model.check_quiescent(cycle)

    def test_leaf_image(self):
        model = make_model()
        design = SerialDesign(GEOMETRY, 3)
        run(model, design, 100, 3)
        image = {}
        for slot, (handle, owner, tag, deadline) in design.entries.items():
            image[slot] = LeafEntry(deadline, fmt.handle_gen(handle), owner, fmt.ENT_ARMED, tag).encode()
        for slot, gen in model.slot_gen.items():
            if slot not in image:
                image[slot] = LeafEntry(0, gen, 0, fmt.ENT_FREE, 0).encode()

        def read_block(block):
            return b"".join(image.get(block * GEOMETRY.d + offset, bytes(8))
                            for offset in range(GEOMETRY.d))
        self.assertEqual(model.leaf_mismatches(read_block), [])
        slot = next(iter(design.entries))
        image[slot] = LeafEntry(1, 1, 0, fmt.ENT_FREE, 0).encode()
        self.assertEqual(len(model.leaf_mismatches(read_block)), 1)

    def check_fault(self, mutate):
        model = make_model()
        design = SerialDesign(GEOMETRY, 7)
        with self.assertRaises(ModelError):
            cycle = run(model, design, 400, 7, mutate)
            model.check_quiescent(cycle)

    def test_wrong_status(self):
        def mutate(kind, item):
            if kind == "response" and item.status == fmt.STALE:
                item.status = fmt.OK
        self.check_fault(mutate)

    def test_wrong_cookie(self):
        count = [0]

        def mutate(kind, item):
            count[0] += 1
            if kind == "response" and count[0] == 50:
                item.cookie ^= 1
        self.check_fault(mutate)

    def test_lost_event(self):
        dropped = []

        def mutate(kind, item):
            if kind == "event" and not dropped:
                dropped.append(item)
                item.handle ^= 1 << 20
        self.check_fault(mutate)

    def test_wrong_tag(self):
        def mutate(kind, item):
            if kind == "event":
                item.tag ^= 1
        self.check_fault(mutate)

    def test_early_event(self):
        model = make_model()
        model.accept(0, Command(fmt.START, 0, 1, 0, 100, 5).encode(), 30)
        model.response(0, fmt.Response(fmt.OK, 1, fmt.handle_of(3, 1)).encode(), 32)
        with self.assertRaises(ModelError):
            model.event_write(0, RING_BASE, Event(fmt.handle_of(3, 1), 130, 130, fmt.EXPIRED, 0, 5).encode(), 60)

    def test_order(self):
        model = make_model()
        for cookie, duration in ((1, 10), (2, 20)):
            model.accept(0, Command(fmt.START, 0, cookie, 0, duration, 0).encode(), 30)
            model.response(0, fmt.Response(fmt.OK, cookie, fmt.handle_of(cookie, 1)).encode(), 32)
        model.event_write(0, RING_BASE, Event(fmt.handle_of(2, 1), 50, 60, fmt.EXPIRED, 0, 0).encode(), 60)
        with self.assertRaises(ModelError):
            model.event_write(0, RING_BASE + 16, Event(fmt.handle_of(1, 1), 40, 61, fmt.EXPIRED, 0, 0).encode(), 61)

    def late_ties(self, stop_last):
        """Three timers of deadline 100; the first event is written later
        than the bound with none ahead, which only the other two as ties
        written after it can excuse."""
        model = make_model()
        handles = [start(model, slot, 100, 30) for slot in (1, 2, 3)]
        late = model.late_bound(2) - 10
        for index, handle in enumerate(handles):
            if stop_last and index == 2:
                model.accept(0, Command(fmt.STOP, 0, 9, handle).encode(), 100 + late + 4)
                model.response(0, fmt.Response(fmt.OK, 9, handle).encode(), 100 + late + 6)
                break
            deliver(model, Event(handle, 100, 100, fmt.EXPIRED, 0, index + 1), 100 + late + index)
        return model

    def test_late_event_with_ties(self):
        model = self.late_ties(stop_last=False)
        self.assertEqual(model.late_ties, [])

    def test_late_event_without_ties(self):
        with self.assertRaises(ModelError):
            self.late_ties(stop_last=True)

    def test_stop_and_event(self):
        model = make_model()
        handle = fmt.handle_of(2, 1)
        model.accept(0, Command(fmt.START, 0, 1, 0, 10, 0).encode(), 30)
        model.response(0, fmt.Response(fmt.OK, 1, handle).encode(), 32)
        model.accept(1, Command(fmt.STOP, 0, 2, handle).encode(), 35)
        model.response(1, fmt.Response(fmt.OK, 2, handle).encode(), 50)
        with self.assertRaises(ModelError):
            model.event_write(0, RING_BASE, Event(handle, 40, 41, fmt.EXPIRED, 0, 0).encode(), 52)

    def test_stale_race_needs_event(self):
        model = make_model()
        handle = fmt.handle_of(2, 1)
        model.accept(0, Command(fmt.START, 0, 1, 0, 10, 0).encode(), 30)
        model.response(0, fmt.Response(fmt.OK, 1, handle).encode(), 32)
        model.accept(1, Command(fmt.STOP, 0, 2, handle).encode(), 38)
        model.response(1, fmt.Response(fmt.STALE, 2, handle).encode(), 45)
        with self.assertRaises(ModelError):
            model.check_quiescent(5000)

    def test_event_before_start_response(self):
        model = make_model()
        handle = fmt.handle_of(2, 1)
        model.accept(0, Command(fmt.START, 0, 1, 0, 0, 9).encode(), 30)
        model.event_write(0, RING_BASE, Event(handle, 30, 31, fmt.EXPIRED, 0, 9).encode(), 40)
        model.event_done(0, 41)
        model.prod_write(0, 1, True, 42)
        model.prod_done(0, 43)
        model.response(0, fmt.Response(fmt.OK, 1, handle).encode(), 45)
        model.check_quiescent(60)
        self.assertFalse(model.errors)

    def test_writeback_ahead(self):
        model = make_model()
        model.accept(0, Command(fmt.START, 0, 1, 0, 0, 9).encode(), 30)
        model.response(0, fmt.Response(fmt.OK, 1, fmt.handle_of(1, 1)).encode(), 32)
        model.event_write(0, RING_BASE, Event(fmt.handle_of(1, 1), 30, 33, fmt.EXPIRED, 0, 9).encode(), 40)
        with self.assertRaises(ModelError):
            model.prod_write(0, 1, True, 42)

    def test_slot_reuse_of_live_timer(self):
        model = make_model()
        model.accept(0, Command(fmt.START, 0, 1, 0, 1000, 0).encode(), 30)
        model.response(0, fmt.Response(fmt.OK, 1, fmt.handle_of(1, 1)).encode(), 32)
        model.accept(0, Command(fmt.START, 0, 2, 0, 1000, 0).encode(), 33)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 2, fmt.handle_of(1, 2)).encode(), 35)

    # ------------------------------------------------------------------------
    # Serial order across the wrap of now
    # ------------------------------------------------------------------------

    def test_root_across_wrap(self):
        model = make_model(WRAP - 0x100)
        late = start(model, 1, 0x10, 30)
        start(model, 2, 0xFFFFFFF0, 30)
        early = start(model, 3, 0xFFFFFF80, 30)
        self.assertIsNone(model.root_check(True, 0xFFFFFF80, 3))
        self.assertIsNotNone(model.root_check(True, 0x10, 1))
        self.assertEqual(model.earliest().handle, early)

        # move the earliest timer past the wrap, behind the others
        model.accept(0, Command(fmt.RESTART, 0, 9, early, ticks_to(model, 0x40, 40)).encode(), 40)
        model.response(0, fmt.Response(fmt.OK, 9, early).encode(), 42)
        self.assertIsNone(model.root_check(True, 0xFFFFFFF0, 2))
        self.assertIsNotNone(model.root_check(True, 0x10, 1))
        order = [timer.dl_lo for timer in model.live.values()]
        self.assertEqual(order, [0xFFFFFFF0, 0x10, 0x40])
        self.assertEqual(model.live.peekitem(1)[1].handle, late)

    def test_due_across_wrap(self):
        model = make_model(WRAP - 0x100)
        before = start(model, 1, 0xFFFFFFF0, 30)
        after = start(model, 2, 0x05, 30)
        start(model, 3, 0x50, 30)
        due = [timer.handle for timer in model.due_timers(0x120)]
        self.assertEqual(due, [before, after])

    def test_overdue_across_wrap(self):
        model = make_model(WRAP - 0x100)
        start(model, 1, 0xFFFFFFF0, 30)
        start(model, 2, 0x10000, 30)
        model.check_overdue(0x200)
        self.assertFalse(model.errors)
        with self.assertRaises(ModelError):
            model.check_overdue(0x2100)

    def test_order_after_long_run(self):
        model = make_model(0x50000000)
        longest = fmt.HORIZON_LIMIT - 1
        first = start(model, 1, 0x50000000 + 30 + longest, 30)
        second = start(model, 2, 0x1FFFFFFF, 0x50000000)
        self.assertEqual(ticks_to(model, 0x1FFFFFFF, 0x50000000), longest)
        self.assertEqual(model.earliest().handle, first)
        self.assertIsNone(model.root_check(True, model.timers[first].dl_lo, 1))
        due = [timer.handle for timer in model.due_timers(30 + longest + 0x100)]
        self.assertEqual(due, [first])
        self.assertEqual([timer.handle for timer in model.live.values()], [first, second])

    def test_register_refusals(self):
        model = make_model()
        self.assertFalse(model.owner_write(0, fmt.OWN_RING_SIZE, 4))
        self.assertFalse(model.owner_write(0, fmt.OWN_QUOTA, 33))
        self.assertTrue(model.owner_write(0, fmt.OWN_QUOTA, 32))
        self.assertFalse(model.owner_write(0, fmt.OWN_CONS_INDEX, 1))
        model.owner_write(0, fmt.OWN_CTRL, 0)
        self.assertFalse(model.owner_write(0, fmt.OWN_RING_SIZE, 21))
        self.assertTrue(model.owner_write(0, fmt.OWN_RING_SIZE, 6))

    def test_timebase(self):
        timebase = TimeBase(8)
        width = timebase.calibrate([(100, 103, 12), (104, 107, 12), (108, 111, 13)])
        self.assertLessEqual(width, 8)
        lo, hi = timebase.now_range(200)
        self.assertLessEqual(lo, hi)
        self.assertLessEqual(hi - lo, 1)

    # ------------------------------------------------------------------------
    # Fences, LOST events and fence clear
    # ------------------------------------------------------------------------

    def fenced_model(self, written=False):
        """Timers in slots 4, 5 and 9; block 1 (slots 4 to 7) fenced at cycle 100.
        With written, their ARMED entries were seen written to memory."""
        model = make_model()
        handles = [start(model, slot, 5000 + slot, 30) for slot in (4, 5, 9)]
        for handle in handles:
            model.timers[handle].armed_seen = written
        model.block_read(1, 90)
        model.block_read_done(1, 0x1000, False, 100)
        return model, handles

    def lost(self, model, handle, cycle, deadline=None):
        timer = model.timers[handle]
        owner = model.owners[timer.owner]
        event = Event(handle, timer.dl_lo if deadline is None else deadline,
                      model.time.now_range(cycle)[0], fmt.LOST, timer.owner, timer.tag)
        model.event_write(timer.owner, owner.ring_slot_address(owner.issued), event.encode(), cycle)
        model.event_done(timer.owner, cycle + 1, True, False)
        model.prod_write(timer.owner, owner.issued % owner.modulus, True, cycle + 2)
        model.prod_done(timer.owner, cycle + 3)

    def test_stop_after_fence_must_be_fenced(self):
        model, handles = self.fenced_model()
        model.accept(0, Command(fmt.STOP, 0, 1, handles[0]).encode(), 120)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 1, handles[0]).encode(), 130)

    def test_stop_across_fence_may_succeed(self):
        model, handles = self.fenced_model()
        model.accept(0, Command(fmt.STOP, 0, 1, handles[0]).encode(), 95)
        model.response(0, fmt.Response(fmt.OK, 1, handles[0]).encode(), 130)
        model.accept(0, Command(fmt.STOP, 0, 2, handles[1]).encode(), 95)
        model.response(0, fmt.Response(fmt.FENCED, 2, handles[1]).encode(), 131)
        self.assertFalse(model.errors)
        self.assertEqual(model.timers[handles[0]].state, "stopped")

    def test_fenced_without_fence(self):
        model, handles = self.fenced_model()
        model.accept(0, Command(fmt.STOP, 0, 1, handles[2]).encode(), 120)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.FENCED, 1, handles[2]).encode(), 130)

    def test_fenced_timer_leaves_root(self):
        model, handles = self.fenced_model()
        self.assertIsNone(model.root_check(True, 5009, 9))
        self.assertIsNotNone(model.root_check(True, 5004, 4))

    def test_lost_needs_fence(self):
        model, handles = self.fenced_model()
        with self.assertRaises(ModelError):
            self.lost(model, handles[2], 150)

    def test_lost_before_clear_needs_unwritten_start(self):
        model, handles = self.fenced_model()
        self.lost(model, handles[0], 150)
        self.assertFalse(model.errors)
        model = make_model()
        handle = start(model, 4, 5000, 30)
        model.leaf_entry_written(4, LeafEntry(5000, 1, 0, fmt.ENT_ARMED, 4).encode())
        model.block_read_done(1, 0x1000, False, 100)
        with self.assertRaises(ModelError):
            self.lost(model, handle, 150)

    def test_read_of_fenced_block(self):
        model, handles = self.fenced_model()
        with self.assertRaises(ModelError):
            model.block_read(1, 200)

    def test_fence_clear_delivers_lost(self):
        model, handles = self.fenced_model()
        model.fence_clear_issued(1, 200)
        model.block_read(1, 202)
        model.fence_clear_entered(1, 205)
        model.block_read_done(1, 0x1000, True, 400)
        model.accept(0, Command(fmt.STOP, 0, 1, handles[0]).encode(), 210)
        model.response(0, fmt.Response(fmt.STALE, 1, handles[0]).encode(), 420)
        for handle in handles[:2]:
            self.lost(model, handle, 430)
        model.check_quiescent(500)
        self.assertFalse(model.errors)

    def test_fence_clear_after_entry_not_fenced(self):
        model, handles = self.fenced_model()
        model.fence_clear_issued(1, 200)
        model.fence_clear_entered(1, 205)
        model.block_read_done(1, 0x1000, True, 400)
        model.accept(0, Command(fmt.STOP, 0, 1, handles[0]).encode(), 210)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.FENCED, 1, handles[0]).encode(), 420)

    def test_fence_clear_lost_order_and_presence(self):
        model, handles = self.fenced_model()
        model.fence_clear_issued(1, 200)
        model.fence_clear_entered(1, 205)
        model.block_read_done(1, 0x1000, True, 400)
        with self.assertRaises(ModelError):
            model.check_quiescent(500)
        model, handles = self.fenced_model(written=True)
        model.fence_clear_issued(1, 200)
        model.block_read_done(1, 0x1000, True, 400)
        self.lost(model, handles[1], 430)
        with self.assertRaises(ModelError):
            self.lost(model, handles[0], 431)

    def test_start_lost_outside_clear_order(self):
        # the STARTs never reached memory, so their LOST events are their own
        model, handles = self.fenced_model()
        model.fence_clear_issued(1, 200)
        model.block_read_done(1, 0x1000, True, 400)
        self.lost(model, handles[1], 430)
        self.lost(model, handles[0], 431)
        self.assertFalse(model.errors)

    def test_failed_clear_keeps_fence(self):
        model, handles = self.fenced_model()
        model.fence_clear_issued(1, 200)
        model.fence_clear_entered(1, 205)
        model.block_read_done(1, 0x1000, False, 400)
        model.accept(0, Command(fmt.STOP, 0, 1, handles[0]).encode(), 210)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.STALE, 1, handles[0]).encode(), 420)

    def test_expired_event_of_fenced_timer(self):
        model, handles = self.fenced_model()
        timer = model.timers[handles[0]]
        with self.assertRaises(ModelError):
            model.event_write(0, RING_BASE, Event(handles[0], timer.dl_lo, timer.dl_lo, fmt.EXPIRED,
                                                  0, timer.tag).encode(), 6000)

    def test_full_with_fenced_block(self):
        model = make_model()
        model.block_read_done(3, 0x3000, False, 25)
        for owner, slot in ((0, slot) for slot in range(12)):
            start(model, slot, 90_000, 30)
        model.accept(0, Command(fmt.START, 1, 50, 0, 100).encode(), 40)
        model.response(0, fmt.Response(fmt.FULL, 50, 0).encode(), 45)
        self.assertFalse(model.errors)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 50)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(13, 1)).encode(), 55)

    def test_start_in_fenced_block(self):
        model = make_model()
        model.block_read_done(3, 0x3000, False, 25)
        model.accept(0, Command(fmt.START, 1, 50, 0, 100).encode(), 200)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 50, fmt.handle_of(13, 1)).encode(), 205)

    def test_writeback_error_needs_lost(self):
        model = make_model()
        handle = start(model, 4, 5000, 30)
        model.writeback_error(1, 0x1000, 100)
        with self.assertRaises(ModelError):
            model.check_quiescent(500)
        model = make_model()
        handle = start(model, 4, 5000, 30)
        model.writeback_error(1, 0x1000, 100)
        self.lost(model, handle, 150)
        model.check_quiescent(500)
        self.assertFalse(model.errors)

    # ------------------------------------------------------------------------
    # Ring errors, error log, counters
    # ------------------------------------------------------------------------

    def test_ring_failure_accounts(self):
        model = make_model()
        handles = [start(model, slot, 40 + slot, 30) for slot in (1, 2, 3)]
        timer = model.timers[handles[0]]
        deliver(model, Event(handles[0], timer.dl_lo, 45, fmt.EXPIRED, 0, timer.tag), 60)
        owner = model.owners[0]
        model.event_write(0, owner.ring_slot_address(1), Event(handles[1], 42, 70, fmt.EXPIRED, 0, 2).encode(), 70)
        model.event_done(0, 80, False, True)
        model.ring_error(0, 3, owner.ring_slot_address(1), 80)
        model.check_quiescent(200)
        options = model.ring_options(0)
        self.assertEqual(options, {(1, 1, 2, 2)})
        self.assertEqual(owner.expire_ok, 1)
        self.assertEqual(model.error_count(), 1)

    def test_failed_ring_settles(self):
        model = make_model()
        handles = [start(model, slot, 40 + slot, 30) for slot in (1, 2)]
        owner = model.owners[0]
        timer = model.timers[handles[0]]
        event = Event(handles[0], timer.dl_lo, 45, fmt.EXPIRED, 0, timer.tag)
        model.event_write(0, owner.ring_slot_address(0), event.encode(), 60)
        model.event_done(0, 61)
        self.assertFalse(model.rings_settled())
        model.prod_write(0, 1, True, 62)
        model.prod_done(0, 63)
        self.assertTrue(model.rings_settled())

        # the failed ring is never written back past its first event
        timer = model.timers[handles[1]]
        event = Event(handles[1], timer.dl_lo, 70, fmt.EXPIRED, 0, timer.tag)
        model.event_write(0, owner.ring_slot_address(1), event.encode(), 70)
        self.assertFalse(model.rings_settled())
        model.event_done(0, 80, False, True)
        model.ring_error(0, 3, owner.ring_slot_address(1), 80)
        self.assertTrue(model.rings_settled())
        model.check_quiescent(200)
        self.assertFalse(model.errors)

    def test_bad_owner_after_ring_failure(self):
        model = make_model()
        model.ring_error(0, 4, 0x40, 100)
        model.accept(0, Command(fmt.START, 0, 1, 0, 50).encode(), 110)
        model.response(0, fmt.Response(fmt.BAD_OWNER, 1, 0).encode(), 112)
        model.ring_disable_seen(0, 120)
        model.accept(0, Command(fmt.START, 0, 2, 0, 50).encode(), 130)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 2, fmt.handle_of(1, 1)).encode(), 132)

    def test_error_log(self):
        model = make_model()
        self.assertEqual(model.error_log_options(), {(0, 0, 0, 0)})
        model.block_read_done(2, 0x12_3456_7800, False, 100)
        model.ring_error(1, 3, 0x2000, 120)
        first = (1 << 31 | 1, 0x34567800, 0x12, 1)
        self.assertEqual(model.error_log_options(), {first})
        model.irq_error_cleared(130, 135)
        self.assertEqual(model.error_log_options(), {(1, 0x34567800, 0x12, 0), (0, 0, 0, 0)})
        model.ring_error(1, 4, 0x3000, 133)
        self.assertIn((1 << 31 | 1 << 16 | 1 << 8 | 4, 0x3000, 0, 1), model.error_log_options())
        model.ring_error(1, 3, 0x4000, 140)
        self.assertNotIn((0, 0, 0, 0), model.error_log_options())
        self.assertEqual(model.error_count(), 4)

    # ------------------------------------------------------------------------
    # Flush, NOW writes, producer bound, ports
    # ------------------------------------------------------------------------

    def test_sweep_refusals(self):
        model = make_model()
        self.assertEqual(model.sweep_expected(0x100), "refuse")
        self.assertEqual(model.sweep_expected(0x300), "refuse")
        self.assertEqual(model.sweep_expected(0x002), "refuse")
        self.assertEqual(model.sweep_expected(0x200), "accept")
        model.owner_write(1, fmt.OWN_CTRL, 0)
        self.assertEqual(model.sweep_expected(0x101), "accept")
        model.sweep_started(0x101, 50)
        self.assertEqual(model.sweep_expected(0x200), "either")

    def test_flush_ends_timers(self):
        model = make_model()
        handle = start(model, 2, 5000, 30)
        model.accept(0, Command(fmt.START, 1, 9, 0, 5000, 7).encode(), 31)
        model.response(0, fmt.Response(fmt.OK, 9, fmt.handle_of(6, 1)).encode(), 32)
        model.owner_write(1, fmt.OWN_CTRL, 0)
        model.sweep_started(0x101, 50)
        self.assertEqual(model.sweep_idle(400), 0)
        self.assertEqual(model.owners[1].count, 0)
        self.assertEqual(model.timers[handle].state, "live")
        with self.assertRaises(ModelError):
            model.event_write(1, model.owners[1].ring_slot_address(0),
                              Event(fmt.handle_of(6, 1), 5031, 5031, fmt.EXPIRED, 1, 7).encode(), 6000)

    def test_flush_walk_frees_slots(self):
        model = make_model()
        model.accept(0, Command(fmt.START, 1, 9, 0, 5000, 7).encode(), 31)
        model.response(0, fmt.Response(fmt.OK, 9, fmt.handle_of(6, 1)).encode(), 32)
        model.owner_write(1, fmt.OWN_CTRL, 0)
        model.sweep_started(0x101, 50)
        model.accept(1, Command(fmt.STOP, 0, 10, fmt.handle_of(6, 1)).encode(), 60)
        model.response(1, fmt.Response(fmt.STALE, 10, fmt.handle_of(6, 1)).encode(), 70)
        model.accept(0, Command(fmt.START, 0, 11, 0, 5000, 7).encode(), 80)
        model.response(0, fmt.Response(fmt.OK, 11, fmt.handle_of(6, 2)).encode(), 82)
        model.sweep_idle(400)
        model.check_quiescent(500)
        self.assertFalse(model.errors)

    def test_flush_keeps_fenced(self):
        model, handles = self.fenced_model()
        model.owner_write(0, fmt.OWN_CTRL, 0)
        model.sweep_started(0x100, 150)
        self.assertEqual(model.sweep_idle(400), 2)
        self.assertEqual(model.owners[0].count, 2)

    def test_now_write(self):
        model = make_model()
        self.assertEqual(model.now_write_expected(1000, 1004), "accept")
        model.accept(0, Command(fmt.STOP, 0, 1, fmt.handle_of(3, 4)).encode(), 1500)
        self.assertEqual(model.now_write_expected(1503, 1507), "refuse")
        model.response(0, fmt.Response(fmt.STALE, 1, fmt.handle_of(3, 4)).encode(), 1700)
        self.assertEqual(model.now_write_expected(1710, 1714), "either")
        self.assertEqual(model.now_write_expected(2300, 2304), "accept")
        model.enable = True
        self.assertEqual(model.now_write_expected(2400, 2404), "refuse")

    def test_producer_bound(self):
        model = make_model()
        model.prod_bound = True
        handle = start(model, 1, 40, 30)
        owner = model.owners[0]
        model.event_write(0, owner.ring_slot_address(0), Event(handle, 40, 41, fmt.EXPIRED, 0, 1).encode(), 80)
        model.event_done(0, 100)
        with self.assertRaises(ModelError):
            model.prod_write(0, 1, True, 100 + model.prod_bound_cycles() + 1)

    def irq_clear_race(self, late_cycle):
        """Two events, a CONS_INDEX write issued at 50 and answered at 60, and
        the second writeback answered at late_cycle."""
        model = make_model()
        owner = model.owners[0]
        for index, slot in enumerate((1, 2)):
            handle = start(model, slot, 40, 30)
            model.event_write(0, owner.ring_slot_address(index),
                              Event(handle, 40, 41, fmt.EXPIRED, 0, slot).encode(), 42 + index)
            model.event_done(0, 44 + index)
        model.prod_write(0, 1, True, 46)
        model.prod_done(0, 48)
        model.prod_write(0, 2, True, 49)
        if late_cycle <= 50:
            model.prod_done(0, late_cycle)
        base = owner.wb_acked
        if 50 < late_cycle <= 60:
            model.prod_done(0, late_cycle)
        self.assertTrue(model.owner_write(0, fmt.OWN_CONS_INDEX, 1))
        model.irq_clear(0, base)
        if late_cycle > 60:
            model.prod_done(0, late_cycle)
        return model

    def test_irq_clear_race(self):
        # answered inside the write: counted on either side of the clear
        model = self.irq_clear_race(55)
        self.assertTrue(model.irq_allowed(0, 70))
        self.assertFalse(model.irq_required(0, 70))

        # answered before the address handshake: cleared
        model = self.irq_clear_race(50)
        self.assertFalse(model.irq_allowed(0, 70))
        self.assertFalse(model.irq_required(0, 70))

        # answered after the write response: counted
        model = self.irq_clear_race(65)
        self.assertTrue(model.irq_required(0, 70))

        # nothing left to count
        model = self.irq_clear_race(55)
        model.irq_clear(0, model.owners[0].wb_acked)
        self.assertFalse(model.irq_allowed(0, 70))

    def cross_port(self, first, second):
        model = make_model()
        model.linearize = True
        handle = start(model, 1, 10_000, 30)
        model.accept(0, Command(fmt.STOP, 0, 1, handle).encode(), 40)
        model.accept(1, Command(fmt.RESTART, 0, 2, handle, 20_000).encode(), 41)
        model.response(1, fmt.Response(second, 2, handle).encode(), 60)
        model.response(0, fmt.Response(first, 1, handle).encode(), 61)
        return model, handle

    def test_cross_port_orders(self):
        model, handle = self.cross_port(fmt.OK, fmt.OK)
        self.assertEqual(model.timers[handle].state, "stopped")
        model, handle = self.cross_port(fmt.OK, fmt.STALE)
        self.assertEqual(model.timers[handle].state, "stopped")
        self.assertFalse(model.errors)
        with self.assertRaises(ModelError):
            self.cross_port(fmt.STALE, fmt.OK)

    def test_cross_port_real_time(self):
        model = make_model()
        model.linearize = True
        handle = start(model, 1, 10_000, 30)
        model.accept(0, Command(fmt.STOP, 0, 1, handle).encode(), 40)
        model.accept(1, Command(fmt.STOP, 0, 2, handle).encode(), 41)
        model.accept(2 % GEOMETRY.ports, Command(fmt.RESTART, 0, 3, handle, 5).encode(), 42)
        model.response(0, fmt.Response(fmt.OK, 1, handle).encode(), 50)
        model.response(1, fmt.Response(fmt.STALE, 2, handle).encode(), 51)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 3, handle).encode(), 52)


# ============================================================================
# Slot bounds of a START in flight
# ============================================================================

class StartSlotBoundTest(unittest.TestCase):

    def fill(self, model, count, cycle=30):
        """START on slots 0 to count - 1, the first twelve for owner 0."""
        handles = []
        for slot in range(count):
            owner = 0 if slot < 12 else 1
            model.accept(0, Command(fmt.START, owner, slot, 0, 90_000, slot).encode(), cycle)
            handles.append(fmt.handle_of(slot, 1))
            model.response(0, fmt.Response(fmt.OK, slot, handles[-1]).encode(), cycle)
        return handles

    def test_ok_after_stop_accepted_while_waiting(self):
        model = make_model()
        handles = self.fill(model, 16)
        model.accept(0, Command(fmt.START, 1, 50, 0, 100).encode(), 100)
        model.accept(1, Command(fmt.STOP, 0, 51, handles[4]).encode(), 110)
        model.response(0, fmt.Response(fmt.OK, 50, fmt.handle_of(4, 2)).encode(), 120)
        model.response(1, fmt.Response(fmt.OK, 51, handles[4]).encode(), 130)
        self.assertFalse(model.errors)

    def test_ok_before_stop_accepted(self):
        model = make_model()
        self.fill(model, 16)
        model.accept(0, Command(fmt.START, 1, 50, 0, 100).encode(), 100)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 50, fmt.handle_of(4, 2)).encode(), 120)

    def test_full_after_overlapping_start(self):
        model = make_model()
        handles = self.fill(model, 15)
        model.accept(0, Command(fmt.STOP, 0, 50, handles[0]).encode(), 85)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 90)
        model.accept(1, Command(fmt.START, 1, 52, 0, 100).encode(), 100)
        model.response(0, fmt.Response(fmt.OK, 50, handles[0]).encode(), 105)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(15, 1)).encode(), 110)
        model.response(1, fmt.Response(fmt.FULL, 52, 0).encode(), 120)
        self.assertFalse(model.errors)

    def test_full_with_a_slot_free(self):
        model = make_model()
        handles = self.fill(model, 15)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 90)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(15, 1)).encode(), 95)
        model.accept(0, Command(fmt.STOP, 0, 50, handles[0]).encode(), 96)
        model.response(0, fmt.Response(fmt.OK, 50, handles[0]).encode(), 98)
        model.accept(1, Command(fmt.START, 1, 52, 0, 100).encode(), 100)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.FULL, 52, 0).encode(), 120)

    def test_full_behind_a_full_start(self):
        model = make_model()
        self.fill(model, 15)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 90)
        model.accept(1, Command(fmt.START, 1, 52, 0, 100).encode(), 100)
        model.response(0, fmt.Response(fmt.FULL, 51, 0).encode(), 110)
        self.assertFalse(model.errors)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.FULL, 52, 0).encode(), 120)


    def test_ok_behind_a_long_restart(self):
        model = make_model()
        handles = self.fill(model, 16)
        model.accept(1, Command(fmt.RESTART, 1, 50, handles[12], 50_000).encode(), 100)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 101)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 2)).encode(), 120)

    def test_ok_behind_a_restart_due_at_once(self):
        model = make_model()
        handles = self.fill(model, 16)
        model.accept(1, Command(fmt.RESTART, 1, 50, handles[12], 0).encode(), 100)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 101)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 2)).encode(), 120)
        self.assertFalse(model.errors)

    def test_slot_of_a_timer_under_a_long_restart(self):
        model = make_model()
        handles = self.fill(model, 15)
        model.accept(1, Command(fmt.RESTART, 1, 50, handles[12], 50_000).encode(), 100)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 101)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 2)).encode(), 120)

    def test_ok_before_the_flush_walk(self):
        model = make_model()
        handles = self.fill(model, 16)
        model.accept(1, Command(fmt.RESTART, 0, 50, handles[0], 50_000).encode(), 100)
        model.owner_write(0, fmt.OWN_CTRL, 0)
        model.sweep_started(0x100, 104)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 105)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(1, 2)).encode(), 120)

    def test_ok_once_the_flush_walk_may_run(self):
        model = make_model()
        handles = self.fill(model, 16)
        model.accept(1, Command(fmt.RESTART, 0, 50, handles[0], 50_000).encode(), 100)
        model.owner_write(0, fmt.OWN_CTRL, 0)
        model.sweep_started(0x100, 104)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 105)
        model.response(1, fmt.Response(fmt.OK, 50, handles[0]).encode(), 110)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(1, 2)).encode(), 120)
        self.assertFalse(model.errors)

    def test_full_counting_on_a_refused_start(self):
        model = make_model()
        self.fill(model, 15)
        model.owner_write(1, fmt.OWN_QUOTA, 4)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 90)
        model.accept(1, Command(fmt.START, 1, 52, 0, 100).encode(), 100)
        model.response(0, fmt.Response(fmt.FULL, 51, 0).encode(), 110)
        self.assertFalse(model.errors)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.QUOTA, 52, 0).encode(), 120)

    def test_full_counting_on_a_start_answered_ok(self):
        model = make_model()
        self.fill(model, 15)
        model.owner_write(1, fmt.OWN_QUOTA, 4)
        model.accept(0, Command(fmt.START, 1, 51, 0, 100).encode(), 90)
        model.accept(1, Command(fmt.START, 1, 52, 0, 100).encode(), 100)
        model.response(0, fmt.Response(fmt.FULL, 51, 0).encode(), 110)
        model.response(1, fmt.Response(fmt.OK, 52, fmt.handle_of(15, 1)).encode(), 120)
        self.assertFalse(model.errors)
        self.assertFalse(model.full_records)


# ============================================================================
# Joint QUOTA answers of one owner
# ============================================================================

class JointQuotaTest(unittest.TestCase):
    """Owner 0 at quota 12 with a count of 11 and two STARTs in flight."""

    def setup(self, count=11):
        model = make_model()
        handles = [start(model, slot, 90_000, 30) for slot in range(count)]
        model.accept(0, Command(fmt.START, 0, 51, 0, 100).encode(), 100)
        model.accept(1, Command(fmt.START, 0, 52, 0, 100).encode(), 101)
        return model, handles

    def test_ok_and_quota(self):
        for first, second in ((0, 1), (1, 0)):
            model, _ = self.setup()
            answers = [(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1))),
                       (1, fmt.Response(fmt.QUOTA, 52, 0))]
            model.response(answers[first][0], answers[first][1].encode(), 110)
            model.response(answers[second][0], answers[second][1].encode(), 111)
            self.assertFalse(model.errors)
            self.assertEqual(model.owners[0].count, 12)

    def test_two_ok(self):
        model, _ = self.setup()
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.OK, 52, fmt.handle_of(13, 1)).encode(), 111)

    def test_two_quota(self):
        model, _ = self.setup()
        model.response(0, fmt.Response(fmt.QUOTA, 51, 0).encode(), 110)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.QUOTA, 52, 0).encode(), 111)

    def test_two_ok_one_below_quota(self):
        model, _ = self.setup(count=10)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        model.response(1, fmt.Response(fmt.OK, 52, fmt.handle_of(13, 1)).encode(), 111)
        self.assertFalse(model.errors)

    def test_quota_at_the_edge(self):
        model, _ = self.setup(count=12)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        model, _ = self.setup(count=10)
        with self.assertRaises(ModelError):
            model.response(0, fmt.Response(fmt.QUOTA, 51, 0).encode(), 110)

    def test_stop_in_flight_frees_one_unit(self):
        model, handles = self.setup(count=12)
        model.accept(2 % GEOMETRY.ports, Command(fmt.STOP, 0, 53, handles[0]).encode(), 102)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.OK, 52, fmt.handle_of(13, 1)).encode(), 111)

    def test_stop_in_flight_allows_ok_and_quota(self):
        model, handles = self.setup(count=12)
        model.accept(2 % GEOMETRY.ports, Command(fmt.STOP, 0, 53, handles[0]).encode(), 102)
        model.response(1, fmt.Response(fmt.QUOTA, 52, 0).encode(), 105)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        model.response(0, fmt.Response(fmt.OK, 53, handles[0]).encode(), 112)
        self.assertFalse(model.errors)

    def test_consumption_in_flight(self):
        model, handles = self.setup()
        state = model.owners[0]
        state.shadow = state.count
        model.owner_write(0, fmt.OWN_CONS_INDEX, 0)
        model.response(0, fmt.Response(fmt.QUOTA, 51, 0).encode(), 110)
        with self.assertRaises(ModelError):
            model.response(1, fmt.Response(fmt.QUOTA, 52, 0).encode(), 111)

    def test_release_of_a_consumption_in_flight(self):
        model = make_model()
        model.owner_write(0, fmt.OWN_QUOTA, 11)
        for slot in range(2):
            handle = start(model, slot, 40, 30)
            deliver(model, Event(handle, 40, 40, fmt.EXPIRED, 0, slot), 60 + slot * 8)
        for slot in range(2, 10):
            start(model, slot, 90_000, 80)
        state = model.owners[0]
        self.assertEqual(state.count, 10)
        state.shadow = state.count
        self.assertTrue(model.owner_write(0, fmt.OWN_CONS_INDEX, 2))
        model.accept(0, Command(fmt.START, 0, 51, 0, 100).encode(), 100)
        model.accept(1, Command(fmt.START, 0, 52, 0, 100).encode(), 101)
        model.response(0, fmt.Response(fmt.OK, 51, fmt.handle_of(12, 1)).encode(), 110)
        model.response(1, fmt.Response(fmt.QUOTA, 52, 0).encode(), 111)
        self.assertFalse(model.errors)

    def test_full_returns_its_unit(self):
        model = make_model()
        for slot in range(15):
            owner = 0 if slot < 11 else 1
            model.accept(0, Command(fmt.START, owner, slot, 0, 90_000, slot).encode(), 30)
            model.response(0, fmt.Response(fmt.OK, slot, fmt.handle_of(slot, 1)).encode(), 30)
        model.accept(0, Command(fmt.START, 0, 51, 0, 100).encode(), 100)
        model.accept(1, Command(fmt.START, 0, 52, 0, 100).encode(), 101)
        model.response(0, fmt.Response(fmt.FULL, 51, 0).encode(), 110)
        model.response(1, fmt.Response(fmt.OK, 52, fmt.handle_of(15, 1)).encode(), 111)
        self.assertFalse(model.errors)


if __name__ == "__main__":
    unittest.main()
