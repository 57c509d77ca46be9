# ============================================================================
# test_perf.py
# Measured performance against the stated targets
# ============================================================================

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import UtmTest
from stimulus import HotBlocks, LiveTraffic
from utm_model import formats as fmt

CLOCK_MHZ = 384
LONG = 1_000_000_000
LONG_DURATIONS = (LONG, LONG + 1000)
TICK = 384

# Shares of RESTARTs and STOPs aimed at the hot blocks. Every STOP frees a
# slot there, so that STARTs can stay in resident blocks, and the cold
# RESTARTs bring the leaf-cache hit rate down to about 90%.
HOT_SHARES = (0.98, 1.0)

# Timeliness run: durations in ticks of its STARTs and RESTARTs, and the
# commands in its measured window
TIMELY_DURATIONS = (1, 8)
TIMELY_COMMANDS = 1500


# ----------------------------------------------------------------------------
# Reporting
# ----------------------------------------------------------------------------

def write_line(bench, line):
    bench.log.info(line)
    with open("perf.txt", "a") as report:
        report.write(line + "\n")


def record(bench, name, value, unit, target, met):
    """One measured figure against its target."""
    write_line(bench, f"PERF | {name:<40} | {value:>10.2f} {unit:<16} | "
                      f"target {target:<22} | {'met' if met else 'MISSED'}")


def condition(bench, text):
    """The conditions under which the figure above was measured."""
    write_line(bench, f"PERF |     {text}")


def memory_conditions(bench):
    memory = bench.memory
    return (f"memory {bench.read_latency}-cycle reads (longest seen {memory.max_read_latency}), "
            f"{bench.write_latency}-cycle write responses, {memory.reads_in_flight} reads in flight")


def throughput(bench, name, window, traffic, cycles_target):
    """A throughput figure with the status mix and hit rate it ran at."""
    met = window.per_command <= cycles_target
    rate = CLOCK_MHZ / cycles_target
    record(bench, name, window.per_command, "cycles/command",
           f"{cycles_target} cycles ({rate:.0f} M/s)", met)
    record(bench, "  rate at 384 MHz", CLOCK_MHZ / window.per_command, "M commands/s",
           f"{rate:.0f} M/s", met)
    condition(bench, f"{window.commands} commands answered in cycles {window.start_cycle} "
                     f"to {window.end_cycle}, after {window.first} warm-up commands")
    condition(bench, f"status mix: {window.status_mix()}")
    condition(bench, f"no command offered to a ready port in {window.starved} of "
                     f"{window.cycles} cycles")
    condition(bench, f"{window.fills:.3f} block reads per command, hit rate "
                     f"{100.0 * (1.0 - window.fills):.1f}%, a card held {traffic.held} cycles, "
                     f"{traffic.reaimed} hot cards aimed at any timer")
    condition(bench, memory_conditions(bench))


# ----------------------------------------------------------------------------
# Pop loop probe
# ----------------------------------------------------------------------------

OP_EXPIRE = 3
UPDATE_POP_BIT = 7
RESULT_PARKED = 1


class PopProbe:
    """Cycle of every step of each pop, read from the nets between units.

    A pop is followed from the root's decision through the window, the leaf
    cache and every level back to the root. Prefetch requests, their blocks
    and the EXPIREs that parked on a miss are counted too.
    """

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.levels = len(dut.upd_valid)
        self.update_bits = len(dut.upd) // self.levels
        self.op_bits = len(dut.order_lcache_op)
        self.pops = []
        self.prefetches = []
        self.running = True
        cocotb.start_soon(self._watch())

    def stop(self):
        self.running = False

    def _pop_at(self, upd_valid, upd, level):
        if not (upd_valid >> level) & 1:
            return False
        return (upd >> (level * self.update_bits + UPDATE_POP_BIT)) & 1

    async def _watch(self):
        dut = self.bench.dut
        root = dut.u_root
        edge = FallingEdge(dut.clk)
        current = None
        expire_in_cache = False
        while self.running:
            await edge
            if not int(dut.rst_n.value):
                current = None
                continue
            cycle = self.bench.cycle
            if int(root.pop_decide.value):
                current = {"decide": cycle, "parked": False}
                self.pops.append(current)
            if current is None:
                continue
            if "window" not in current and int(dut.root_order_expire_valid.value) \
                    and int(dut.order_root_expire_ready.value):
                current["window"] = cycle
            op_go = int(dut.order_lcache_op_valid.value) and int(dut.lcache_order_op_ready.value)
            if op_go and int(dut.order_lcache_op.value) >> (self.op_bits - 4) == OP_EXPIRE:
                current.setdefault("cache", cycle)
                expire_in_cache = True
            if expire_in_cache and int(dut.lcache_order_result_valid.value):
                result = (int(dut.lcache_order_result.value) >> (len(dut.lcache_order_result) - 6 - 2)) & 3
                current["parked"] = current["parked"] or result == RESULT_PARKED
                expire_in_cache = False
            upd_valid = int(dut.upd_valid.value)
            upd = int(dut.upd.value) if upd_valid else 0
            for level in range(self.levels - 1, -1, -1):
                name = f"level{level}"
                if name not in current and self._pop_at(upd_valid, upd, level):
                    current[name] = cycle
            if int(dut.root_lcache_prefetch_valid.value) \
                    and int(dut.lcache_root_prefetch_ready.value):
                self.prefetches.append((cycle, int(dut.root_lcache_prefetch_block.value)))

    def loops(self, hits_only=True):
        """Decision to decision of back-to-back pops, with the steps of each."""
        out = []
        for pop, following in zip(self.pops, self.pops[1:]):
            if hits_only and pop["parked"]:
                continue
            steps = dict(pop)
            steps["next"] = following["decide"]
            out.append(steps)
        return out


def median(values):
    ordered = sorted(values)
    return ordered[len(ordered) // 2] if ordered else 0


# ----------------------------------------------------------------------------
# Filling the heap
# ----------------------------------------------------------------------------

async def fill_to(bench, total, duration):
    """START timers until total are live, the same number for every owner."""
    owners = bench.geo.owners
    need = []
    for owner in range(owners):
        share = total // owners + (1 if owner < total % owners else 0)
        need.append(max(share - bench.model.owners[owner].live, 0))
    order = deque()
    while any(need):
        for owner in range(owners):
            if need[owner]:
                order.append(owner)
                need[owner] -= 1

    ports = list(range(bench.geo.ports))
    while order:
        for port in ports:
            if order and bench.streams.queued(port) < 4:
                bench.send(port, fmt.START, order.popleft(), 0, duration,
                           bench.random.getrandbits(12))
        await ClockCycles(bench.dut.clk, 1)
    await bench.drain(limit=400_000)
    bench.check(bench.model.live_count() == total,
                f"fill reached {bench.model.live_count()} live timers, wanted {total}")


async def start_latency(bench, samples, duration, gap=24):
    """Mean cycles from START handshake to response at a held fill.

    Every sample is followed by a STOP of a random live timer on another
    port, so the fill stays where it is and the STOP's miss does not hold up
    the next START's response.
    """
    model = bench.model
    stopping = set()
    total = 0
    lowest = highest = model.live_count()
    for index in range(samples):
        while True:
            victim = model.live.peekitem(bench.random.randrange(len(model.live)))[1]
            if victim.handle not in stopping:
                break
        cmd = bench.send(0, fmt.START, victim.owner, 0, duration, bench.random.getrandbits(12))
        key = (0, cmd.cookie)
        while key not in bench.answers:
            await RisingEdge(bench.dut.clk)
        rsp, accepted, answered = bench.answers.pop(key)
        bench.check(rsp.status == fmt.OK, f"START at fill answered {rsp.status}")
        total += answered - accepted
        live = model.live_count()
        lowest = min(lowest, live)
        highest = max(highest, live)
        bench.send(1 + index % (bench.geo.ports - 1), fmt.STOP, victim.owner, victim.handle)
        stopping.add(victim.handle)
        await ClockCycles(bench.dut.clk, gap)
    await bench.drain()
    return total / samples, lowest, highest


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

class PerfTest(UtmTest):
    watchdog_cycles = 3_000_000

    async def setup(self, bench, prescale=0, quota=64, ring_log2=6):
        await bench.bring_up(prescale=prescale, quota=quota, ring_log2=ring_log2)


@pyuvm.test()
class ThroughputHits(PerfTest):
    """40/30/30 mix, most STOPs and RESTARTs in the blocks of recent STARTs."""

    async def body(self, bench):
        await self.setup(bench)
        await fill_to(bench, 512, LONG)
        await bench.quiesce(consume=False)
        hot = HotBlocks(bench, bench.geo.cache_blocks)
        traffic = LiveTraffic(bench, LONG_DURATIONS, hot=hot, hot_shares=HOT_SHARES)
        window = await traffic.run(warmup=300, measured=1500)
        throughput(bench, "command throughput, 90% hits", window, traffic, 4)
        await bench.quiesce(consume=False, limit=600_000)


@pyuvm.test()
class FillAndBurst(PerfTest):
    """START latency at 10% and 95% fill, then the full heap due on one tick.

    Time is held while the heap fills, so every timer gets the same
    deadline and none is due before the burst is released.
    """

    async def body(self, bench):
        await self.setup(bench, prescale=0)
        geo = bench.geo
        duration = 20
        samples = 128

        await fill_to(bench, geo.slots * 10 // 100, duration)
        await bench.quiesce(consume=False)
        low, low_min, low_max = await start_latency(bench, samples, duration)
        await fill_to(bench, geo.slots * 95 // 100, duration)
        await bench.quiesce(consume=False)
        high, high_min, high_max = await start_latency(bench, samples, duration)
        record(bench, "start latency at 10% fill", low, "cycles", "reference", True)
        condition(bench, f"{samples} STARTs with {low_min} to {low_max} of {geo.slots} "
                         f"slots live, each followed by a STOP")
        record(bench, "start latency at 95% fill", high, "cycles",
               f"{1.25 * low:.1f} (1.25x)", high <= 1.25 * low)
        condition(bench, f"{samples} STARTs with {high_min} to {high_max} of {geo.slots} "
                         f"slots live, each followed by a STOP")

        count = min(4096, geo.slots)
        await fill_to(bench, count, duration)
        await bench.quiesce(consume=False)
        deadline = bench.model.earliest().dl_lo
        first = len(bench.model.expired_cycles)
        await bench.set_prescale(1)
        due = bench.time.cycle_reaching(deadline)
        await bench.quiesce(consume=False, limit=2_000_000)
        stamps = bench.model.expired_cycles[first:]
        bench.check(len(stamps) == count, f"{len(stamps)} of {count} events")
        per_event = (stamps[-1] - due) / count
        record(bench, f"expiry burst of {count} on one tick", per_event, "cycles/event",
               "32 cycles (12 M/s)", per_event <= 32.0)
        record(bench, "  rate at 384 MHz", CLOCK_MHZ / per_event, "M events/s",
               "12 M/s", per_event <= 32.0)
        condition(bench, f"{count} timers of {geo.owners} owners due at cycle {due}, first "
                         f"event {stamps[0] - due} and last {stamps[-1] - due} cycles later")
        condition(bench, memory_conditions(bench))
        await bench.consume_all()
        await bench.quiesce()


@pyuvm.test()
class RandomHandles(PerfTest):
    """40/30/30 mix on uniformly random live handles at full rate, then at
    half that load with short timers and a 1 us tick for event lateness."""

    async def body(self, bench):
        await self.setup(bench)
        await fill_to(bench, 1024, LONG)
        await bench.quiesce(consume=False)
        traffic = LiveTraffic(bench, LONG_DURATIONS)
        window = await traffic.run(warmup=150, measured=600)
        throughput(bench, "command throughput, random handles", window, traffic, 16)
        await bench.quiesce(consume=False, limit=600_000)

        await bench.set_prescale(TICK)
        events = []

        def lateness(owner, event, cycle):
            # Lateness is taken while the time base is running at TICK,
            # because a later hold of time shifts every tick after it.
            running = bench.time.known and bench.prescale == TICK
            late = cycle - bench.time.cycle_reaching(event.deadline) if running else None
            events.append((event.deadline, late))

        bench.event_listeners.append(lateness)
        traffic = LiveTraffic(bench, TIMELY_DURATIONS, guard_ticks=2)
        probe = PopProbe(bench)
        window = await traffic.run(warmup=100, measured=TIMELY_COMMANDS, rate=32)
        probe.stop()
        first_tick = bench.time.now_range(window.start_cycle)[1]
        last_tick = bench.time.now_range(window.end_cycle)[0]
        await bench.cycles(TIMELY_DURATIONS[1] * TICK)
        await bench.quiesce(limit=600_000)
        bench.event_listeners.remove(lateness)

        due = [late for deadline, late in events
               if fmt.serial_diff(deadline, first_tick) >= 0
               and fmt.serial_diff(last_tick, deadline) >= 0]
        unknown = sum(1 for late in due if late is None)
        late = sorted(value for value in due if value is not None)
        bench.check(late, "no event fell due in the timeliness window")
        within = sum(1 for value in late if value <= 2 * TICK)
        share = 100.0 * within / len(due)
        record(bench, "events within 2 ticks at half load", share, "percent", "99.9%",
               share >= 99.9)
        per_tick = len(due) / max(fmt.serial_diff(last_tick, first_tick), 1)
        condition(bench, f"{len(due)} events due in ticks {first_tick} to {last_tick} "
                         f"({per_tick:.1f} per tick, {unknown} written while time was "
                         f"held and counted late), "
                         f"median {late[len(late) // 2] / TICK:.2f} ticks late, "
                         f"99.9th percentile {late[len(late) * 999 // 1000] / TICK:.2f}, "
                         f"latest {late[-1] / TICK:.2f}")
        condition(bench, f"{window.commands} commands at one per {window.per_command:.1f} "
                         f"cycles (half load is one per 32), status mix: {window.status_mix()}")
        condition(bench, f"{window.fills:.3f} block reads per command, STARTs and RESTARTs "
                         f"of {TIMELY_DURATIONS[0]} to {TIMELY_DURATIONS[1]} ticks, "
                         f"PRESCALE {TICK}")
        condition(bench, memory_conditions(bench))
        hits = probe.loops()
        misses = [pop for pop in probe.loops(hits_only=False) if pop["parked"]]
        condition(bench, f"{len(probe.pops)} pops while traffic ran, {len(hits)} on resident "
                         f"blocks (median loop {median([p['next'] - p['decide'] for p in hits])} "
                         f"cycles), {len(misses)} missed (median loop "
                         f"{median([p['next'] - p['decide'] for p in misses])} cycles), "
                         f"{len(probe.prefetches)} prefetches")


@pyuvm.test()
class PopLoop(PerfTest):
    """Pops back to back on resident blocks: timers started with time held,
    one tick apart, then a tick every cycle, so the root stays due."""

    async def body(self, bench):
        await self.setup(bench, prescale=0)
        count = 24
        for duration in range(1, count + 1):
            await bench.expect(0, fmt.START, fmt.OK, 0, 0, duration * 2, duration)
        await bench.quiesce(consume=False)
        reads = bench.memory.counts["reads"]
        probe = PopProbe(bench)
        await bench.set_prescale(1)
        await bench.quiesce(consume=False)
        probe.stop()
        loops = probe.loops()
        bench.check(len(probe.pops) == count, f"{len(probe.pops)} pops for {count} timers")
        bench.check(len(loops) >= count // 2, f"only {len(loops)} pops hit the cache")
        loop = median([step["next"] - step["decide"] for step in loops])
        record(bench, "pop loop on a hit, decision to decision", loop, "cycles",
               "48 cycles (budget)", loop <= 48)
        names = [("decide", "window"), ("window", "cache")]
        levels = probe.levels
        names.append(("cache", f"level{levels - 1}"))
        names += [(f"level{l}", f"level{l - 1}") for l in range(levels - 1, 0, -1)]
        names.append(("level0", "next"))
        parts = ", ".join(f"{a} to {b} {median([s[b] - s[a] for s in loops])}" for a, b in names)
        condition(bench, f"median of {len(loops)} pops that hit, of {len(probe.pops)}: {parts}")
        condition(bench, f"{bench.memory.counts['reads'] - reads} block reads during the pops, "
                         f"{len(probe.prefetches)} prefetches, PRESCALE 1")
        await bench.consume_all()
        await bench.quiesce()
