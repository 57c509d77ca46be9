# ============================================================================
# test_models.py
# Protocol model counterexamples and expiry review cases
# ============================================================================

import logging
import os

from cocotb.triggers import ClockCycles, RisingEdge

import utm_coverage
import watchdog
from bench import SLVERR, Bench, size
from stimulus import start_many
from utm_model import formats as fmt

LONG = 1_000_000

# memory latency while command misses hold the miss registers
SLOW_READ = 1200


# ----------------------------------------------------------------------------
# Bench set-up and bookkeeping
# ----------------------------------------------------------------------------

class Probe:
    """Bench with the answers and events of the commands a case watches."""

    def __init__(self, dut, name, read_latency=200, write_latency=200):
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.bench = Bench(dut, seed=seed, read_latency=read_latency,
                           write_latency=write_latency)
        self.bench.log = logging.getLogger(f"cocotb.{name}")
        self.log = self.bench.log
        self.events = {}
        self.bench.event_listeners.append(self._event)

    def _event(self, owner, event, cycle):
        self.events.setdefault(event.handle, []).append((event, cycle))

    async def bring_up(self, prescale, timers):
        bench = self.bench
        await bench.bring_up(prescale=prescale, owners=[0, 1], quota=4096, ring_log2=12)
        if timers:
            await start_many(bench, timers, owner=0, duration=LONG)

    def send(self, port, opcode, timer=None, duration=0, owner=0):
        if timer is None:
            return self.bench.send(port, opcode, owner, 0, duration, 0x5A5)
        return self.bench.send(port, opcode, timer.owner, timer.handle, duration)

    async def answer(self, port, cmd, limit=100_000):
        """Response, acceptance cycle and response cycle of a sent command."""
        bench = self.bench
        key = (port, cmd.cookie)
        start = bench.cycle
        while key not in bench.answers:
            bench.check(bench.cycle - start < limit,
                        f"no response to {fmt.OPCODE_NAMES[cmd.opcode]} {cmd.handle:#010x} "
                        f"after {limit} cycles")
            await RisingEdge(bench.dut.clk)
        return bench.answers.pop(key)

    async def until(self, cycle):
        if cycle > self.bench.cycle:
            await ClockCycles(self.bench.dut.clk, cycle - self.bench.cycle)

    def blocks(self):
        """Live timers by leaf block, fenced ones left out."""
        result = {}
        for timer in self.bench.model.live.values():
            if not timer.frozen:
                result.setdefault(timer.slot // self.bench.geo.d, []).append(timer)
        return result

    def tick_cycle(self, deadline):
        return self.bench.time.cycle_reaching(deadline)

    def now(self, cycle=None):
        return self.bench.time.now_range(self.bench.cycle if cycle is None else cycle)

    async def quiet_tick(self, margin):
        """Wait until now surely holds one value for margin cycles."""
        bench = self.bench
        while True:
            lo, hi = self.now()
            later_lo, later_hi = self.now(bench.cycle + margin)
            if lo == hi == later_lo == later_hi:
                return lo
            await bench.cycles(4)

    async def set_deadlines(self, timers, ticks):
        """RESTART the timers to one deadline, ticks from now."""
        bench = self.bench
        for _ in range(4):
            await self.quiet_tick(64)
            sent = [(index % bench.geo.ports, self.send(index % bench.geo.ports, fmt.RESTART,
                                                         timer, ticks))
                    for index, timer in enumerate(timers)]
            for port, cmd in sent:
                rsp, _, _ = await self.answer(port, cmd)
                bench.check(rsp.status == fmt.OK, f"RESTART of {cmd.handle:#010x} answered "
                                                  f"{fmt.STATUS_NAMES.get(rsp.status)}")
            ends = {(timer.dl_lo, timer.dl_hi) for timer in timers}
            if len(ends) == 1 and timers[0].dl_lo == timers[0].dl_hi:
                return timers[0].dl_lo
        bench.fail("the deadlines of the case could not be placed on one tick")

    async def evict(self, blocks, spare=None, rounds=6):
        """Touch other blocks until none of the given blocks is cached."""
        bench = self.bench
        for _ in range(rounds):
            cached = bench.cached_lines()
            if not set(blocks) & set(cached):
                return
            others = [block for block in self.blocks() if block not in blocks
                      and (spare is None or block not in spare)]
            bench.random.shuffle(others)
            for index, block in enumerate(others[:3 * bench.geo.cache_blocks]):
                timer = self.blocks()[block][0]
                self.send(index % bench.geo.ports, fmt.RESTART, timer,
                          LONG + bench.random.randrange(1000))
            await bench.drain()
            await bench.cycles(2 * bench.write_latency + 64)
        bench.fail(f"blocks {sorted(set(blocks) & set(bench.cached_lines()))} still cached")

    def saturate(self, avoid, count=20, ports=None):
        """Cold RESTARTs of distinct blocks, enough to take every command miss register."""
        bench = self.bench
        ports = ports or list(range(1, bench.geo.ports)) or [0]
        cached = bench.cached_lines()
        blocks = self.blocks()
        chosen = [block for block in blocks if block not in avoid and block not in cached]
        bench.random.shuffle(chosen)
        chosen = chosen[:count]
        bench.check(len(chosen) >= 16, f"only {len(chosen)} cold blocks to load the miss registers")
        for index, block in enumerate(chosen):
            self.send(ports[index % len(ports)], fmt.RESTART, blocks[block][0],
                      LONG + bench.random.randrange(1000))
        return chosen

    def group(self, size, single=False):
        """size cold-capable blocks with live timers; the last is the highest."""
        blocks = self.blocks()
        choices = sorted(block for block, timers in blocks.items()
                         if len(timers) >= (1 if single else 2))
        self.bench.check(len(choices) >= size + 20, f"only {len(choices)} blocks hold timers")
        picked = sorted(self.bench.random.sample(choices[: len(choices) // 2], size - 1))
        picked.append(self.bench.random.choice(choices[len(choices) // 2:]))
        return picked

    async def stop_others(self, block, keep):
        """STOP every timer of the block but keep."""
        for timer in list(self.blocks()[block]):
            if timer is not keep:
                cmd = self.send(0, fmt.STOP, timer)
                rsp, _, _ = await self.answer(0, cmd)
                self.bench.check(rsp.status == fmt.OK, f"STOP of {timer.handle:#010x} answered "
                                                       f"{fmt.STATUS_NAMES.get(rsp.status)}")

    async def wait_end(self, timers, limit=200_000):
        bench = self.bench
        start = bench.cycle
        while any(timer.state == "live" for timer in timers):
            bench.check(bench.cycle - start < limit,
                        f"timers {[hex(t.handle) for t in timers if t.state == 'live']} "
                        f"still live after {limit} cycles")
            await bench.cycles(32)
            await bench.consume_all()

    def expired(self, timer):
        return [(event, cycle) for event, cycle in self.events.get(timer.handle, [])
                if event.status == fmt.EXPIRED]

    def once(self, timer, stop_status):
        """A timer under a STOP ends in exactly one way, as the STOP says."""
        bench = self.bench
        fired = self.expired(timer)
        if stop_status == fmt.OK:
            bench.check(timer.state == "stopped" and not fired,
                        f"{timer.handle:#010x}: STOP OK, timer {timer.state}, "
                        f"{len(fired)} EXPIRED events")
        else:
            bench.check(stop_status == fmt.STALE,
                        f"{timer.handle:#010x}: STOP answered {fmt.STATUS_NAMES.get(stop_status)}")
            bench.check(timer.state == "fired" and len(fired) == 1,
                        f"{timer.handle:#010x}: STOP STALE, timer {timer.state}, "
                        f"{len(fired)} EXPIRED events")

    async def close(self):
        bench = self.bench
        bench.memory.read_latency = 200
        await bench.drain()
        await bench.quiesce()
        utm_coverage.report(self.log)
        bench.finish()


def lateness_bound(bench):
    """Interface specification, section 5.3, with no backlog."""
    latency = max(bench.read_latency, bench.write_latency,
                  bench.memory.max_read_latency, bench.memory.max_write_latency)
    return 1024 + 4 * latency


# ----------------------------------------------------------------------------
# PM-17: STOP retried with the EXPIRE of its block right behind it
# ----------------------------------------------------------------------------

PM17_PRESCALE = 128
# every cycle around the tick, then coarse steps to where the EXPIRE comes
# first. CI keeps a STOP before, at and after the tick, each answered OK, and
# the first one answered STALE behind the EXPIRE.
PM17_OFFSETS = size([-8, -1, 8, 16], list(range(-8, 9)) + list(range(16, 97, 16)))


@watchdog.test(1_600_000)
async def StopRetryAtExpiry(dut):
    """PM-17: STOP of a cold due timer near its tick with every command miss register open."""
    probe = Probe(dut, "StopRetryAtExpiry")
    bench = probe.bench
    await probe.bring_up(PM17_PRESCALE, 480)
    outcomes = []
    margins = []
    for offset in PM17_OFFSETS:
        # two lower blocks of the same deadline take the held miss registers
        lower_a, lower_b, block = probe.group(3)
        blocks = probe.blocks()
        victim = blocks[block][0]
        due = [blocks[lower_a][0], blocks[lower_b][0], victim]
        deadline = await probe.set_deadlines(due, 24)
        await probe.evict([lower_a, lower_b, block])
        tick = probe.tick_cycle(deadline)
        lead = tick - (PM17_PRESCALE + 256 + 200)
        bench.check(bench.cycle < lead, f"offset {offset}: set-up ended {bench.cycle - lead} "
                                        f"cycles after the slow reads were due")
        margins.append(lead - bench.cycle)
        await probe.until(lead)
        bench.memory.read_latency = SLOW_READ
        probe.saturate([lower_a, lower_b, block])

        await probe.until(tick + offset - 1)
        cmd = probe.send(0, fmt.STOP, victim)
        rsp, accepted, answered = await probe.answer(0, cmd)
        bench.memory.read_latency = 200
        await probe.wait_end(due)
        probe.once(victim, rsp.status)
        outcomes.append((accepted - tick, fmt.STATUS_NAMES.get(rsp.status), answered - accepted))
        probe.log.info("PM-17 offset %d: %s", offset, outcomes[-1])
        await bench.drain()
    probe.log.info("PM-17 runs (acceptance minus tick, STOP status, response cycles): %s", outcomes)
    probe.log.info("PM-17 cycles to spare before the slow reads: %s", margins)
    await probe.close()


# ----------------------------------------------------------------------------
# PM-18: START of duration 0 in the cycle before a tick
# ----------------------------------------------------------------------------

# START aims in ticks from the root's deadline, swept cycle by cycle
PM18_FIRST = -3
PM18_LAST = 1
PM18_RETRIES = 6
PM18_RUNS = 24
# cycles from the RESTART that sets the root's deadline to that deadline,
# which is most of each run; CI keeps it well past a fill and the prefetch lead
PM18_LEAD = size(1000, 3000)


def full_block_timer(probe, used):
    """A live timer of a block with every slot live, so a START lands elsewhere."""
    d = probe.bench.geo.d
    for block, timers in sorted(probe.blocks().items()):
        if len(timers) == d and block not in used:
            return timers[0]
    return None


async def zero_duration_race(probe, prescale):
    """START of duration 0 at each cycle from PM18_FIRST to PM18_LAST ticks
    around the root's deadline.

    The tick is known to within a few cycles only, and the deadline may be
    fixed some cycles after acceptance, so the aim is corrected from the
    deadline that a run's event shows whenever it misses by more than two
    ticks.
    """
    bench = probe.bench
    await bench.set_prescale(prescale)
    seen = []
    waits = []
    used = set()
    correction = None
    aims = [-1 * prescale] + list(range(PM18_FIRST * prescale, PM18_LAST * prescale + 1))
    retries = 0
    while aims:
        aim = aims.pop(0)
        later = full_block_timer(probe, used)
        if later is None:
            # a small heap has no full block; the START may then share it
            later = sorted(bench.model.live.values(), key=lambda timer: timer.slot)[-1]
        used.add(later.slot // bench.geo.d)
        # the duration alternates in parity, because a port can accept on
        # every other cycle only, and then a fixed duration would keep the
        # START's distance from the root's deadline even
        cmd = probe.send(0, fmt.RESTART, later, PM18_LEAD // prescale + len(seen) % 2)
        rsp, _, _ = await probe.answer(0, cmd)
        bench.check(rsp.status == fmt.OK, f"RESTART answered {fmt.STATUS_NAMES.get(rsp.status)}")

        tick = probe.tick_cycle(later.dl_hi)
        await probe.until(tick + aim - (correction or 0) - 1)
        offered = bench.cycle
        cmd = probe.send(0, fmt.START, duration=0)
        rsp, accepted, _ = await probe.answer(0, cmd)
        waits.append(accepted - offered)
        bench.check(rsp.status == fmt.OK, f"START answered {fmt.STATUS_NAMES.get(rsp.status)}")
        early = bench.model.timers[rsp.handle]
        await probe.wait_end([later, early])

        first = probe.expired(early)[0]
        second = probe.expired(later)[0]
        distance = fmt.serial_diff(first[0].deadline, second[0].deadline)
        if distance < 0:
            bench.check(first[1] < second[1],
                        f"prescale {prescale}: event of deadline {first[0].deadline:#x} written at "
                        f"cycle {first[1]}, after the event of {second[0].deadline:#x} at {second[1]}")
        seen.append(distance)
        error = distance * prescale - aim
        if correction is None or abs(error) > 2 * prescale:
            # a deadline fixed later than the acceptance moves the aim
            correction = (correction or 0) + error
            if len(seen) < PM18_RUNS:
                aims.insert(0, aim)
        await bench.consume_all()

        # keep a small heap's fill for the next run
        if len(bench.model.live) < bench.geo.slots // 2:
            await start_many(bench, 1, owner=0, duration=LONG)

        # acceptance can slip a cycle, so the key cycle is tried again
        if not aims and -1 not in seen and retries < PM18_RETRIES and len(seen) < PM18_RUNS:
            aims.append(-prescale + retries % 3 - 1)
            retries += 1
    probe.log.info("PM-18 prescale %d: START deadline minus root deadline per run %s, "
                   "cycles from offer to acceptance %s", prescale, seen, waits)
    bench.check(-1 in seen, f"prescale {prescale}: no run put the START's deadline one tick "
                            f"before the root's ({seen})")


@watchdog.test(600_000)
async def ZeroDurationAtTick(dut):
    """PM-18: START of duration 0 around the tick to the root's deadline, PRESCALE 1 and 2."""
    probe = Probe(dut, "ZeroDurationAtTick")
    bench = probe.bench
    await probe.bring_up(16, 0)
    slots = bench.geo.slots
    await start_many(bench, min(240, slots - max(slots // 4, 4)), owner=0, duration=LONG)
    await zero_duration_race(probe, 1)
    await zero_duration_race(probe, 2)
    await bench.set_prescale(16)
    await probe.close()


# ----------------------------------------------------------------------------
# PM-19: RESTART that moves a cold block's only timer while it is popped
# ----------------------------------------------------------------------------

PM19_PRESCALE = 128
# CI keeps a RESTART before, at and after the tick, each answered OK, and the
# first one answered STALE behind the pop
PM19_OFFSETS = size([-4, -1, 4, 16], list(range(-4, 5)) + list(range(16, 97, 16)))


@watchdog.test(1_200_000)
async def RestartAtMissedPop(dut):
    """PM-19: RESTART of a cold block's only timer from T to T + 5 around the tick to T."""
    probe = Probe(dut, "RestartAtMissedPop")
    bench = probe.bench
    await probe.bring_up(PM19_PRESCALE, 480)
    outcomes = []
    margins = []
    for offset in PM19_OFFSETS:
        lower_a, lower_b, block = probe.group(3, single=True)
        blocks = probe.blocks()
        victim = blocks[block][0]
        await probe.stop_others(block, victim)
        due = [blocks[lower_a][0], blocks[lower_b][0], victim]
        deadline = await probe.set_deadlines(due, 24)
        await probe.evict([lower_a, lower_b, block])
        tick = probe.tick_cycle(deadline)
        lead = tick - (PM19_PRESCALE + 256 + 200)
        bench.check(bench.cycle < lead, f"offset {offset}: set-up ended {bench.cycle - lead} "
                                        f"cycles after the slow reads were due")
        margins.append(lead - bench.cycle)
        await probe.until(lead)
        bench.memory.read_latency = SLOW_READ
        probe.saturate([lower_a, lower_b, block])

        await probe.until(tick + offset - 1)
        _, expected_now = probe.now(tick + offset)
        duration = (deadline + 5 - expected_now) & fmt.MASK32
        cmd = probe.send(0, fmt.RESTART, victim, duration)
        rsp, accepted, _ = await probe.answer(0, cmd)
        bench.memory.read_latency = 200
        await probe.wait_end(due)
        fired = probe.expired(victim)
        bench.check(len(fired) == 1, f"offset {offset}: {len(fired)} EXPIRED events of the timer")
        moved = fmt.serial_diff(fired[0][0].deadline, deadline)
        if rsp.status == fmt.OK:
            bench.check(moved >= 4, f"offset {offset}: RESTART OK, event deadline "
                                    f"{fired[0][0].deadline:#x}, T {deadline:#x}")
        else:
            bench.check(rsp.status == fmt.STALE and moved == 0,
                        f"offset {offset}: RESTART {fmt.STATUS_NAMES.get(rsp.status)}, event "
                        f"deadline {fired[0][0].deadline:#x}, T {deadline:#x}")
        outcomes.append((accepted - tick, fmt.STATUS_NAMES.get(rsp.status), moved))
        probe.log.info("PM-19 offset %d: %s", offset, outcomes[-1])
        await bench.drain()
    probe.log.info("PM-19 runs (acceptance minus tick, RESTART status, event deadline minus T): %s",
                   outcomes)
    probe.log.info("PM-19 cycles to spare before the slow reads: %s", margins)
    bench.check(any(item[1] == "OK" for item in outcomes), "no RESTART took effect before the pop")
    await probe.close()


# ----------------------------------------------------------------------------
# R28: EXPIRE misses under command load, with next-deadline prefetches
# ----------------------------------------------------------------------------

R28_PRESCALE = 384
R28_TICKS = 16
# the rated miss throughput, then twice it
R28_RATES = (16, 8)


async def expiry_under_load(probe, rate):
    bench = probe.bench

    # two blocks due on each of R28_TICKS consecutive ticks
    blocks = probe.blocks()
    chosen = bench.random.sample(sorted(blocks), 2 * R28_TICKS)
    await probe.quiet_tick(96)
    first = probe.now()[1] + 24
    watched = []
    sent = []
    for index, block in enumerate(chosen):
        timer = blocks[block][0]
        port = index % bench.geo.ports
        ticks = (first + index // 2 - probe.now()[1]) & fmt.MASK32
        sent.append((port, probe.send(port, fmt.RESTART, timer, ticks)))
        watched.append(timer)
    for port, cmd in sent:
        rsp, _, _ = await probe.answer(port, cmd)
        bench.check(rsp.status == fmt.OK, f"RESTART answered {fmt.STATUS_NAMES.get(rsp.status)}")
    await probe.evict(chosen)
    bench.check(bench.cycle < probe.tick_cycle(first) - R28_PRESCALE - 256,
                "R28: set-up ended after the first prefetch horizon")

    # random-handle RESTARTs, one per rate cycles, until the last deadline
    end = probe.tick_cycle(max((timer.dl_hi for timer in watched),
                               key=lambda dl: (dl - first) & fmt.MASK32))
    spare = [block for block in sorted(probe.blocks()) if block not in chosen]
    ports = list(range(1, bench.geo.ports)) or [0]
    sent = 0
    next_send = bench.cycle
    while bench.cycle < end and any(timer.state == "live" for timer in watched):
        if bench.cycle >= next_send:
            # one port per handle, so that port order is the order of effect
            timers = probe.blocks().get(bench.random.choice(spare))
            port = ports[timers[0].slot % len(ports)] if timers else ports[0]
            if timers and bench.streams.queued(port) < 2:
                probe.send(port, fmt.RESTART, timers[0], LONG + bench.random.randrange(1000))
                sent += 1
                next_send += rate
        await bench.cycles(4)
        if bench.cycle % 512 < 4:
            await bench.consume_all()
    await probe.wait_end(watched)

    # bound of section 5.3, with the events due and unwritten at each tick
    written = []
    for timer in watched:
        events = probe.expired(timer)
        bench.check(len(events) == 1, f"{timer.handle:#010x}: {len(events)} EXPIRED events")
        event, cycle = events[0]
        written.append((probe.tick_cycle(event.deadline), cycle))
    latency = max(bench.read_latency, bench.write_latency,
                  bench.memory.max_read_latency, bench.memory.max_write_latency)
    late = []
    for due, cycle in written:
        backlog = sum(1 for other_due, other in written
                      if other_due <= due and other > due and (other_due, other) != (due, cycle))
        bound = 1024 + 4 * latency + (latency + 64) * backlog
        bench.check(cycle - due <= bound, f"R28: an event {cycle - due} cycles after its tick, "
                                          f"bound {bound} with {backlog} events due before it")
        late.append(cycle - due)
    late.sort()
    probe.log.info("R28: %d commands under load, one per %d cycles; event cycles after the due "
                   "tick: max %d, median %d, first %d, within 2 ticks %d of %d",
                   sent, rate, late[-1], late[len(late) // 2], written[0][1] - written[0][0],
                   sum(1 for value in late if value <= 2 * R28_PRESCALE), len(late))


@watchdog.test(1_200_000)
async def ExpiryUnderCommandMisses(dut):
    """R28: time from a due tick to its events while command misses take the shared registers."""
    probe = Probe(dut, "ExpiryUnderCommandMisses")
    await probe.bring_up(R28_PRESCALE, 800)
    for rate in R28_RATES:
        await expiry_under_load(probe, rate)
        await probe.bench.drain()
    await probe.close()


# ----------------------------------------------------------------------------
# R29: STOP of a block whose prefetch fill is in flight
# ----------------------------------------------------------------------------

R29_PRESCALE = 1024


@watchdog.test(600_000)
async def StopOfPrefetchedBlock(dut):
    """R29: a STOP on a block just prefetched completes within about one miss."""
    probe = Probe(dut, "StopOfPrefetchedBlock")
    bench = probe.bench
    await probe.bring_up(R29_PRESCALE, 320)
    results = []
    for _ in range(3):
        (block,) = probe.group(1)
        timers = probe.blocks()[block]
        due, other = timers[0], timers[1]
        deadline = await probe.set_deadlines([due], 6)
        await probe.evict([block])
        mark = bench.cycle
        tick = probe.tick_cycle(deadline)
        while bench.leaf_reads.get(block, -1) < mark:
            bench.check(bench.cycle < tick, f"block {block} was not prefetched before its "
                                            f"deadline tick, so the case cannot run")
            await RisingEdge(dut.clk)
        read = bench.leaf_reads[block]
        cmd = probe.send(0, fmt.STOP, other)
        rsp, accepted, answered = await probe.answer(0, cmd)
        bench.check(rsp.status == fmt.OK, f"STOP of a live LONG timer answered "
                                          f"{fmt.STATUS_NAMES.get(rsp.status)}")
        took = answered - accepted
        bound = bench.read_latency + 200
        results.append((tick - read, took))
        bench.check(took <= bound, f"STOP of prefetched block {block} answered {took} cycles "
                                   f"after acceptance, bound {bound}; the tick was {tick - accepted} "
                                   f"cycles away")
        await probe.wait_end([due])
    probe.log.info("R29 runs (prefetch read before tick, STOP response cycles): %s", results)
    await probe.close()


# ----------------------------------------------------------------------------
# R30: EXPIRE parked on a fill that returns SLVERR
# ----------------------------------------------------------------------------

R30_PRESCALE = 256


@watchdog.test(600_000)
async def ExpireFillError(dut):
    """R30: a fenced block under a parked EXPIRE does not hold up later deadlines."""
    probe = Probe(dut, "ExpireFillError")
    bench = probe.bench
    await probe.bring_up(R30_PRESCALE, 320)
    (block, later_block) = probe.group(2)
    victim = probe.blocks()[block][0]
    later = probe.blocks()[later_block][0]
    deadline = await probe.set_deadlines([victim], 12)
    cmd = probe.send(0, fmt.RESTART, later, (deadline + 2 - probe.now()[1]) & fmt.MASK32)
    await probe.answer(0, cmd)
    await probe.evict([block, later_block])

    # the first read of the block answers SLVERR 600 cycles late, past the pop at T
    rule = bench.inject_block("read", block, SLVERR)
    rule.delay = 400
    await probe.wait_end([later])
    event, cycle = probe.expired(later)[0]
    late = cycle - probe.tick_cycle(event.deadline)
    bound = lateness_bound(bench)
    bench.check(rule.hits, "the block was never read, so no fill error was given")
    bench.check(bench.model.fence(block) is not None, f"block {block} not fenced after SLVERR")
    bench.check(not probe.expired(victim), "EXPIRED event of a timer in the fenced block")
    bench.check(late <= bound, f"event of the later deadline {late} cycles after its tick, "
                               f"bound {bound}")
    probe.log.info("R30: fill error at cycle %d, pop of T at tick cycle %d, later event %d cycles "
                   "after its tick", rule.hits[0][1], probe.tick_cycle(deadline), late)

    # fence clear delivers the frozen timers as LOST
    await bench.fence_clear(block)
    frozen = [timer for timer in bench.model.frozen.values() if timer.state == "live"]
    bench.check(victim in frozen, "the timer of the fenced block is not frozen")
    await probe.wait_end(frozen, limit=100_000)
    bench.check(victim.state == "lost", f"timer of the fenced block ended {victim.state}")
    await probe.close()
