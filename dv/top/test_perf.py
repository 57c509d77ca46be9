# ============================================================================
# test_perf.py
# Measured performance against the stated targets
# ============================================================================

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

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
# Cycle accounting of the leaf-operation path
# ----------------------------------------------------------------------------

PROBE_CLASSES = ("operation entered", "install entered", "prefetch entered",
                 "operation waits for the other phase", "operation refused",
                 "behind an issued operation of its block",
                 "behind a parked operation of its block", "STARTs wait for the stash",
                 "no operation in the window", "other")
PROBE_KINDS = ("START", "STOP", "RESTART", "EXPIRE", "HARVEST")
PROBE_RESULTS = ("done", "parked", "retried")


def probe_read(bench):
    probe = bench.dut.u_perf_probe

    def words(handle, count):
        value = int(handle.value)
        return [(value >> (32 * index)) & 0xFFFF_FFFF for index in range(count)]

    return {"cycles": words(probe.cycles_q, len(PROBE_CLASSES)),
            "ops": words(probe.ops_q, 8 * 3),
            "replays": int(probe.replays_q.value),
            "stash_empty": int(probe.stash_empty_q.value),
            "window_full": int(probe.window_full_q.value),
            "harvest_slots": int(probe.harvest_slots_q.value),
            "harvest_empty": int(probe.harvest_empty_q.value),
            "handover_slots": int(probe.handover_slots_q.value),
            "handover_empty": int(probe.handover_empty_q.value),
            "occupancy": words(probe.occupancy_q, 5)}


async def run_probed(bench, traffic, **kwargs):
    """traffic.run with the probe counters read as its window opens and closes."""
    snapshots = []

    async def watch():
        edge = RisingEdge(bench.dut.clk)
        while traffic.window is None or traffic.window.start_cycle is None:
            await edge
        snapshots.append(probe_read(bench))
        while traffic.window.end_cycle is None:
            await edge
        snapshots.append(probe_read(bench))

    watcher = cocotb.start_soon(watch())
    window = await traffic.run(**kwargs)
    await watcher
    first, last = snapshots

    def delta(key):
        if isinstance(first[key], list):
            return [b - a for a, b in zip(first[key], last[key])]
        return last[key] - first[key]

    window.probe = {key: delta(key) for key in first}
    return window


def probe_report(bench, window):
    probe = window.probe
    total = sum(probe["cycles"])
    commands = window.commands
    condition(bench, f"cycles of the leaf-operation path, {total} in the window:")
    for name, count in zip(PROBE_CLASSES, probe["cycles"]):
        condition(bench, f"  {name:<42} {count:>6}  {count / commands:5.2f} per command")
    ops = probe["ops"]
    for kind, name in enumerate(PROBE_KINDS):
        counts = ops[3 * kind:3 * kind + 3]
        text = ", ".join(f"{count} {result}" for count, result in zip(counts, PROBE_RESULTS))
        condition(bench, f"  {name:<8} operations: {text}")
    condition(bench, f"  {probe['replays']} replays, stash empty in {probe['stash_empty']} "
                     f"cycles, window full to a waiting command in {probe['window_full']} cycles")
    condition(bench, f"  harvests reserved {probe['harvest_slots']} slots, "
                     f"{probe['harvest_empty']} found none, STOPs handed over "
                     f"{probe['handover_slots']} slots and returned {probe['handover_empty']} "
                     f"credits unused")
    shares = ", ".join(f"{count / total:.1f} {name}" for count, name in
                       zip(probe["occupancy"], ("waiting STARTs", "parked", "behind parked",
                                                "issued", "finished")))
    condition(bench, f"  mean window entries: {shares}")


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
        window = await run_probed(bench, traffic, warmup=300, measured=1500)
        throughput(bench, "command throughput, 90% hits", window, traffic, 4)
        probe_report(bench, window)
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
        window = await traffic.run(warmup=100, measured=TIMELY_COMMANDS, rate=32)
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
