# ============================================================================
# test_perf.py
# Measured performance against the stated targets
# ============================================================================

import os

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import UtmTest
from stimulus import Mix, Traffic, start_many
from utm_model import formats as fmt

CLOCK_MHZ = 384
LONG = 1_000_000_000


def record(bench, name, value, unit, target, met):
    """One result line for the README, also kept in perf.txt of the run."""
    line = f"PERF | {name:<40} | {value:>10.2f} {unit:<16} | target {target:<22} | {'met' if met else 'MISSED'}"
    bench.log.info(line)
    with open("perf.txt", "a") as report:
        report.write(line + "\n")


async def fill(bench, count, owners, duration=LONG):
    """START count timers spread over the owners."""
    per_owner = -(-count // len(owners))
    left = count
    for owner in owners:
        take = min(per_owner, left)
        if take:
            await start_many(bench, take, owner, duration)
        left -= take


async def measure_mix(bench, commands, hot_blocks=None):
    """Run a 40/30/30 RESTART/START/STOP mix at full rate."""
    mix = Mix(start=0.3, stop=0.3, restart=0.4, durations=(LONG, LONG + 1000), short=0.0)
    traffic = Traffic(bench, mix, owners=list(range(bench.geo.owners)), depth=4,
                      consume_every=1 << 30)
    if hot_blocks is not None:
        traffic.chooser = hot_blocks
    reads = bench.memory.counts["reads"]
    answered = bench.streams.answered
    start = bench.cycle
    await traffic.run(commands)
    await bench.drain()
    cycles = bench.cycle - start
    done = bench.streams.answered - answered
    fills = bench.memory.counts["reads"] - reads
    return cycles / done, fills / done


class HotSet:
    """Picks STOP and RESTART handles from a few blocks most of the time."""

    def __init__(self, bench, blocks, hit=0.9):
        self.bench = bench
        self.count = blocks
        self.hit = hit
        self.blocks = []

    def __call__(self, traffic):
        if traffic.random.random() >= self.hit:
            return None
        live = self._candidates()
        if not live:
            return None
        return traffic.random.choice(live)

    def _candidates(self):
        bench = self.bench
        d = bench.geo.d
        model = bench.model
        found = []
        keep = []
        for block in self.blocks:
            timers = [model.timers.get(model.slot_handle.get(block * d + offset))
                      for offset in range(d)]
            timers = [timer for timer in timers if timer is not None and timer.state == "live"]
            if timers:
                keep.append(block)
                found.extend(timers)
        self.blocks = keep
        while len(self.blocks) < self.count and model.live:
            timer = model.live.peekitem(bench.random.randrange(len(model.live)))[1]
            block = timer.slot // d
            if block not in self.blocks:
                self.blocks.append(block)
                found.append(timer)
        return found


class PerfTest(UtmTest):
    watchdog_cycles = 3_000_000

    async def setup(self, bench, prescale=0, quota=64, ring_log2=6):
        await bench.bring_up(prescale=prescale, quota=quota, ring_log2=ring_log2)


@pyuvm.test()
class ThroughputHits(PerfTest):
    """40/30/30 mix with most handles in cached blocks."""

    async def body(self, bench):
        await self.setup(bench)
        await fill(bench, 512, list(range(bench.geo.owners)))
        await bench.quiesce(consume=False)
        hot = HotSet(bench, bench.geo.cache_blocks - 1)
        await measure_mix(bench, 400, hot)
        per_command, fills = await measure_mix(bench, 2000, hot)
        record(bench, "command throughput, 90% hits", per_command, "cycles/command",
               "4 cycles (96 M/s)", per_command <= 4.0)
        record(bench, "  fills per command", fills, "fills/command", "about 0.1", True)
        record(bench, "  rate at 384 MHz", CLOCK_MHZ / per_command, "M commands/s",
               "96 M/s", per_command <= 4.0)
        await bench.quiesce(consume=False, limit=600_000)


@pyuvm.test()
class ThroughputMisses(PerfTest):
    """40/30/30 mix on uniformly random handles."""

    async def body(self, bench):
        await self.setup(bench)
        await fill(bench, 1024, list(range(bench.geo.owners)))
        await bench.quiesce(consume=False)
        per_command, fills = await measure_mix(bench, 800)
        record(bench, "command throughput, random handles", per_command, "cycles/command",
               "16 cycles (24 M/s)", per_command <= 16.0)
        record(bench, "  fills per command", fills, "fills/command", "about 0.7", True)
        await bench.quiesce(consume=False, limit=600_000)


@pyuvm.test()
class StartLatency(PerfTest):
    """Mean START latency at 10% and 95% fill."""

    async def latency(self, bench, samples=64):
        total = 0
        owners = bench.geo.owners
        for index in range(samples):
            owner = index % owners
            port = index % bench.geo.ports
            cmd = bench.send(port, fmt.START, owner, 0, LONG)
            key = (port, cmd.cookie)
            while key not in bench.answers:
                await RisingEdge(bench.dut.clk)
            rsp, accepted, answered = bench.answers.pop(key)
            bench.check(rsp.status == fmt.OK, f"START at fill answered {rsp.status}")
            total += answered - accepted
            await ClockCycles(bench.dut.clk, 8)
        return total / samples

    async def body(self, bench):
        await self.setup(bench)
        slots = bench.geo.slots
        owners = list(range(bench.geo.owners))
        await fill(bench, slots // 10, owners)
        await bench.quiesce(consume=False)
        low = await self.latency(bench)
        await fill(bench, slots * 95 // 100 - bench.model.live_count(), owners)
        await bench.quiesce(consume=False)
        high = await self.latency(bench)
        record(bench, "start latency at 10% fill", low, "cycles", "reference", True)
        record(bench, "start latency at 95% fill", high, "cycles",
               f"{1.25 * low:.1f} (1.25x)", high <= 1.25 * low)


@pyuvm.test()
class ExpiryBurst(PerfTest):
    """Deadlines on one tick: 1,024 by default, UTM_BURST=4096 for the full burst."""

    async def body(self, bench):
        await self.setup(bench, prescale=0)
        count = min(int(os.environ.get("UTM_BURST", "1024")), bench.geo.slots)
        owners = list(range(bench.geo.owners))
        await fill(bench, count, owners, duration=20)
        await bench.quiesce(consume=False)
        first = len(bench.model.expired_cycles)
        await bench.set_prescale(1)
        await bench.quiesce(consume=False, limit=2_000_000)
        stamps = bench.model.expired_cycles[first:]
        bench.check(len(stamps) == count, f"{len(stamps)} of {count} events")
        per_event = (stamps[-1] - stamps[0]) / max(len(stamps) - 1, 1)
        record(bench, f"expiry burst of {count} on one tick", per_event, "cycles/event",
               "32 cycles (12 M/s)", per_event <= 32.0)
        record(bench, "  rate at 384 MHz", CLOCK_MHZ / per_event, "M events/s",
               "12 M/s", per_event <= 32.0)
        await bench.consume_all()
        await bench.quiesce()


@pyuvm.test()
class Timeliness(PerfTest):
    """Events within 2 ticks at half the random-handle load, 1 us tick."""

    async def body(self, bench):
        await self.setup(bench, prescale=384, quota=64, ring_log2=6)
        owners = list(range(bench.geo.owners))
        await fill(bench, 256, owners, duration=LONG)
        await bench.quiesce(consume=False)
        mix = Mix(start=0.3, stop=0.3, restart=0.4, durations=(1, 40), short=0.0)
        traffic = Traffic(bench, mix, owners=owners, depth=2, consume_every=2048)
        first = len(bench.model.lateness)
        await traffic.run(int(os.environ.get("UTM_TIMELINESS_COMMANDS", "600")), rate=32)
        await bench.drain()
        await bench.cycles(45 * 384)
        await bench.quiesce(limit=600_000)
        late = sorted(bench.model.lateness[first:])
        bench.check(late, "no event in the timeliness run")
        within = sum(1 for value in late if value <= 2 * 384)
        share = 100.0 * within / len(late)
        record(bench, f"events within 2 ticks ({len(late)} events)", share, "percent",
               "99.9%", share >= 99.9)
        record(bench, "  median lateness", late[len(late) // 2] / 384, "ticks", "", True)
        record(bench, "  99th percentile lateness", late[len(late) * 99 // 100] / 384, "ticks", "", True)
