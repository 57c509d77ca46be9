# ============================================================================
# test_perf.py
# Measured performance against the stated targets
# ============================================================================

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import UtmTest
from group_probe import GroupProbe
from stimulus import LiveTraffic, ReadLog, SteeredTraffic, fill_to
from utm_model import formats as fmt

CLOCK_MHZ = 384
LONG = 1_000_000_000
LONG_DURATIONS = (LONG, LONG + 1000)
TICK = 384

# Block reads per leaf operation that the hit-rate run steers to
MISS_SHARE = 0.10

# Timeliness run: durations in ticks of its STARTs and RESTARTs, long
# timers at the start of each round, commands measured per round and in
# all, and the events that the 99.9% figure needs
TIMELY_DURATIONS = (1, 8)
TIMELY_POOL = 1536
TIMELY_ROUND = 1600
TIMELY_COMMANDS = 9600
TIMELY_EVENTS = 4000


# ----------------------------------------------------------------------------
# Reporting
# ----------------------------------------------------------------------------

def write_line(bench, line):
    bench.log.info(line)
    with open("perf.txt", "a") as report:
        report.write(line + "\n")


STATES = {True: "met", False: "MISSED", None: "off condition"}


def record(bench, name, value, unit, target, met):
    """One measured figure against its target. A figure taken outside the
    conditions of its target is recorded with met None."""
    write_line(bench, f"PERF | {name:<40} | {value:>10.2f} {unit:<16} | "
                      f"target {target:<22} | {STATES[met]}")


def condition(bench, text):
    """The conditions under which the figure above was measured."""
    write_line(bench, f"PERF |     {text}")


def memory_conditions(bench):
    memory = bench.memory
    return (f"memory {bench.read_latency}-cycle reads (longest seen {memory.max_read_latency}), "
            f"{bench.write_latency}-cycle write responses, {memory.reads_in_flight} reads in flight")


LEAF_STATUSES = (fmt.OK, fmt.STALE, fmt.NOT_OWNER, fmt.FENCED)


def leaf_operations(window):
    """Commands of the window that reached their leaf entry: every STOP and
    RESTART answered with a leaf status, and every START answered OK, whose
    leaf write follows its response."""
    return sum(count for (opcode, status), count in window.statuses.items()
               if status in LEAF_STATUSES and (opcode != fmt.START or status == fmt.OK))


def hit_rate(window):
    """Leaf-cache hits in percent, seen from the ports. Every block read of
    the window counts as a miss, those of slot harvests included."""
    operations = leaf_operations(window)
    reads = window.end_reads - window.start_reads
    return 100.0 * (1.0 - reads / operations) if operations else 0.0


def throughput(bench, name, window, traffic, cycles_target, in_condition=True):
    """A throughput figure with the status mix and hit rate it ran at.
    Returns whether it met its target, or None outside its conditions."""
    met = window.per_command <= cycles_target if in_condition else None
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
    reads = window.end_reads - window.start_reads
    operations = leaf_operations(window)
    condition(bench, f"hit rate {hit_rate(window):.1f}%: {reads} block reads against "
                     f"{operations} leaf operations of commands, a card held {traffic.held} "
                     f"cycles, {traffic.reaimed} hot cards aimed again, "
                     f"{traffic.replaced} held cards replaced by a START")
    condition(bench, memory_conditions(bench))
    return met


# ----------------------------------------------------------------------------
# Pop loop probe
# ----------------------------------------------------------------------------

OP_EXPIRE = 3
UPDATE_POP_BIT = 7
RESULT_PARKED = 1


def window_bits(bench):
    """Width of a window entry number, from the width of a leaf operation:
    handover, kind (4), entry, replay, slot, generation (12), owner (6),
    deadline (32), tag (12), gate (1) and gate entry (6)."""
    return len(bench.dut.order_lcache_op) - 75 - bench.geo.slot_bits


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
        # the handover bit leads the operation, so fields count from below it
        self.op_bits = len(dut.order_lcache_op) - 1
        self.win_bits = window_bits(bench)
        self.pops = []
        self.prefetches = []
        self.expires = []
        self.overlapped = 0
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
        in_cache = {}
        result_bits = len(dut.lcache_order_result)
        while self.running:
            await edge
            if not int(dut.rst_n.value):
                current = None
                in_cache.clear()
                continue
            cycle = self.bench.cycle
            if int(root.pop_raise.value):
                if int(root.pop_count_q.value):
                    self.overlapped += 1
                current = {"decide": cycle, "parked": False}
                self.pops.append(current)
            if int(dut.root_lcache_prefetch_valid.value) \
                    and int(dut.lcache_root_prefetch_ready.value):
                self.prefetches.append((cycle, int(dut.root_lcache_prefetch_block.value)))

            # first result of every EXPIRE, replays aside
            op_go = int(dut.order_lcache_op_valid.value) and int(dut.lcache_order_op_ready.value)
            if op_go:
                op = int(dut.order_lcache_op.value)
                replay = (op >> (self.op_bits - 5 - self.win_bits)) & 1
                if (op >> (self.op_bits - 4)) & 0xF == OP_EXPIRE and not replay:
                    win = (op >> (self.op_bits - 4 - self.win_bits)) & ((1 << self.win_bits) - 1)
                    in_cache[win] = current
                    if current is not None:
                        current.setdefault("cache", cycle)
            if int(dut.lcache_order_result_valid.value):
                value = int(dut.lcache_order_result.value)
                pop = in_cache.pop(value >> (result_bits - self.win_bits), False)
                if pop is not False:
                    parked = (value >> (result_bits - self.win_bits - 2)) & 3 == RESULT_PARKED
                    self.expires.append(parked)
                    if pop is not None:
                        pop["parked"] = pop["parked"] or parked

            if current is None:
                continue
            if "window" not in current and int(dut.root_order_expire_valid.value) \
                    and int(dut.order_root_expire_ready.value):
                current["window"] = cycle
            upd_valid = int(dut.upd_valid.value)
            upd = int(dut.upd.value) if upd_valid else 0
            for level in range(self.levels - 1, -1, -1):
                name = f"level{level}"
                if name not in current and self._pop_at(upd_valid, upd, level):
                    current[name] = cycle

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


class LeafProbe:
    """Prefetches, their fills and installs, evictions and the operations
    that reach the leaf cache, each with its cycle and block."""

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.block_bits = bench.geo.slot_bits - bench.geo.d_bits
        # the handover bit leads the operation, so fields count from below it
        self.op_bits = len(dut.order_lcache_op) - 1
        self.sent = []
        self.opened = []
        self.installed = []
        self.evicted = []
        self.ops = []
        self.near = []
        self.running = True
        cocotb.start_soon(self._watch())

    def stop(self):
        self.running = False

    def _near_blocks(self, cycle, ticks):
        """Blocks with a live timer due within ticks of now, by the model."""
        bench = self.bench
        _, now_hi = bench.time.now_range(cycle)
        blocks = set()
        for timer in bench.model.live.values():
            if fmt.serial_diff(timer.dl_lo, now_hi) > ticks:
                break
            blocks.add(timer.slot >> bench.geo.d_bits)
        return blocks

    def _block(self, value):
        shift = self.op_bits - 4 - window_bits(self.bench) - 1 - self.block_bits
        return (value >> shift) & ((1 << self.block_bits) - 1)

    async def _watch(self):
        dut = self.bench.dut
        cache = dut.u_lcache
        edge = FallingEdge(dut.clk)
        while self.running:
            await edge
            if not int(dut.rst_n.value):
                continue
            cycle = self.bench.cycle
            if int(dut.root_lcache_prefetch_valid.value) \
                    and int(dut.lcache_root_prefetch_ready.value):
                block = int(dut.root_lcache_prefetch_block.value)
                self.sent.append((cycle, block))
                self.near.append(block in self._near_blocks(cycle, 3))
            if int(dut.order_lcache_op_valid.value) and int(dut.lcache_order_op_ready.value):
                op = int(dut.order_lcache_op.value)
                self.ops.append((cycle, (op >> (self.op_bits - 4)) & 0xF, self._block(op)))
            if not int(cache.s0_valid_q.value):
                continue
            block = self._block(int(cache.s0_op_q.value))
            if int(cache.s0_open_prefetch.value):
                self.opened.append((cycle, block))
            if int(cache.s0_is_install.value):
                if int(cache.mshr_stage_prefetch.value):
                    self.installed.append((cycle, block))
                if int(cache.s0_victim_valid_q.value):
                    self.evicted.append((cycle, int(cache.s0_victim_block_q.value)))

    def evicted_before_expire(self):
        """Prefetched installs evicted before any EXPIRE of their block."""
        found = []
        for cycle, block in self.installed:
            expire = next((c for c, kind, b in self.ops
                           if c > cycle and kind == OP_EXPIRE and b == block), None)
            gone = next((c for c, b in self.evicted if c > cycle and b == block), None)
            if gone is not None and (expire is None or gone < expire):
                found.append((block, cycle, gone))
        return found


def median(values):
    ordered = sorted(values)
    return ordered[len(ordered) // 2] if ordered else 0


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
# Start latency at a held fill
# ----------------------------------------------------------------------------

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

    def require(self, bench, met, message):
        """Fail a missed target or condition once its figures are recorded.
        The model's and bench's own checks go first, so that a disagreement
        is not reported as a missed target."""
        if not met:
            bench.finish()
            bench.fail(message)


@pyuvm.test()
class ThroughputHits(PerfTest):
    """40/30/30 mix, most STOPs and RESTARTs in the blocks of recent STARTs."""

    async def body(self, bench):
        await self.setup(bench)
        await fill_to(bench, 512, LONG)
        await bench.quiesce(consume=False)
        traffic = SteeredTraffic(bench, LONG_DURATIONS, MISS_SHARE)
        window = await run_probed(bench, traffic, warmup=300, measured=1500)
        traffic.resident.close()
        rate = hit_rate(window)
        aim = 100.0 * (1.0 - MISS_SHARE)
        steered = abs(rate - aim) <= 1.0
        met = throughput(bench, "command throughput, 90% hits", window, traffic, 4, steered)
        record(bench, "  hit rate of the window", rate, "%", f"{aim:.0f}% within one point",
               steered)
        condition(bench, f"{traffic.cold} RESTARTs and {traffic.cold_reaimed} held cards aimed "
                         f"at any live timer, {traffic.widened} held cards aimed at any held "
                         f"block, {traffic.deferred} held cards put back under the deck, "
                         f"to hold the hit rate")
        probe_report(bench, window)
        await bench.quiesce(consume=False, limit=600_000)
        self.require(bench, steered, f"hit rate {rate:.1f}% is more than one point from "
                                     f"{aim:.0f}%, so the figure is not the target's")
        self.require(bench, met, f"{window.per_command:.2f} cycles per command at 90% hits, "
                                 f"target 4")


@pyuvm.test()
class StartLatency(PerfTest):
    """START latency at 10% and 95% fill, with time held."""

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
        met = high <= 1.25 * low
        record(bench, "start latency at 95% fill", high, "cycles",
               f"{1.25 * low:.1f} (1.25x)", met)
        condition(bench, f"{samples} STARTs with {high_min} to {high_max} of {geo.slots} "
                         f"slots live, each followed by a STOP")
        await bench.quiesce(consume=False)
        self.require(bench, met, f"start latency {high:.2f} cycles at 95% fill against "
                                 f"{low:.2f} at 10%, target at most 1.25 times")


@pyuvm.test()
class FillAndBurst(PerfTest):
    """The full heap due on one tick.

    Time is held while the heap fills, so every timer gets the same
    deadline and none is due before the burst is released.
    """

    async def body(self, bench):
        await self.setup(bench, prescale=0)
        geo = bench.geo
        duration = 20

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
        met = per_event <= 32.0
        record(bench, f"expiry burst of {count} on one tick", per_event, "cycles/event",
               "32 cycles (12 M/s)", met)
        record(bench, "  rate at 384 MHz", CLOCK_MHZ / per_event, "M events/s",
               "12 M/s", met)
        condition(bench, f"{count} timers of {geo.owners} owners due at cycle {due}, first "
                         f"event {stamps[0] - due} and last {stamps[-1] - due} cycles later")
        condition(bench, memory_conditions(bench))
        await bench.consume_all()
        await bench.quiesce()
        self.require(bench, met, f"burst drained at {per_event:.2f} cycles per event, "
                                 f"target 32")


@pyuvm.test()
class RandomHandles(PerfTest):
    """40/30/30 mix on uniformly random live handles at full rate."""

    async def body(self, bench):
        await self.setup(bench)
        await fill_to(bench, 1024, LONG)
        await bench.quiesce(consume=False)
        traffic = LiveTraffic(bench, LONG_DURATIONS)
        window = await traffic.run(warmup=150, measured=600)
        met = throughput(bench, "command throughput, random handles", window, traffic, 16)
        await bench.quiesce(consume=False, limit=600_000)
        self.require(bench, met, f"{window.per_command:.2f} cycles per command on random "
                                 f"handles, target 16")


# ----------------------------------------------------------------------------
# Expiry timeliness at half load
# ----------------------------------------------------------------------------

def expiry_reads(bench, log, first_events, due_of):
    """Sort each (deadline, block) of the events by what its EXPIRE found:
    the block read after the deadline (missed), a read still in flight at
    the deadline, or the block read earlier and not again (on chip)."""
    counts = {"missed": 0, "in flight": 0, "on chip": 0}
    for (deadline, block), cycle in first_events.items():
        due = due_of[deadline]
        read = log.latest_before(block, cycle)
        if read is None or (read[1] is not None and read[1] <= due):
            counts["on chip"] += 1
        elif read[0] >= due:
            counts["missed"] += 1
        else:
            counts["in flight"] += 1
    return counts


async def refill(bench, pool):
    """START long timers, spread over the owners with quota left, until
    pool timers are live that cannot fall due in the run."""
    geo = bench.geo
    model = bench.model
    _, now = bench.time.now_range(bench.cycle)
    long_live = sum(1 for timer in model.live.values()
                    if fmt.serial_diff(timer.dl_lo, now) > LONG // 2)
    need = pool - long_live
    owner = 0
    while need > 0:
        for port in range(geo.ports):
            if need and bench.streams.queued(port) < 4:
                for _ in range(geo.owners):
                    owner = (owner + 1) % geo.owners
                    if model.quota_count(owner) + 8 < model.owners[owner].quota:
                        break
                bench.send(port, fmt.START, owner, 0, LONG, bench.random.getrandbits(12))
                need -= 1
        await ClockCycles(bench.dut.clk, 1)
    await bench.drain(limit=400_000)


async def consume_every(bench, cycles, running):
    """Consume every ring each cycles while running[0] holds."""
    while running[0]:
        await bench.cycles(cycles)
        await bench.consume_all()


@pyuvm.test()
class Timeliness(PerfTest):
    """Events within 2 ticks at half the random-handle load, over rounds
    that each start from a pool of long timers, until enough events have
    fallen due inside the measured windows."""

    watchdog_cycles = 4_000_000

    async def body(self, bench):
        await self.setup(bench)
        await bench.set_prescale(TICK)
        events = []

        def seen(owner, event, cycle):
            # Lateness is taken while the time base is running at TICK,
            # because a later hold of time shifts every tick after it.
            if event.status != fmt.EXPIRED:
                return
            running = bench.time.known and bench.prescale == TICK
            due = bench.time.cycle_reaching(event.deadline) if running else None
            events.append((event, cycle, due))

        bench.event_listeners.append(seen)
        log = ReadLog(bench)
        probe = GroupProbe(bench)
        running = [True]
        consumer = cocotb.start_soon(consume_every(bench, 2048, running))
        windows = []
        measured = 0
        sent = 0
        while measured < TIMELY_EVENTS and sent < TIMELY_COMMANDS:
            await refill(bench, TIMELY_POOL)
            traffic = LiveTraffic(bench, TIMELY_DURATIONS, guard_ticks=2)
            window = await traffic.run(warmup=100, measured=TIMELY_ROUND, rate=32)
            sent += window.commands
            first_tick = bench.time.now_range(window.start_cycle)[1]
            last_tick = bench.time.now_range(window.end_cycle)[0]
            windows.append((window, traffic, first_tick, last_tick))
            measured = sum(1 for event, _, _ in events
                           if any(fmt.serial_diff(event.deadline, first) >= 0
                                  and fmt.serial_diff(last, event.deadline) >= 0
                                  for _, _, first, last in windows))
            bench.log.info("round %d: %d commands, %d events measured so far", len(windows),
                           window.commands, measured)
        await bench.cycles(TIMELY_DURATIONS[1] * TICK)
        running[0] = False
        await consumer
        await bench.quiesce(limit=600_000)
        bench.event_listeners.remove(seen)
        probe.stop()
        log.close()

        def measured(deadline):
            return any(fmt.serial_diff(deadline, first) >= 0
                       and fmt.serial_diff(last, deadline) >= 0
                       for _, _, first, last in windows)

        # events whose deadline lies in a measured window
        due = [(event, cycle, reach) for event, cycle, reach in events
               if measured(event.deadline)]
        unknown = sum(1 for _, _, reach in due if reach is None)
        late = sorted(cycle - reach for _, cycle, reach in due if reach is not None)
        bench.check(len(due) >= TIMELY_EVENTS,
                    f"{len(due)} events fell due in {sent} measured commands, fewer than the "
                    f"{TIMELY_EVENTS} that a 99.9% figure needs")
        within = sum(1 for value in late if value <= 2 * TICK)
        share = 100.0 * within / len(due)
        met = share >= 99.9
        record(bench, "events within 2 ticks at half load", share, "percent", "99.9%", met)
        for name, value in (("median", late[len(late) // 2]),
                            ("99.9th percentile", late[min(len(late) * 999 // 1000, len(late) - 1)]),
                            ("latest", late[-1])):
            record(bench, f"  {name} lateness", value / TICK, "ticks", "2 ticks (99.9%)",
                   value <= 2 * TICK)

        # groups: blocks and time from the deadline to the last event
        first_events = {}
        groups = {}
        due_of = {}
        for event, cycle, reach in due:
            if reach is None:
                continue
            block = fmt.handle_slot(event.handle) >> bench.geo.d_bits
            first_events.setdefault((event.deadline, block), cycle)
            group = groups.setdefault(event.deadline, [set(), reach, cycle])
            group[0].add(block)
            group[2] = max(group[2], cycle)
            due_of[event.deadline] = reach
        sizes = sorted(len(blocks) for blocks, _, _ in groups.values())
        spans = sorted(last - reach for _, reach, last in groups.values())
        found = expiry_reads(bench, log, first_events, due_of)
        ticks = sum(fmt.serial_diff(last, first) + 1 for _, _, first, last in windows)
        condition(bench, f"{within} of {len(due)} events due in {len(windows)} windows of "
                         f"{ticks} ticks in all within 2 ticks ({len(due) / ticks:.1f} events per "
                         f"tick, {unknown} written while time was held and counted late)")
        condition(bench, f"{len(groups)} deadlines with events: largest group {sizes[-1]} "
                         f"blocks, median {median(sizes)}, {sum(1 for n in sizes if n >= 13)} of "
                         f"13 or more and {sum(1 for n in sizes if n > 16)} of more than 16")
        condition(bench, f"deadline to last event of a group: median {median(spans)} cycles, "
                         f"99th percentile {spans[min(len(spans) * 99 // 100, len(spans) - 1)]}, "
                         f"longest {spans[-1]}")
        condition(bench, f"EXPIREs by block and deadline, from the memory port: "
                         f"{found['missed']} read after the deadline (missed), "
                         f"{found['in flight']} with a read in flight at the deadline, "
                         f"{found['on chip']} read earlier and not again")
        kinds = probe.counts([expire for expire in probe.expires if measured(expire.deadline)])
        condition(bench, f"EXPIREs at the leaf cache, from the nets between units: "
                         f"{kinds['held']} joined a held fill, {kinds['in flight']} waited on "
                         f"a read in flight, {kinds['missed']} missed, {kinds['on chip']} found "
                         f"their line ({kinds['no result']} without a result)")
        commands = sum(window.commands for window, _, _, _ in windows)
        cycles = sum(window.cycles for window, _, _, _ in windows)
        reads = sum(window.end_reads - window.start_reads for window, _, _, _ in windows)
        replaced = sum(traffic.replaced for _, traffic, _, _ in windows)
        mix = "; ".join(window.status_mix() for window, _, _, _ in windows[:1])
        condition(bench, f"{commands} commands at one per {cycles / commands:.1f} cycles (half "
                         f"load is one per 32), {reads / commands:.3f} block reads per command, "
                         f"{replaced} held cards replaced by a START, first window's mix: {mix}")
        condition(bench, f"rounds from {TIMELY_POOL} long timers, {TIMELY_ROUND} measured "
                         f"commands each after 100 warm-up commands, STARTs and RESTARTs of "
                         f"{TIMELY_DURATIONS[0]} to {TIMELY_DURATIONS[1]} ticks, PRESCALE {TICK}, "
                         f"seed {bench.seed}")
        condition(bench, memory_conditions(bench))
        self.require(bench, met, f"{share:.2f}% of {len(due)} events within 2 ticks, "
                                 f"target 99.9%")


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


# ----------------------------------------------------------------------------
# Prefetch at the top level
# ----------------------------------------------------------------------------

def block_of(bench, handle):
    return fmt.handle_slot(handle) >> bench.geo.d_bits


def check_prefetch_targets(bench, probe, events, answers):
    """Every prefetched block held a live timer due within three ticks when
    it was sent, or one of its timers fired or was stopped or restarted
    within four ticks of it, since the levels lag the leaf."""
    touched = {}
    for owner, event, cycle in events:
        touched.setdefault(block_of(bench, event.handle), []).append(cycle)
    for cycle, handle in answers:
        touched.setdefault(block_of(bench, handle), []).append(cycle)
    for (cycle, block), near in zip(probe.sent, probe.near):
        recent = any(abs(c - cycle) <= 4 * TICK for c in touched.get(block, []))
        bench.check(near or recent, f"prefetch of block {block} at cycle {cycle} with no timer "
                                    f"of the block due, fired or changed near that time")


async def half_load(bench, commands):
    """The timeliness traffic of RandomHandles, with events recorded."""
    await fill_to(bench, 1024, LONG)
    await bench.quiesce(consume=False)
    await bench.set_prescale(TICK)
    events = []
    answers = []
    bench.event_listeners.append(lambda owner, event, cycle: events.append((owner, event, cycle)))

    def answered(port, cmd, rsp, accepted, cycle):
        if cmd.opcode in (fmt.STOP, fmt.RESTART):
            answers.append((cycle, cmd.handle))

    bench.response_listeners.append(answered)
    traffic = LiveTraffic(bench, TIMELY_DURATIONS, guard_ticks=2)
    probe = LeafProbe(bench)
    await traffic.run(warmup=50, measured=commands, rate=32)
    await bench.cycles(TIMELY_DURATIONS[1] * TICK)
    await bench.quiesce(limit=600_000)
    probe.stop()
    bench.response_listeners.remove(answered)
    return probe, events, answers


@pyuvm.test()
class PrefetchHalfLoad(PerfTest):
    """Prefetch in a four-line cache at half the random-handle load: every
    event checked by the model, and every prefetch aimed at a block whose
    timers fire near that time."""

    async def body(self, bench):
        await self.setup(bench)
        probe, events, answers = await half_load(bench, 400)
        bench.check(len(probe.sent) > 20, f"only {len(probe.sent)} prefetches")
        check_prefetch_targets(bench, probe, events, answers)
        expires = [(c, b) for c, kind, b in probe.ops if kind == OP_EXPIRE]
        prefetched = {b for _, b in probe.sent}
        covered = sum(1 for _, b in expires if b in prefetched)
        bench.log.info("%d prefetches, %d fills opened, %d installed, %d of %d EXPIREs on "
                       "prefetched blocks, %d prefetched lines evicted before their EXPIRE",
                       len(probe.sent), len(probe.opened), len(probe.installed), covered,
                       len(expires), len(probe.evicted_before_expire()))


@pyuvm.test()
class PrefetchEvicted(PerfTest):
    """Prefetched lines evicted by command fills before their EXPIRE: the
    EXPIRE misses, refills and still fires every timer on time and in order."""

    async def body(self, bench):
        await self.setup(bench)
        probe, events, _ = await half_load(bench, 300)
        lost = probe.evicted_before_expire()
        bench.check(lost, "no prefetched line was evicted before its EXPIRE")
        fired = {block_of(bench, event.handle) for _, event, _ in events}
        bench.check(all(block in fired for block, _, _ in lost),
                    "an evicted prefetched block never fired")
        bench.log.info("%d prefetched lines evicted before their EXPIRE", len(lost))


@pyuvm.test()
class PrefetchRace(PerfTest):
    """Operations on a block whose prefetch is under way: before the fill
    returns, as it is installed and after it, with STOP, RESTART and a
    timer of the block due at the same time."""

    async def body(self, bench):
        await self.setup(bench)
        await fill_to(bench, 1024, LONG)
        await bench.quiesce(consume=False)
        await bench.set_prescale(TICK)
        probe = LeafProbe(bench)
        raced = 0
        for index, delay in enumerate((0, 3, 20, 90, 180, 200, 215, 240, 400)):
            # two timers of one block: one made due soon, one the operation's target
            by_block = {}
            _, now_hi = bench.time.now_range(bench.cycle)
            for timer in bench.model.live.values():
                if timer.dl_lo != timer.dl_hi or timer.pending \
                        or fmt.serial_diff(timer.dl_lo, now_hi) < 1000:
                    continue
                by_block.setdefault(block_of(bench, timer.handle), []).append(timer)
            pairs = [timers for timers in by_block.values() if len(timers) >= 2]
            first, second = bench.random.choice(pairs)[:2]
            block = block_of(bench, first.handle)
            await bench.expect(0, fmt.RESTART, fmt.OK, first.owner, first.handle, 4)

            # push the block out of the cache
            # one timer in each of eight other blocks
            others = {}
            for timer in bench.model.live.values():
                other = block_of(bench, timer.handle)
                if other != block and other not in others and not timer.pending \
                        and fmt.serial_diff(timer.dl_lo, now_hi) >= 1000:
                    others[other] = timer
            others = bench.random.sample(list(others.values()), 8)
            for port, timer in enumerate(others):
                bench.send(1 + port % (bench.geo.ports - 1), fmt.RESTART, timer.owner,
                           timer.handle, LONG)
            await bench.drain()

            mark = len(probe.sent)
            for _ in range(6 * TICK):
                if any(b == block for _, b in probe.sent[mark:]):
                    break
                await RisingEdge(bench.dut.clk)
            sent = [c for c, b in probe.sent[mark:] if b == block]
            bench.check(sent, f"block {block} was not prefetched before its timer was due")
            await bench.cycles(delay)
            opcode = (fmt.STOP, fmt.RESTART)[index % 2]
            start = bench.cycle
            if opcode == fmt.STOP:
                await bench.call(0, fmt.STOP, second.owner, second.handle)
            else:
                await bench.call(0, fmt.RESTART, second.owner, second.handle, 2 + index % 2)
            fill = [c for c, b in probe.opened if b == block and c >= sent[0]]
            op = [c for c, kind, b in probe.ops
                  if b == block and c >= start and kind in (0, 1, 2)]
            if fill and op and op[0] - fill[0] <= bench.read_latency + 16:
                raced += 1
            bench.log.info("block %d: prefetch at %s, fill opened at %s, %s at %s", block,
                           sent[:2], fill[:2], fmt.OPCODE_NAMES[opcode], op[:2])
            await bench.quiesce(limit=100_000)
        probe.stop()
        bench.check(raced >= 3, f"only {raced} operations met a prefetch fill in flight")
        bench.log.info("%d of 9 operations met a prefetch fill in flight", raced)
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# Cost of an owner flush
# ----------------------------------------------------------------------------

class OtherOwners(LiveTraffic):
    """The random-handle traffic with some owners left out."""

    def __init__(self, bench, durations, left_out):
        super().__init__(bench, durations)
        self.owners = [owner for owner in range(bench.geo.owners) if owner not in left_out]

    def _eligible(self, timer, port):
        return timer.owner in self.owners and super()._eligible(timer, port)

    def _send(self, port, card):
        if card[0] != fmt.START:
            return super()._send(port, card)
        bench = self.bench
        owner = self.random.choice(self.owners)
        cmd = bench.send(port, fmt.START, owner, 0, self.random.randint(*self.durations),
                         self.random.getrandbits(12))
        self.sent[(port, cmd.cookie)] = None
        return True


async def fill_owners(bench, counts, duration):
    """START timers until each owner in counts has that many live."""
    need = {owner: max(count - bench.model.owners[owner].live, 0)
            for owner, count in counts.items()}
    order = deque()
    while any(need.values()):
        for owner in need:
            if need[owner]:
                order.append(owner)
                need[owner] -= 1
    while order:
        for port in range(bench.geo.ports):
            if order and bench.streams.queued(port) < 4:
                bench.send(port, fmt.START, order.popleft(), 0, duration,
                           bench.random.getrandbits(12))
        await ClockCycles(bench.dut.clk, 1)
    await bench.drain(limit=400_000)
    for owner, count in counts.items():
        live = bench.model.owners[owner].live
        bench.check(live == count, f"owner {owner} holds {live} live timers, wanted {count}")


async def start_flush(bench, owner, after):
    """Disable and flush one owner; events of the owner after the flush
    are collected in after."""
    mask = bench.model.owners[owner].port_mask
    await bench.owner_write(owner, fmt.OWN_CTRL, mask << 8, expect=True)
    bench.event_listeners.append(
        lambda source, event, cycle: after.append(cycle) if source == owner else None)
    bench.check(await bench.sweep(0x100 | owner), f"flush of owner {owner} refused")
    return bench.cycle


async def flushed_clean(bench, owner, after, done):
    late = [cycle for cycle in after if cycle > done]
    bench.check(not late, f"{len(late)} events of owner {owner} after its flush")
    count = await bench.owner_read(owner, fmt.OWN_COUNT)
    bench.check(count == 0, f"owner {owner} COUNT {count} after its flush")
    bench.check(bench.model.owners[owner].live == 0,
                f"model keeps {bench.model.owners[owner].live} timers of owner {owner}")


@pyuvm.test()
class FlushCost(PerfTest):
    """Random-handle throughput of the other owners without and during a
    flush, then the length of a flush over a full heap with time held."""

    async def body(self, bench):
        await self.setup(bench)
        geo = bench.geo
        full_owner, busy_owner = 0, 1
        await bench.setup_owner(full_owner, quota=geo.slots, ring_log2=(geo.slots - 1).bit_length())
        await bench.setup_owner(busy_owner, quota=512, ring_log2=9)
        others = [owner for owner in range(geo.owners) if owner not in (full_owner, busy_owner)]

        # traffic alone
        counts = {owner: 12 for owner in others}
        counts[busy_owner] = len(others) * 12 // 3
        await fill_owners(bench, counts, LONG)
        await bench.settle(300_000, 64, False)
        left_out = (full_owner, busy_owner)
        first = OtherOwners(bench, LONG_DURATIONS, left_out)
        alone = await first.run(warmup=150, measured=400)
        await bench.settle(300_000, 64, False)

        # traffic beside a flush
        live = bench.model.live_count()
        share = bench.model.owners[busy_owner].live
        after = []
        traffic = OtherOwners(bench, LONG_DURATIONS, left_out)
        flush_start = await start_flush(bench, busy_owner, after)
        beside = await traffic.run(warmup=150, measured=400)
        status = await bench.read_ok(fmt.REG_SWEEP_STATUS)
        running = bool(status & 1)
        await bench.wait_sweep()
        flush_done = bench.cycle
        await bench.quiesce(consume=False, limit=600_000)
        await flushed_clean(bench, busy_owner, after, flush_done)

        throughput(bench, "command throughput, random handles", alone, first, 16)
        record(bench, "  same, beside an owner flush", beside.per_command, "cycles/command",
               "reference", True)
        record(bench, "  ratio beside a flush to alone", beside.per_command / alone.per_command,
               "x", "reference", True)
        condition(bench, f"{live} timers live, {share} of them of the flushed owner, "
                         f"{len(others)} other owners send the traffic")
        condition(bench, f"flush written at cycle {flush_start}, window of {beside.commands} "
                         f"commands in cycles {beside.start_cycle} to {beside.end_cycle}, "
                         f"flush {'still running' if running else 'done'} at its close, "
                         f"idle seen at cycle {flush_done}")
        condition(bench, f"status mix beside the flush: {beside.status_mix()}, "
                         f"{beside.fills:.3f} block reads per command")

        # full heap
        counts = {owner: bench.model.owners[owner].live for owner in others}
        counts[full_owner] = geo.slots - sum(counts.values())
        await fill_owners(bench, counts, LONG)
        await bench.settle(300_000, 64, False)
        blocks = {timer.slot >> geo.d_bits for timer in bench.model.live.values()}
        bench.check(len(blocks) == geo.slots >> geo.d_bits,
                    f"timers in {len(blocks)} of {geo.slots >> geo.d_bits} blocks")
        owned = counts[full_owner]
        reads = bench.memory.counts["reads"]
        after = []
        start = await start_flush(bench, full_owner, after)
        polls = 0
        while True:
            issued = bench.cycle
            status = await bench.read_ok(fmt.REG_SWEEP_STATUS)
            polls += 1
            if not status & 1:
                break
            bench.check(bench.cycle - start < 1_000_000, "flush busy after 1,000,000 cycles")
        answered = bench.cycle
        await bench.wait_sweep()
        reads = bench.memory.counts["reads"] - reads
        await bench.quiesce(consume=False, limit=600_000)
        await flushed_clean(bench, full_owner, after, answered)

        record(bench, "owner flush over a full heap", issued - start, "cycles", "reference",
               True)
        condition(bench, f"{geo.slots} timers in {len(blocks)} blocks, {owned} of the flushed "
                         f"owner, time held, from the SWEEP_CTRL write response to the "
                         f"SWEEP_STATUS read that found busy clear ({polls} reads back to "
                         f"back, the last answered {answered - issued} cycles after it was "
                         f"issued)")
        condition(bench, f"{reads} block reads during the flush, "
                         f"{bench.model.live_count()} timers live after it")
        condition(bench, memory_conditions(bench))
