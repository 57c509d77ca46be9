# ============================================================================
# test_evq.py
# Directed tests of the event rings
# ============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from evq_model import (COUNT_BITS, EXPIRED, LOST, RING_IDX_BITS, Owner, cons_write,
                       event_bytes)
import watchdog

WATCHDOG_CYCLES = 200_000

D = int(os.environ.get("UTM_D", "32"))
OWNERS = int(os.environ.get("UTM_OWNERS", "64"))
WID_EVENT = 16
WID_PROD = 17
OKAY, SLVERR, DECERR = 0, 2, 3
BEAT = 64
CFG_BITS = 139
RING_STATE_BITS = 2 * RING_IDX_BITS + 1
OWNER_BITS = 6


# ----------------------------------------------------------------------------
# Payload packing (utm_pkg structs, first field most significant)
# ----------------------------------------------------------------------------

def pack_cfg(owner):
    value = 1                                   # enable
    value = (value << 8) | 0xFF                 # port mask
    value = (value << 21) | owner.size          # quota
    value = (value << 40) | owner.base
    value = (value << 5) | owner.log2
    value = (value << 40) | owner.prod_addr
    value = (value << 8) | owner.mod_count
    return (value << 16) | owner.mod_ticks


def unpack_aw(value):
    return dict(id=value >> 51, addr=(value >> 11) & ((1 << 40) - 1), len=(value >> 3) & 0xFF,
                size=value & 7)


def unpack_w(value):
    return dict(data=value >> 65, strb=(value >> 1) & ((1 << 64) - 1), last=value & 1)


# ----------------------------------------------------------------------------
# Memory on the write client port
# ----------------------------------------------------------------------------

class EvqMemory:
    """Takes event and producer writes with random ready, answers each ID in
    order after a random latency, and lets the two IDs overtake each other."""

    def __init__(self, tb, seed):
        self.tb = tb
        self.dut = tb.dut
        self.random = random.Random(seed)
        self.ready_chance = 1.0
        self.latency = {WID_EVENT: (1, 20), WID_PROD: (1, 20)}
        self.error_for = lambda ident, address: OKAY
        self.noise = False
        self.mem = {}
        self.clear()
        cocotb.start_soon(self.run())

    def clear(self):
        self.aw = deque()
        self.w = deque()
        self.pending = {WID_EVENT: deque(), WID_PROD: deque()}
        self.dut.axim_evq_aw_ready.value = 0
        self.dut.axim_evq_w_ready.value = 0
        self.dut.axim_evq_b_valid.value = 0

    def idle(self):
        return not (self.aw or self.w or self.pending[WID_EVENT] or self.pending[WID_PROD])

    async def run(self):
        dut = self.dut
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if not int(dut.rst_n.value):
                self.clear()
                if self.noise:
                    dut.axim_evq_b.value = self.random.getrandbits(len(dut.axim_evq_b))
                    dut.axim_evq_b_valid.value = self.random.getrandbits(1)
                    dut.axim_evq_aw_ready.value = self.random.getrandbits(1)
                    dut.axim_evq_w_ready.value = self.random.getrandbits(1)
                continue
            if int(dut.evq_axim_aw_valid.value) and int(dut.axim_evq_aw_ready.value):
                self.aw.append(unpack_aw(int(dut.evq_axim_aw.value)))
            if int(dut.evq_axim_w_valid.value) and int(dut.axim_evq_w_ready.value):
                self.w.append(unpack_w(int(dut.evq_axim_w.value)))
            while self.aw and self.w:
                aw, w = self.aw.popleft(), self.w.popleft()
                resp = self.error_for(aw["id"], aw["addr"])
                owner = self.tb.on_write(aw, w, resp)
                if resp == OKAY:
                    lane = aw["addr"] % BEAT
                    payload = w["data"].to_bytes(BEAT, "little")
                    for byte in range(BEAT):
                        if (w["strb"] >> byte) & 1:
                            self.mem[aw["addr"] - lane + byte] = payload[byte]
                due = cycle + self.random.randint(*self.latency[aw["id"]])
                self.pending[aw["id"]].append((due, aw, resp, owner))

            ready = [i for i in (WID_EVENT, WID_PROD)
                     if self.pending[i] and self.pending[i][0][0] <= cycle]
            if ready:
                ident = self.random.choice(ready)
                _, aw, resp, owner = self.pending[ident].popleft()
                dut.axim_evq_b.value = (ident << 2) | resp
                dut.axim_evq_b_valid.value = 1
                self.tb.on_response(ident, resp, owner, aw)
            else:
                dut.axim_evq_b_valid.value = 0
            chance = self.ready_chance
            dut.axim_evq_aw_ready.value = int(self.random.random() < chance)
            dut.axim_evq_w_ready.value = int(self.random.random() < chance)

    def read(self, address, length):
        return bytes(self.mem.get(address + i, 0) for i in range(length))


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Tb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.memory = EvqMemory(self, seed)
        self.owners = []
        self.events = deque()
        self.event_gap = 0.0
        self.releases = []
        self.failures = []
        self.irq_errors = []
        self.cycle = 0
        self.tick_period = 0
        self.ticks = 0
        self.prod_writes = []
        dut.lcache_evq_event_valid.value = 0
        dut.csr_evq_cons_valid.value = 0
        dut.tick.value = 0
        dut.now.value = 0
        dut.csr_evq_ring_reset.value = 0
        dut.sweep_evq_flush_valid.value = 0
        dut.sweep_evq_flush.value = 0
        self.irq_watch = False
        self.errors_expected = []
        self.errors_seen = []
        self.ring_fails = []
        self.stats = []
        self.flush_done = 0
        self.drain_releases = []
        self.fails_expected = []
        self.expired_ok = [0] * OWNERS
        self.discard_carry = [0] * OWNERS
        self.flushed = [0] * OWNERS

    async def start(self):
        self.dut.rst_n.value = 1
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.event_source())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.ticker())

    def configure(self, owners):
        self.owners = owners
        value = 0
        for index, owner in enumerate(owners):
            value |= pack_cfg(owner) << (CFG_BITS * index)
        self.dut.owner_cfg.value = value

    async def restart_rings(self, owners, indices):
        """Loads new ring registers with the one-cycle restart pulse of the
        register block, which comes with the new values."""
        await RisingEdge(self.dut.clk)
        self.configure(owners)
        self.dut.csr_evq_ring_reset.value = sum(1 << i for i in indices)
        await RisingEdge(self.dut.clk)
        self.dut.csr_evq_ring_reset.value = 0
        await RisingEdge(self.dut.clk)

    def ring_layout(self, log2_choices=(4, 5, 6), mod_count=0, mod_ticks=0):
        owners = []
        address = 0x100000
        for index in range(OWNERS):
            log2 = self.random.choice(log2_choices)
            owners.append(Owner(address, log2, 0x800000 + 4 * index + 64 * (index % 3),
                                mod_count, mod_ticks))
            address += 16 << log2
        return owners

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def send(self, owner_index, status=EXPIRED):
        owner = self.owners[owner_index]
        handle = self.random.getrandbits(32)
        deadline = self.random.getrandbits(32)
        fire = self.random.getrandbits(32)
        tag = self.random.getrandbits(12)
        image = event_bytes(handle, deadline, fire, status, owner_index, tag)
        owner.sent.append(image)
        # reserved bits set on input must still be written as zero
        reserved = self.random.getrandbits(4) << 124
        self.events.append(int.from_bytes(image, "little") | reserved)

    async def event_source(self):
        dut = self.dut
        busy = False
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                busy = False
                noise = self.memory.noise
                dut.lcache_evq_event_valid.value = self.random.getrandbits(1) if noise else 0
                if noise:
                    dut.lcache_evq_event.value = self.random.getrandbits(128)
                continue
            if busy and int(dut.evq_lcache_event_ready.value):
                self.events.popleft()
                busy = False
            if not busy and self.events and self.random.random() >= self.event_gap:
                dut.lcache_evq_event.value = self.events[0]
                busy = True
            dut.lcache_evq_event_valid.value = int(busy)

    async def ticker(self):
        count = 0
        while True:
            await RisingEdge(self.dut.clk)
            count += 1
            pulse = self.tick_period and count % self.tick_period == 0
            self.dut.tick.value = int(bool(pulse))
            if pulse:
                self.ticks += 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            if int(dut.evq_ingress_release_valid.value):
                value = int(dut.evq_ingress_release.value)
                release = (value >> COUNT_BITS, value & ((1 << COUNT_BITS) - 1))
                if int(dut.evq_csr_cons_ready.value):
                    self.releases.append(release)
                else:
                    self.drain_releases.append(release)
            if int(dut.evq_csr_err_valid.value):
                value = int(dut.evq_csr_err.value)
                self.errors_seen.append((value >> 47, (value >> 7) & ((1 << 40) - 1),
                                         (value >> 6) & 1, value & 0x3F))
            if int(dut.evq_csr_ring_fail.value):
                self.ring_fails.append(int(dut.evq_csr_ring_fail.value))
            if int(dut.evq_csr_stat_valid.value):
                value = int(dut.evq_csr_stat.value)
                self.stats.append((value >> (COUNT_BITS + 1), (value >> COUNT_BITS) & 1,
                                   value & ((1 << COUNT_BITS) - 1)))
            if int(dut.evq_sweep_flush_done.value):
                self.flush_done += 1
            if self.irq_watch:
                level = int(dut.irq_event.value)
                for index, owner in enumerate(self.owners):
                    if (level >> index) & 1 and not owner.irq_allowed():
                        self.irq_errors.append(
                            f"irq_event[{index}] high at cycle {self.cycle} with "
                            f"{owner.counted} events counted")

    async def consume(self, owner_index, index=None):
        """Writes CONS_INDEX and checks refusal and release against the model."""
        dut = self.dut
        owner = self.owners[owner_index]
        if index is None:
            index = owner.shown_prod()
        refused_want, amount_want = cons_write(owner.cons, index, owner.shown_prod(), owner.log2)
        await RisingEdge(dut.clk)
        dut.csr_evq_cons.value = (owner_index << RING_IDX_BITS) | (index & ((1 << RING_IDX_BITS) - 1))
        dut.csr_evq_cons_valid.value = 1
        self.releases.clear()
        for _ in range(20):
            await RisingEdge(dut.clk)
            if int(dut.evq_csr_cons_ready.value):
                refused = int(dut.evq_csr_cons_refused.value)
                break
        else:
            raise AssertionError("consumer-index write not answered")
        dut.csr_evq_cons_valid.value = 0
        await RisingEdge(dut.clk)
        assert refused == int(refused_want), \
            f"owner {owner_index} cons {owner.cons} -> {index} refused {refused}, want {refused_want}"
        want = [(owner_index, amount_want)] if amount_want else []
        assert self.releases == want, f"releases {self.releases}, want {want}"
        if not refused:
            owner.cons = index
            owner.consumed += amount_want
            owner.clear_irq()

        # a register read after the write response sees the new index
        await RisingEdge(dut.clk)
        shown = self.ring_state(owner_index)["cons"]
        assert shown == owner.cons, \
            f"owner {owner_index} CONS_INDEX reads {shown} after its write, want {owner.cons}"
        return refused

    # ------------------------------------------------------------------------
    # Checks on every write
    # ------------------------------------------------------------------------

    def on_write(self, aw, w, resp):
        assert aw["len"] == 0 and w["last"] == 1, "event queue write is not a single beat"
        lane = aw["addr"] % BEAT
        if aw["id"] == WID_EVENT:
            assert aw["size"] == 4 and aw["addr"] % 16 == 0, f"event write shape {aw}"
            assert w["strb"] == 0xFFFF << lane, f"event strobes {w['strb']:#x} at {aw['addr']:#x}"
            image = (w["data"] >> (8 * lane)).to_bytes(BEAT, "little")[:16]
            owner_index = image[13]
            owner = self.owners[owner_index]
            address, want = owner.next_write()
            assert aw["addr"] == address, \
                f"owner {owner_index} event {owner.written} at {aw['addr']:#x}, want {address:#x}"
            assert image == want, f"owner {owner_index} event {owner.written} data differs"
            owner.written += 1
            owner.statuses.append(image[12])
            return owner_index
        assert aw["id"] == WID_PROD, f"write with ID {aw['id']}"
        assert aw["size"] == 2 and aw["addr"] % 4 == 0, f"producer write shape {aw}"
        assert w["strb"] == 0xF << lane, f"producer strobes {w['strb']:#x}"
        matches = [i for i, o in enumerate(self.owners) if o.prod_addr == aw["addr"]]
        assert len(matches) == 1, f"producer write to unknown address {aw['addr']:#x}"
        owner = self.owners[matches[0]]
        value = (w["data"] >> (8 * lane)) & 0xFFFFFFFF
        assert value >> (owner.log2 + 1) == 0, f"producer index {value:#x} has high bits set"
        owner.check_prod(value)
        owner.prod_pending.append(value)
        self.prod_writes.append((matches[0], value))
        return matches[0]

    def on_response(self, ident, resp, owner_index, aw):
        owner = self.owners[owner_index]
        if ident == WID_EVENT:
            owner.responded += 1
            status = owner.statuses.popleft()
            if resp == OKAY and status == EXPIRED:
                self.expired_ok[owner_index] += 1
        else:
            value = owner.prod_pending.popleft()
            unbounded = owner.prod_unbounded.popleft()
            if resp == OKAY:
                # a writeback answered OKAY after the failure still covers its events
                owner.count_writeback(value)
                owner.covered = unbounded
        if resp != OKAY:
            self.failures.append(owner_index)
            kind = 3 if ident == WID_EVENT else 4
            self.errors_expected.append((kind, aw["addr"], 1, owner_index))
            if not owner.failed:
                self.fails_expected.append(owner_index)
            owner.failed = True

    # ------------------------------------------------------------------------
    # Quiescence and ring state
    # ------------------------------------------------------------------------

    async def settle(self, limit=20000):
        idle = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            busy = (self.events or not self.memory.idle()
                    or int(self.dut.evq_axim_aw_valid.value) or int(self.dut.evq_axim_w_valid.value))
            idle = 0 if busy else idle + 1
            if idle > 40:
                return
        raise AssertionError("event queue did not settle")

    def ring_state(self, owner_index):
        value = int(self.dut.evq_csr_ring.value) >> (RING_STATE_BITS * owner_index)
        mask = (1 << RING_IDX_BITS) - 1
        return dict(prod=(value >> (RING_IDX_BITS + 1)) & mask, cons=(value >> 1) & mask,
                    failed=value & 1)

    def check_reports(self):
        '''Error reports, ring failures, counter reports and drain releases
        against the model.'''
        assert self.errors_seen == self.errors_expected, \
            f"error reports {self.errors_seen[:4]}, expected {self.errors_expected[:4]}"
        fails = [i for mask in self.ring_fails for i in range(OWNERS) if (mask >> i) & 1]
        want = sorted(self.fails_expected)
        assert sorted(fails) == want, f"ring failures {fails}, expected {want}"
        for index, owner in enumerate(self.owners):
            expired = sum(e for o, e, _ in self.stats if o == index)
            discarded = sum(d for o, _, d in self.stats if o == index)
            released = sum(a for o, a in self.drain_releases if o == index)
            want = owner.discarded() + self.discard_carry[index]
            assert expired == self.expired_ok[index], \
                f"owner {index}: {expired} EXPIRED reported, want {self.expired_ok[index]}"
            assert discarded == want, f"owner {index}: {discarded} discarded, want {want}"
            assert released == want + self.flushed[index], \
                f"owner {index}: {released} released, want {want + self.flushed[index]}"

    def check_quiet(self, failed=()):
        """After settling: every event written, answered and covered by a
        producer writeback, and the ring registers agree with the model."""
        for index, owner in enumerate(self.owners):
            if owner.failed:
                assert owner.written <= len(owner.sent)
            else:
                assert owner.written == len(owner.sent), \
                    f"owner {index}: {owner.written} of {len(owner.sent)} events written"
            assert owner.responded == owner.written
            state = self.ring_state(index)
            assert state["prod"] == owner.shown_prod(), \
                f"owner {index} PROD_INDEX {state['prod']}, want {owner.shown_prod()}"
            assert state["cons"] == owner.cons, f"owner {index} CONS_INDEX {state['cons']}"
            assert state["failed"] == int(index in failed), f"owner {index} failed bit"
            assert owner.failed == (index in failed), f"owner {index} failed in the model"
            if owner.sent and not owner.failed:
                assert owner.prod_seen == owner.responded, \
                    f"owner {index} last writeback {owner.prod_seen}, want {owner.responded}"
                value = int.from_bytes(self.memory.read(owner.prod_addr, 4), "little")
                assert value == owner.prod_index(), f"owner {index} index in memory {value}"
        self.check_reports()

    def forget_reports(self):
        '''A reset discards every report in flight.'''
        for item in (self.errors_expected, self.errors_seen, self.ring_fails, self.stats,
                     self.drain_releases, self.fails_expected):
            item.clear()
        self.expired_ok = [0] * OWNERS
        self.discard_carry = [0] * OWNERS
        self.flushed = [0] * OWNERS

    def irq(self, owner_index):
        return (int(self.dut.irq_event.value) >> owner_index) & 1


async def new_tb(dut, seed):
    tb = Tb(dut, seed)
    tb.configure(tb.ring_layout())
    await tb.start()
    return tb


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@watchdog.test(WATCHDOG_CYCLES)
async def test_many_owners(dut):
    """Events of every owner with rings wrapping, memory back-pressure and
    skewed responses; consumption keeps each ring within its size."""
    tb = await new_tb(dut, 1)
    tb.memory.ready_chance = 0.5
    tb.memory.latency = {WID_EVENT: (5, 80), WID_PROD: (1, 10)}
    tb.event_gap = 0.3
    total = max(160, 6 * OWNERS)
    for step in range(total):
        # half the events go to one owner, so its ring wraps at every geometry
        index = 0 if tb.random.random() < 0.5 else tb.random.randrange(OWNERS)
        owner = tb.owners[index]
        if owner.unconsumed() >= owner.size:
            await tb.settle()
            await tb.consume(index)
        tb.send(index)
    await tb.settle()
    tb.check_quiet()
    wrapped = [o for o in tb.owners if len(o.sent) > o.size]
    assert wrapped, "no ring wrapped"
    for index in range(OWNERS):
        await tb.consume(index)


@watchdog.test(WATCHDOG_CYCLES)
async def test_fill_to_quota(dut):
    """A ring filled exactly to its size, with indices modulo twice the size."""
    tb = Tb(dut, 2)
    owners = tb.ring_layout(log2_choices=(4,))
    tb.configure(owners)
    await tb.start()
    owner = owners[0]
    for _ in range(16):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()
    assert tb.ring_state(0)["prod"] == 16, "a full ring must not read as empty"
    assert await tb.consume(0, 17), "index beyond the producer index accepted"
    assert await tb.consume(0, 32), "index with bit k+1 set accepted"
    assert not await tb.consume(0, 16)
    for _ in range(16):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()
    assert tb.ring_state(0)["prod"] == 0
    assert owner.written == 32
    assert await tb.consume(0, 5), "index past the producer index across the wrap accepted"
    assert not await tb.consume(0, 21)
    assert await tb.consume(0, 20), "index behind the consumer index accepted"
    assert not await tb.consume(0, 0)
    assert not await tb.consume(0, 0), "an unchanged index must be accepted"


@watchdog.test(WATCHDOG_CYCLES)
async def test_room(dut):
    """Room means D more events can be taken while memory is stalled."""
    tb = Tb(dut, 3)
    tb.configure(tb.ring_layout(log2_choices=(9,)))
    await tb.start()
    tb.memory.ready_chance = 0.0
    await ClockCycles(dut.clk, 2)
    owner_index = 0
    taken = 0
    for _ in range(4 * D + 16):
        await RisingEdge(dut.clk)
        if not int(dut.evq_lcache_room.value):
            break
        for _ in range(D):
            tb.send(owner_index)
        for _ in range(8 * D):
            await RisingEdge(dut.clk)
            if not tb.events:
                break
        assert not tb.events, f"room was high but {len(tb.events)} of {D} events stalled"
        taken += D
    assert not int(dut.evq_lcache_room.value), "room never fell while memory was stalled"
    assert taken >= D, "room was never high"
    assert taken <= tb.owners[owner_index].size, "test ring too small for the buffer"
    tb.memory.ready_chance = 0.7
    await tb.settle()
    tb.check_quiet()
    assert int(dut.evq_lcache_room.value), "room did not return"


@watchdog.test(WATCHDOG_CYCLES)
async def test_moderation_count(dut):
    """The interrupt rises when the counted events reach the moderation count."""
    tb = Tb(dut, 4)
    owners = tb.ring_layout(log2_choices=(6,), mod_count=4)
    if OWNERS > 1:
        owners[1].mod_count = 0
    tb.configure(owners)
    await tb.start()
    for _ in range(3):
        tb.send(0)
    await tb.settle()
    assert not tb.irq(0), "interrupt before the moderation count"
    tb.send(0)
    await tb.settle()
    assert tb.irq(0), "no interrupt at the moderation count"
    await tb.consume(0)
    assert not tb.irq(0), "consumer-index write did not clear the interrupt"
    await tb.consume(0)
    assert not tb.irq(0)
    if OWNERS > 1:
        tb.send(1)
        await tb.settle()
        assert tb.irq(1), "moderation count 0 must raise on every event"
        assert not tb.irq(0)
    assert await tb.consume(0, 60)
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_moderation_timeout(dut):
    """One counted event raises the interrupt after the moderation ticks."""
    tb = Tb(dut, 5)
    ticks = 6
    tb.configure(tb.ring_layout(log2_choices=(4,), mod_count=50, mod_ticks=ticks))
    await tb.start()
    tb.tick_period = 10
    tb.send(0)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if tb.owners[0].prod_seen == 1 and not tb.memory.pending[WID_PROD]:
            break
    start = tb.ticks
    for _ in range(40 * tb.tick_period):
        await RisingEdge(dut.clk)
        if tb.irq(0):
            break
    waited = tb.ticks - start
    assert tb.irq(0), "no interrupt after the moderation ticks"
    assert ticks - 1 <= waited <= ticks + 1, f"interrupt after {waited} ticks, want {ticks}"
    await tb.consume(0)
    assert not tb.irq(0)
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_write_errors(dut):
    """An error on an event write marks the ring failed, discards its
    events and traffic of the other owners goes on."""
    tb = await new_tb(dut, 6)
    bad = tb.owners[OWNERS - 1]
    tb.memory.error_for = lambda ident, address: (
        SLVERR if ident == WID_EVENT and bad.base <= address < bad.base + 16 * bad.size else OKAY)
    for _ in range(3):
        for index in range(OWNERS):
            tb.send(index)
    await tb.settle()
    tb.check_quiet(failed=(OWNERS - 1,))
    # no writeback of the failed ring was ever answered OKAY
    assert tb.ring_state(OWNERS - 1)["prod"] == 0
    assert bad.discarded() == 3


@watchdog.test(WATCHDOG_CYCLES)
async def test_ring_change(dut):
    """The restart pulse zeroes the owner's indices and interrupt count, for
    new ring registers and for a rewrite of the same values."""
    tb = await new_tb(dut, 7)
    for _ in range(5):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()
    await tb.consume(0)
    old = tb.owners[0]
    new = Owner(0x4000000, 5, 0x4100000)
    tb.owners[0] = new
    await tb.restart_rings(tb.owners, [0])
    assert tb.ring_state(0) == dict(prod=0, cons=0, failed=0), "indices not reset"
    for _ in range(3):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()
    assert tb.memory.read(new.base, 16) == new.sent[0]
    assert old.written == 5

    # same values again, with the interrupt raised and its events consumed
    assert tb.irq(0), "no interrupt for the new ring"
    await tb.consume(0)
    tb.send(0)
    await tb.settle()
    assert tb.irq(0)
    await tb.consume(0)
    again = Owner(new.base, new.log2, new.prod_addr)
    tb.owners[0] = again
    if OWNERS > 1:
        tb.send(1)
        await tb.settle()
        assert tb.irq(1)
    before = tb.ring_state(1) if OWNERS > 1 else None
    await tb.restart_rings(tb.owners, [0])
    assert tb.ring_state(0) == dict(prod=0, cons=0, failed=0), "rewrite did not reset"
    if OWNERS > 1:
        assert tb.ring_state(1) == before, "restart of owner 0 touched owner 1"
        assert tb.irq(1), "restart of owner 0 cleared the interrupt of owner 1"
    for _ in range(2):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()
    assert tb.memory.read(again.base, 32) == b"".join(again.sent), "rewrite did not restart at slot 0"


@watchdog.test(WATCHDOG_CYCLES)
async def test_ring_change_clears_count(dut):
    """Events consumed before their writeback is answered are counted after
    the consumer-index write, and the restart pulse must clear that count."""
    tb = Tb(dut, 9)
    owners = tb.ring_layout(log2_choices=(5,), mod_count=3)
    tb.configure(owners)
    await tb.start()
    tb.irq_watch = True
    tb.memory.latency = {WID_EVENT: (1, 4), WID_PROD: (150, 200)}
    for _ in range(2):
        tb.send(0)
    for _ in range(400):
        await RisingEdge(dut.clk)
        if tb.ring_state(0)["prod"] == 2 and tb.memory.pending[WID_PROD]:
            break
    assert tb.memory.pending[WID_PROD], "no writeback in flight at the consumer-index write"
    await tb.consume(0, 2)
    await tb.settle()
    assert tb.owners[0].counted == 2, "test did not count events after the clear"
    assert not tb.irq(0)
    tb.owners[0] = Owner(0x4000000, 5, 0x4100000, mod_count=3)
    await tb.restart_rings(tb.owners, [0])
    tb.send(0)
    await tb.settle()
    assert not tb.irq(0), "count of the old ring carried over the restart"
    assert not tb.irq_errors, tb.irq_errors[0] if tb.irq_errors else ""
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_in_traffic(dut):
    """Reset with events in every stage, then a clean run."""
    tb = await new_tb(dut, 8)
    tb.memory.ready_chance = 0.5
    tb.memory.latency = {WID_EVENT: (20, 60), WID_PROD: (20, 60)}
    for step in range(3 * D):
        tb.send(step % OWNERS)
    await ClockCycles(dut.clk, 2 * D + 7)
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    tb.events.clear()
    tb.forget_reports()
    await Timer(1, unit="ns")
    for name in ("evq_axim_aw_valid", "evq_axim_w_valid", "evq_lcache_event_ready",
                 "evq_csr_cons_ready", "evq_ingress_release_valid", "irq_event"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await ClockCycles(dut.clk, 3)
    tb.memory.mem.clear()
    tb.prod_writes.clear()
    tb.configure(tb.ring_layout())
    dut.rst_n.value = 1
    for index in range(OWNERS):
        assert tb.ring_state(index) == dict(prod=0, cons=0, failed=0)
    tb.memory.latency = {WID_EVENT: (1, 20), WID_PROD: (1, 20)}
    for step in range(2 * D):
        tb.send(step % OWNERS)
    await tb.settle()
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_with_interrupts(dut):
    """Reset in mid-traffic with interrupts raised, counts and ages running and
    writebacks in flight, and random inputs while in reset. No interrupt rises
    before an event of its owner is counted after the reset."""
    tb = Tb(dut, 10)
    owners = tb.ring_layout(log2_choices=(6,))
    for index, owner in enumerate(owners):
        owner.mod_count = (0, 1, 4, 200)[index % 4]
        owner.mod_ticks = (0, 0, 3, 40)[index % 4]
    tb.configure(owners)
    await tb.start()
    tb.tick_period = 4
    tb.memory.ready_chance = 0.6
    tb.memory.latency = {WID_EVENT: (5, 40), WID_PROD: (20, 80)}
    tb.event_gap = 0.8
    for step in range(6 * OWNERS + 4 * D):
        tb.send(step % OWNERS)
    for _ in range(5000):
        await RisingEdge(dut.clk)
        if int(dut.irq_event.value) and tb.memory.pending[WID_PROD] and tb.events:
            break
    assert tb.events, "every event was taken before the reset"
    assert int(dut.irq_event.value), "no interrupt raised before the reset"
    assert tb.memory.pending[WID_PROD], "no writeback in flight at the reset"

    # reset with random inputs, which load every data flop that has no reset
    await Timer(3, unit="ns")
    tb.memory.noise = True
    dut.rst_n.value = 0
    tb.events.clear()
    tb.forget_reports()
    for _ in range(6):
        dut.owner_cfg.value = tb.random.getrandbits(CFG_BITS * OWNERS)
        dut.csr_evq_ring_reset.value = tb.random.getrandbits(OWNERS)
        dut.csr_evq_cons_valid.value = tb.random.getrandbits(1)
        dut.csr_evq_cons.value = tb.random.getrandbits(OWNER_BITS + RING_IDX_BITS)
        await RisingEdge(dut.clk)
        assert int(dut.irq_event.value) == 0, "interrupt high in reset"
    tb.memory.noise = False
    dut.csr_evq_ring_reset.value = 0
    dut.csr_evq_cons_valid.value = 0
    await RisingEdge(dut.clk)

    # register reset values, then the rings are programmed with restart pulses
    tb.memory.mem.clear()
    tb.prod_writes.clear()
    tb.configure([Owner(0, 4, 0) for _ in range(OWNERS)])
    await Timer(3, unit="ns")
    dut.rst_n.value = 1
    tb.irq_watch = True
    await ClockCycles(dut.clk, 200)
    assert not tb.irq_errors, tb.irq_errors[0]
    assert int(dut.irq_event.value) == 0, "interrupt raised after reset with no event"
    owners = tb.ring_layout(log2_choices=(5,))
    for index, owner in enumerate(owners):
        owner.mod_count = (0, 1, 4, 3)[index % 4]
        owner.mod_ticks = (0, 0, 0, 30)[index % 4]
    await tb.restart_rings(owners, range(OWNERS))
    await ClockCycles(dut.clk, 100)
    assert not tb.irq_errors, tb.irq_errors[0]

    # one event for the first half of the owners
    tb.memory.ready_chance = 1.0
    tb.memory.latency = {WID_EVENT: (1, 20), WID_PROD: (1, 20)}
    tb.event_gap = 0.0
    active = range((OWNERS + 1) // 2)
    for index in active:
        tb.send(index)
    await tb.settle()
    assert not tb.irq_errors, tb.irq_errors[0]
    for index, owner in enumerate(tb.owners):
        if owner.irq_due():
            assert tb.irq(index), f"owner {index} interrupt low with {owner.counted} counted"
        elif owner.mod_ticks == 0:
            assert not tb.irq(index), f"owner {index} interrupt high with {owner.counted} counted"
    tb.check_quiet()


# ----------------------------------------------------------------------------
# Failed rings and owner flush
# ----------------------------------------------------------------------------

def error_at(addresses, ident=WID_EVENT):
    """Memory answer: SLVERR and DECERR on the listed addresses of one ID."""
    def answer(kind, address):
        if kind == ident and address in addresses:
            return addresses[address]
        return OKAY
    return answer


async def flush(tb, owner_index, limit=20000):
    """Requests a flush of one owner and waits for its end; returns the
    cycles from the handshake to the done pulse."""
    dut = tb.dut
    done = tb.flush_done
    await RisingEdge(dut.clk)
    dut.sweep_evq_flush.value = owner_index
    dut.sweep_evq_flush_valid.value = 1
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.evq_sweep_flush_ready.value):
            break
    else:
        raise AssertionError(f"flush of owner {owner_index} never accepted")
    dut.sweep_evq_flush_valid.value = 0
    for cycle in range(limit):
        await RisingEdge(dut.clk)
        if tb.flush_done > done:
            return cycle
    raise AssertionError(f"flush of owner {owner_index} never ended")


def flushed_owner(tb, index):
    """The model after a flush: indices 0 on the same ring, the unconsumed
    events released and any discard carried over."""
    old = tb.owners[index]
    if old.failed:
        unconsumed = old.covered - old.consumed
    else:
        unconsumed = len(old.sent) - old.consumed
    tb.flushed[index] += unconsumed
    tb.discard_carry[index] += old.discarded()
    new = Owner(old.base, old.log2, old.prod_addr, old.mod_count, old.mod_ticks)
    new.failed = old.failed
    tb.owners[index] = new
    return unconsumed


@watchdog.test(WATCHDOG_CYCLES)
async def test_fail_after_writeback(dut):
    """An event write fails after an OKAY writeback: PROD_INDEX stays at that
    writeback, every later event is discarded with its quota, and a ring
    rewrite brings the owner back."""
    tb = await new_tb(dut, 11)
    owner = tb.owners[0]
    for _ in range(5):
        tb.send(0)
    await tb.settle()
    assert owner.covered == 5
    bad = owner.base + 7 * 16
    tb.memory.error_for = error_at({bad: DECERR})
    tb.memory.latency = {WID_EVENT: (10, 30), WID_PROD: (1, 4)}
    for step in range(12):
        tb.send(0, LOST if step % 3 == 0 else EXPIRED)
        if OWNERS > 1:
            tb.send(1 + step % (OWNERS - 1))
        if step == 4:
            # the rest arrive after the failure
            for _ in range(400):
                await RisingEdge(dut.clk)
                if tb.errors_seen:
                    break
    await tb.settle()
    tb.check_quiet(failed=(0,))
    assert tb.errors_seen == [(3, bad, 1, 0)], f"error reports {tb.errors_seen}"
    assert len(tb.ring_fails) == 1
    assert owner.covered >= 5 and owner.discarded() == 17 - owner.covered
    assert owner.written < 17, "the failed ring kept writing"

    # software consumes what the writeback covered, and no more
    assert await tb.consume(0, owner.covered + 1), "index past PROD_INDEX accepted"
    assert not await tb.consume(0, owner.covered)

    # a ring rewrite clears the failure
    tb.discard_carry[0] += owner.discarded()
    tb.owners[0] = Owner(0x4000000, 5, 0x4100000)
    tb.memory.error_for = lambda ident, address: OKAY
    await tb.restart_rings(tb.owners, [0])
    assert tb.ring_state(0) == dict(prod=0, cons=0, failed=0)
    for _ in range(4):
        tb.send(0)
    await tb.settle()
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_fail_on_writeback(dut):
    """A producer-index write fails: kind 4 with PROD_ADDR, and every event
    of the owner is discarded, written or not."""
    tb = await new_tb(dut, 12)
    index = OWNERS // 2
    owner = tb.owners[index]
    tb.memory.error_for = error_at({owner.prod_addr: SLVERR}, WID_PROD)
    tb.memory.latency = {WID_EVENT: (1, 10), WID_PROD: (30, 60)}
    for _ in range(6):
        tb.send(index)
    await tb.settle()
    for _ in range(3):
        tb.send(index)
    await tb.settle()
    tb.check_quiet(failed=(index,))
    assert tb.errors_seen[0] == (4, owner.prod_addr, 1, index), f"{tb.errors_seen}"
    assert owner.covered == 0 and owner.discarded() == 9
    assert tb.ring_state(index)["prod"] == 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_fail_while_others_flow(dut):
    """A failed ring waits for a slow response before its discard, and the
    events of other owners, LOST ones too, are written meanwhile."""
    tb = await new_tb(dut, 13)
    other = 1 if OWNERS > 1 else 0
    bad = tb.owners[0]
    tb.memory.error_for = error_at({bad.base: SLVERR})
    tb.memory.latency = {WID_EVENT: (300, 300), WID_PROD: (1, 4)}
    tb.send(0)
    for _ in range(40):
        await RisingEdge(dut.clk)
        if bad.written:
            break
    tb.memory.latency = {WID_EVENT: (1, 4), WID_PROD: (1, 4)}
    for step in range(10):
        tb.send(other, LOST)
        tb.send(0)
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert not tb.errors_seen, "the slow error came back early"
    assert not tb.events, "events waited at the buffer"
    assert tb.owners[other].written >= 10, "other events waited for the failed ring"
    await tb.settle()
    tb.check_quiet(failed=(0,))
    assert bad.discarded() == 21 if other == 0 else 11


@watchdog.test(WATCHDOG_CYCLES)
async def test_flush(dut):
    """A flush drains the owner's events, waits for every response, zeroes
    the indices and releases the unconsumed events once."""
    tb = await new_tb(dut, 14)
    index = OWNERS - 1
    owner = tb.owners[index]
    for _ in range(6):
        tb.send(index)
    await tb.settle()
    await tb.consume(index, 2)

    # events still buffered and in flight when the flush is asked
    tb.memory.latency = {WID_EVENT: (60, 120), WID_PROD: (60, 120)}
    tb.memory.ready_chance = 0.5
    for step in range(5):
        tb.send(index, LOST if step == 2 else EXPIRED)
        if OWNERS > 1:
            tb.send(0)
    await ClockCycles(dut.clk, 3)
    cycles = await flush(tb, index)
    assert owner.written == 11 and owner.responded == 11, "flush ended before the responses"
    assert not tb.memory.pending[WID_PROD] or all(
        p[3] != index for p in tb.memory.pending[WID_PROD]), "writeback still in flight"
    assert cycles > 60
    released = flushed_owner(tb, index)
    assert released == 9
    assert tb.ring_state(index) == dict(prod=0, cons=0, failed=0)
    tb.memory.latency = {WID_EVENT: (1, 20), WID_PROD: (1, 20)}
    tb.memory.ready_chance = 1.0
    await tb.settle()

    # the ring starts again at its base
    tb.send(index)
    await tb.settle()
    tb.check_quiet()
    new = tb.owners[index]
    assert tb.memory.read(new.base, 16) == new.sent[0]

    # a flush with nothing to drain ends at once
    await tb.consume(index)
    cycles = await flush(tb, index)
    assert cycles < 10, f"empty flush took {cycles} cycles"
    assert flushed_owner(tb, index) == 0
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_flush_failed(dut):
    """A flush of a failed ring releases the events below PROD_INDEX, and the
    discard comes first."""
    tb = await new_tb(dut, 15)
    owner = tb.owners[0]
    for _ in range(4):
        tb.send(0)
    await tb.settle()
    tb.memory.error_for = error_at({owner.base + 5 * 16: SLVERR})
    tb.memory.latency = {WID_EVENT: (40, 80), WID_PROD: (1, 4)}
    for _ in range(4):
        tb.send(0)
    await ClockCycles(dut.clk, 20)
    await flush(tb, 0)
    assert owner.failed and owner.responded == owner.written
    covered = owner.covered
    discarded = owner.discarded()
    assert flushed_owner(tb, 0) == covered
    await tb.settle()
    tb.check_quiet(failed=(0,))
    assert tb.ring_state(0) == dict(prod=0, cons=0, failed=1)
    assert discarded == 8 - covered


@watchdog.test(WATCHDOG_CYCLES)
async def test_random_failures(dut):
    """Random event and writeback errors on some owners under traffic of all,
    then a flush of every owner."""
    tb = await new_tb(dut, 16)
    rnd = tb.random
    tb.memory.ready_chance = 0.7
    tb.memory.latency = {WID_EVENT: (1, 60), WID_PROD: (1, 60)}
    tb.event_gap = 0.5
    victims = sorted(rnd.sample(range(OWNERS), max(1, OWNERS // 3)))

    def answer(ident, address):
        for index in victims:
            owner = tb.owners[index]
            inside = owner.base <= address < owner.base + 16 * owner.size
            if (inside or address == owner.prod_addr) and rnd.random() < 0.15:
                return rnd.choice((SLVERR, DECERR))
        return OKAY
    tb.memory.error_for = answer
    for step in range(8 * OWNERS + 40):
        index = rnd.randrange(OWNERS)
        owner = tb.owners[index]
        if owner.unconsumed() >= owner.size:
            continue
        tb.send(index, rnd.choice((EXPIRED, EXPIRED, LOST)))
        if step % 16 == 15:
            await ClockCycles(dut.clk, rnd.randint(0, 80))
    await tb.settle()
    failed = tuple(i for i, owner in enumerate(tb.owners) if owner.failed)
    assert failed, "no ring failed"
    tb.check_quiet(failed=failed)
    tb.memory.error_for = lambda ident, address: OKAY
    for index in range(OWNERS):
        await flush(tb, index)
        flushed_owner(tb, index)
    await tb.settle()
    tb.check_quiet(failed=failed)
    for index in range(OWNERS):
        assert tb.ring_state(index)["prod"] == 0 and tb.ring_state(index)["cons"] == 0


@watchdog.test(WATCHDOG_CYCLES)
async def test_reset_in_flush(dut):
    """Reset while a flush waits for slow responses and a failed ring waits
    for its discard; a flush asked in the first cycle after reset is taken."""
    tb = await new_tb(dut, 17)
    index = OWNERS - 1
    tb.memory.latency = {WID_EVENT: (200, 300), WID_PROD: (200, 300)}
    tb.memory.error_for = error_at({tb.owners[0].base: SLVERR})
    tb.send(0)
    for _ in range(8):
        tb.send(index)
    await ClockCycles(dut.clk, 30)
    dut.sweep_evq_flush.value = index
    dut.sweep_evq_flush_valid.value = 1
    await RisingEdge(dut.clk)
    dut.sweep_evq_flush_valid.value = 0
    await ClockCycles(dut.clk, 20)
    assert tb.flush_done == 0

    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    tb.events.clear()
    tb.forget_reports()
    dut.sweep_evq_flush_valid.value = 1
    await Timer(1, unit="ns")
    for name in ("evq_sweep_flush_ready", "evq_sweep_flush_done", "evq_csr_err_valid",
                 "evq_csr_stat_valid", "evq_csr_ring_fail", "evq_ingress_release_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await ClockCycles(dut.clk, 3)
    assert int(dut.evq_sweep_flush_ready.value) == 0, "flush taken in reset"
    tb.memory.mem.clear()
    tb.prod_writes.clear()
    tb.memory.error_for = lambda ident, address: OKAY
    tb.memory.latency = {WID_EVENT: (1, 20), WID_PROD: (1, 20)}
    tb.configure(tb.ring_layout())
    done = tb.flush_done
    dut.rst_n.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk)
        if int(dut.evq_sweep_flush_ready.value):
            break
    dut.sweep_evq_flush_valid.value = 0
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert tb.flush_done == done + 1, "flush after reset did not end"
    assert tb.drain_releases == [], "a flush of an empty ring released quota"
    for step in range(2 * D):
        tb.send(step % OWNERS)
    await tb.settle()
    tb.check_quiet()


@watchdog.test(WATCHDOG_CYCLES)
async def test_late_discards(dut):
    """Events that reach a failed ring while its discard reports are held
    back by a consumer-index write and by EXPIRED responses of another owner
    are counted together and all released."""
    tb = await new_tb(dut, 18)
    other = OWNERS - 1 if OWNERS > 1 else None
    tb.memory.error_for = error_at({tb.owners[0].base: DECERR})
    tb.send(0)
    await tb.settle()
    assert tb.owners[0].failed
    if other is not None:
        for _ in range(4):
            tb.send(other)
        await tb.settle()
    tb.memory.latency = {WID_EVENT: (1, 2), WID_PROD: (1, 2)}
    for round_ in range(6):
        for step in range(12):
            tb.send(0, LOST if step % 4 == 0 else EXPIRED)
            if other is not None:
                tb.send(other)
        # consumer-index writes of the failed ring hold its reports back
        for _ in range(4):
            assert not await tb.consume(0, 0)
        await tb.settle()
        if other is not None:
            await tb.consume(other)
    await tb.settle()
    tb.check_quiet(failed=(0,))
    assert tb.owners[0].discarded() == 73
    grouped = [d for o, _, d in tb.stats if o == 0 and d > 1]
    assert grouped, "late events were never counted together"


@watchdog.test(WATCHDOG_CYCLES)
async def test_flush_behind_stall(dut):
    """Events of the owner still buffered behind another owner's stalled
    write are drained before the flush ends."""
    tb = await new_tb(dut, 19)
    index = OWNERS - 1
    other = 0
    tb.memory.ready_chance = 0.0
    for _ in range(4):
        tb.send(other)
    for _ in range(3):
        tb.send(index)
    total = len(tb.owners[index].sent)
    await ClockCycles(dut.clk, 30)
    assert not tb.events
    task = cocotb.start_soon(flush(tb, index))
    await ClockCycles(dut.clk, 40)
    assert tb.flush_done == 0, "flush ended with events still buffered"
    tb.memory.ready_chance = 1.0
    await task
    owner = tb.owners[index]
    assert owner.written == total and owner.responded == total
    assert flushed_owner(tb, index) == total
    await tb.settle()
    tb.check_quiet()
