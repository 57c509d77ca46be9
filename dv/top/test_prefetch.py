# ============================================================================
# test_prefetch.py
# Next-group prefetch, held fills and kept lines
# ============================================================================

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from bench import OKAY, RING_REGION, RING_SPAN, SLVERR, size
from env import UtmTest
from group_probe import GroupProbe
from stimulus import Mix, Traffic, fill_to, start_many
from test_expiry import (by_block, errors_on, fillers_for, hold, pick_blocks, push_out,
                         record_events, report, set_deadline, settle_lost, wait_ended)
from utm_model import formats as fmt

LONG = 1_000_000
TICK = 384

# A held group costs the descent (about 45 cycles), an install of about 3
# cycles per block and the markers (about 30 cycles), 110 to 150 cycles in
# all at the measurement build. Its events leave before its last marker
# returns, so the last one is checked at the top of that range.
HELD_GROUP_BOUND = 150

# Cycles in which the leaf cache must be seen to refuse an offered EXPIRE
# before the back-pressure case counts as having held the event path
HELD_OFF_LEAST = 256


# ----------------------------------------------------------------------------
# Command load with a bounded number of misses
# ----------------------------------------------------------------------------

class SteadyLoad:
    """Every port kept full of RESTARTs to long deadlines. Most go to the
    timers of a few hot blocks, each timer always through the same port,
    and at most cold_limit at a time go to timers of other blocks, which
    miss.

    Bounding the misses bounds the MSHRs that commands hold, so that the
    case shows what the group's holds do, not how commands take them.
    """

    def __init__(self, bench, hot, avoid, cold_limit):
        self.bench = bench
        geo = bench.geo
        blocks = by_block(bench)
        self.hot = [timer for block in hot for timer in blocks.get(block, [])]
        skip = set(hot) | set(avoid)
        self.cold = [timer for block, timers in blocks.items() if block not in skip
                     for timer in timers]
        self.cold_limit = cold_limit
        self.ports = list(range(geo.ports))
        self.flight = {}
        self.sent = set()
        self.answered = 0
        self.misses = 0
        self.stopped = False
        bench.response_listeners.append(self._answered)
        self.task = cocotb.start_soon(self._run())

    def _answered(self, port, cmd, rsp, accepted, cycle):
        key = (port, cmd.cookie)
        if key in self.sent:
            self.sent.discard(key)
            self.flight.pop(key, None)
            self.answered += 1

    def _duration(self):
        return LONG + self.bench.random.randrange(1000)

    async def _run(self):
        bench = self.bench
        edge = RisingEdge(bench.dut.clk)
        turn = 0
        while not self.stopped:
            await edge
            for port in self.ports:
                if bench.streams.queued(port) >= 4:
                    continue
                busy = set(self.flight.values())
                if len(self.flight) < self.cold_limit and self.cold:
                    timer = bench.random.choice(self.cold)
                    if timer.state == "live" and timer.handle not in busy:
                        cmd = bench.send(port, fmt.RESTART, timer.owner, timer.handle,
                                         self._duration())
                        self.flight[(port, cmd.cookie)] = timer.handle
                        self.sent.add((port, cmd.cookie))
                        self.misses += 1
                        continue
                mine = [timer for index, timer in enumerate(self.hot)
                        if index % len(self.ports) == port]
                if mine:
                    timer = mine[turn % len(mine)]
                    cmd = bench.send(port, fmt.RESTART, timer.owner, timer.handle,
                                     self._duration())
                    self.sent.add((port, cmd.cookie))
            turn += 1

    async def stop(self):
        self.stopped = True
        await self.task
        await self.bench.drain()
        self.bench.response_listeners.remove(self._answered)


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

async def due_group(bench, count, per_block, pool, extra=3):
    """count blocks with per_block timers due at T, pushed out of the cache
    with time held, and extra blocks of several timers kept apart for the
    hot load. Returns the group's blocks and timers, the hot blocks and T."""
    geo = bench.geo
    await fill_to(bench, pool, LONG)
    blocks = by_block(bench)
    chosen = pick_blocks(bench, blocks, count + extra, per_block)
    bench.check(len(chosen) == count + extra,
                f"only {len(chosen)} blocks hold {per_block} timers, {count + extra} wanted")
    hot, group = chosen[:extra], chosen[extra:]
    bench.random.shuffle(group)
    now = await hold(bench)
    deadline = (now + 6) & fmt.MASK32
    timers = []
    touched = {}
    for index, block in enumerate(group):
        for timer in blocks[block][:per_block]:
            timers.append(timer)
            await set_deadline(bench, timer, deadline, index % geo.ports)
        touched[block] = bench.cycle
    resident = await push_out(bench, group, fillers_for(bench, blocks, chosen), touched)
    bench.check(not resident, f"blocks {sorted(resident)} still held in the cache")
    return group, timers, hot, deadline


def last_events(bench, events, deadline):
    """Cycle of the last event of deadline in each block."""
    last = {}
    for event, cycle in events:
        if event.deadline == deadline:
            block = fmt.handle_slot(event.handle) >> bench.geo.d_bits
            last[block] = max(last.get(block, 0), cycle)
    return last


class PrefetchTest(UtmTest):
    watchdog_cycles = 1_500_000


# ----------------------------------------------------------------------------
# A held tick under command load
# ----------------------------------------------------------------------------

@pyuvm.test()
class HeldTick(PrefetchTest):
    """Eleven blocks due on one tick, none in the cache, with every port
    kept full of commands that hold a few MSHRs. Each block is read once,
    before its deadline, its EXPIRE finds the data on chip, and the group
    ends within the budget of a held group."""

    blocks = 11

    async def body(self, bench):
        await bench.bring_up(prescale=0, quota=64, ring_log2=6)
        group, timers, hot, deadline = await due_group(bench, self.blocks, 1,
                                                       size(200, 1024), extra=2)
        events = record_events(bench)
        probe = GroupProbe(bench)
        # two hot blocks and three misses at a time hold at most five MSHRs
        load = SteadyLoad(bench, hot, group, cold_limit=3)
        mark = bench.cycle
        await bench.set_prescale(TICK)
        due = bench.time.cycle_reaching(deadline)
        await wait_ended(bench, timers, 40 * TICK, "timers of the group")
        await load.stop()
        probe.stop()

        last = last_events(bench, events, deadline)
        end = max(last.values())
        expires = [expire for expire in probe.of_deadline(deadline) if expire.block in group]
        kinds = probe.counts(expires)
        reads = {block: probe.reads(block, mark, end) for block in group}
        early = sorted(block for block in group
                       if len(reads[block]) == 1 and reads[block][0][0] < due)
        report(bench, f"HeldTick: {len(group)} blocks due at cycle {due}, {len(early)} read "
                      f"once before it, reads per block {[len(reads[b]) for b in group]}, "
                      f"EXPIREs {kinds}, last event {end - due} cycles after the deadline "
                      f"(bound {HELD_GROUP_BOUND}), {load.answered} commands answered "
                      f"meanwhile, {load.misses} of them aimed at cold blocks")

        bench.check(len(last) == len(group),
                    f"events of {len(last)} blocks of the group's {len(group)}")
        for block in group:
            starts = [read[0] for read in reads[block]]
            bench.check(len(starts) == 1 and starts[0] < due,
                        f"block {block}: reads started at {starts} between cycle {mark} and "
                        f"the group's last event at {end}, expected one before the deadline "
                        f"at cycle {due}")
        bench.check(len(expires) >= len(group) and kinds["held"] + kinds["on chip"] == len(expires),
                    f"EXPIREs of the group: {kinds}, each expected to find its fill held or "
                    f"its line on chip")
        bench.check(end - due <= HELD_GROUP_BOUND,
                    f"last event of the group written {end - due} cycles after its deadline, "
                    f"bound {HELD_GROUP_BOUND}")
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# A prefetch behind a failing writeback, then a fence clear
# ----------------------------------------------------------------------------

def release_write(bench, address):
    """Answer the open writeback of address now, and every later write
    response at its own latency. Returns whether that write was open."""
    memory = bench.memory
    queue = list(memory.b_queue)
    target = next((burst for burst in queue if burst.addr == address), None)
    if target is None:
        return False
    previous = 0
    behind = False
    for burst in queue:
        if burst is target:
            burst.due = memory.cycle + 4
            behind = True
        elif behind:
            burst.due = burst.data_cycle + memory.write_latency
        burst.due = max(burst.due, previous)
        previous = burst.due
    return True


@pyuvm.test()
class PrefetchBehindFailedWriteback(PrefetchTest):
    """A dirty block holding one timer due soon is evicted, and its
    writeback answers SLVERR only after the prefetch of the block has been
    asked for and waits behind it. The timer ends once, as a LOST event,
    the fenced block is not read, and after the block is zeroed its fence
    clear delivers nothing more."""

    async def body(self, bench):
        await errors_on(bench, owners=[0, 1], quota=128, ring_log2=7, prescale=0)
        geo = bench.geo
        for owner in (0, 1):
            await start_many(bench, size(48, 128), owner, LONG, spread=1000)
        blocks = by_block(bench)
        block = pick_blocks(bench, blocks, 1, 2)[0]
        timer, others = blocks[block][0], blocks[block][1:]
        now = await hold(bench)
        deadline = (now + 3) & fmt.MASK32
        for other in others:
            await bench.expect(0, fmt.STOP, fmt.OK, other.owner, other.handle)
        await set_deadline(bench, timer, deadline)
        endings = []
        bench.event_listeners.append(
            lambda owner, event, cycle: endings.append((event.status, cycle))
            if event.handle == timer.handle else None)

        # evict the block with its writeback held open
        address = bench.block_address(block)
        rule = bench.memory.inject("write", SLVERR, address, address + geo.block_bytes,
                                   delay=100_000)
        fillers = fillers_for(bench, blocks, [block])
        for _ in range(12):
            if rule.hits:
                break
            for index, other in enumerate(fillers):
                victim = next((item for item in blocks[other] if item.state == "live"), None)
                if victim is not None:
                    bench.send(index % geo.ports, fmt.RESTART, victim.owner, victim.handle,
                               LONG + bench.random.randrange(1000))
            await bench.drain()
            await bench.cycles(64)
        bench.check(rule.hits, f"block {block} was never written back")
        written = rule.hits[0][1]

        # time runs, and the walk asks for the block while its write is open
        probe = GroupProbe(bench)
        await bench.set_prescale(TICK)
        due = bench.time.cycle_reaching(deadline)
        asked = None
        while asked is None and bench.cycle < due - 16:
            asked = next((cycle for cycle, item, _ in probe.prefetches
                          if item == block and cycle > written), None)
            await RisingEdge(bench.dut.clk)
        await bench.cycles(32)
        released = bench.cycle
        bench.check(release_write(bench, address),
                    f"the writeback of block {block} was answered before it was released")
        bench.check(asked is not None,
                    f"no prefetch of block {block} was asked for between its writeback at cycle "
                    f"{written} and cycle {due - 16}, before its deadline at {due}")
        await settle_lost(bench)
        await bench.cycles(4 * TICK)
        fenced = bench.model.fence(block)
        bench.check(fenced is not None, f"block {block} not fenced after its writeback error")
        await bench.expect(0, fmt.STOP, fmt.FENCED, timer.owner, timer.handle)
        await bench.quiesce()

        # zeroed by software, then cleared
        cleared = bench.cycle
        bench.zero_block(block)
        bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.cycles(2 * TICK)
        await bench.quiesce()
        probe.stop()

        reads = probe.reads(block, released, cleared)
        report(bench, f"PrefetchBehindFailedWriteback: block {block} written back at cycle "
                      f"{written}, prefetch asked at {asked}, write answered SLVERR from "
                      f"{released}, deadline at {due}, reads while fenced {reads}, events of "
                      f"the timer {endings}")
        bench.check(not reads, f"block {block} read at {[read[0] for read in reads]} while "
                               f"fenced, before its fence clear at cycle {cleared}")
        lost = [cycle for status, cycle in endings if status == fmt.LOST]
        bench.check(len(endings) == 1 and len(lost) == 1,
                    f"events of timer {timer.handle:#x}: {endings}, expected one LOST event")


# ----------------------------------------------------------------------------
# Event path back-pressured under a group of misses
# ----------------------------------------------------------------------------

@pyuvm.test()
class GroupEventBackpressure(PrefetchTest):
    """Blocks with several timers due on one tick, none in the cache, with
    event write responses held back and commands missing on other blocks.
    An EXPIRE that waits for event room keeps its block: no block of the
    group is read again between its EXPIRE's arrival and its events."""

    async def body(self, bench):
        await bench.bring_up(prescale=0, quota=64, ring_log2=6)
        count = size(10, 12)
        per_block = 7
        group, timers, hot, deadline = await due_group(bench, count, per_block,
                                                       size(320, 1024))
        events = record_events(bench)
        probe = GroupProbe(bench)
        stall = bench.memory.inject("write", OKAY, RING_REGION, RING_REGION + 64 * RING_SPAN,
                                    count=None, delay=1500)
        load = SteadyLoad(bench, hot, group, cold_limit=8)
        await bench.set_prescale(TICK)
        due = bench.time.cycle_reaching(deadline)
        await wait_ended(bench, timers, 60 * TICK, "timers of the group")
        await load.stop()
        waits = probe.held_off
        bench.memory.clear_errors()
        probe.stop()

        last = last_events(bench, events, deadline)
        again = {}
        for block in group:
            arrivals = [expire.arrived for expire in probe.of_deadline(deadline)
                        if expire.block == block]
            if not arrivals or block not in last:
                continue
            reads = probe.reads(block, min(arrivals), last[block])
            if len(reads) > 1:
                again[block] = [read[0] for read in reads]
        kinds = probe.counts([expire for expire in probe.of_deadline(deadline)
                              if expire.block in group])
        report(bench, f"GroupEventBackpressure: {count} blocks of {per_block} timers due at "
                      f"cycle {due}, "
                      f"{len(stall.hits)} event writes answered late, EXPIRE held off for event "
                      f"room in {waits} cycles, EXPIREs {kinds}, last event "
                      f"{max(last.values()) - due} cycles after the deadline, blocks read again "
                      f"{again}, {load.answered} commands, {load.misses} aimed at cold blocks")
        bench.check(len(last) == count, f"events of {len(last)} blocks of the group's {count}")
        bench.check(waits >= HELD_OFF_LEAST,
                    f"EXPIREs offered and not taken in {waits} cycles, fewer than "
                    f"{HELD_OFF_LEAST}, so the event path was not seen back-pressured")
        bench.check(not again, f"blocks read more than once while their EXPIRE waited: {again}")
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# Random short timers around the next group
# ----------------------------------------------------------------------------

@pyuvm.test()
class RandomNextGroups(PrefetchTest):
    """Random commands whose timers fall due within a few ticks of 384
    cycles, so that groups of several blocks form on most ticks and STOPs
    and RESTARTs meet blocks whose prefetch for the next group is under way.
    The model checks order, exactly one end of every timer and the leaf."""

    async def body(self, bench):
        owners = list(range(min(len(bench.dut.irq_event), 8)))
        await bench.bring_up(prescale=0, owners=owners, quota=48, ring_log2=6)
        for owner in owners:
            await start_many(bench, size(96, 256) // len(owners), owner, LONG, spread=1000)
        probe = GroupProbe(bench)
        bench.memory.jitter = 40
        bench.memory.inject("write", OKAY, RING_REGION, RING_REGION + 64 * RING_SPAN,
                            count=None, rate=0.2, delay=200)
        await bench.set_prescale(TICK)
        mix = Mix(start=0.35, stop=0.2, restart=0.45, stale=0.04,
                  foreign=0.04 if len(owners) > 1 else 0.0, durations=(1, 4), short=0.0)
        await Traffic(bench, mix, owners=owners).run(size(300, 2000), rate=6)
        await bench.drain()
        await bench.cycles(5 * TICK)
        await bench.quiesce(limit=600_000)
        bench.memory.clear_errors()
        probe.stop()
        kinds = probe.counts(probe.expires)
        stats = bench.model.stats
        report(bench, f"RandomNextGroups: {stats['events']} events, largest lateness "
                      f"{stats['late_max']} cycles, {len(probe.prefetches)} prefetches, "
                      f"EXPIREs {kinds}, {bench.memory.counts['reads']} block reads")
        bench.check(stats["events"] > 0, "no event fired")
        await bench.quiesce()
