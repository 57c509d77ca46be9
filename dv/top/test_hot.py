# ============================================================================
# test_hot.py
# Hot-block traffic with back-pressure, errors and resets
# ============================================================================

import pyuvm
from cocotb.triggers import RisingEdge

from bench import LEAF_BASE, SLVERR, size
from env import UtmTest
from test_faults import frozen_chooser, reset_in_traffic, settle_lost
from utm_model import formats as fmt


# ----------------------------------------------------------------------------
# Traffic crowded onto a few leaf blocks
# ----------------------------------------------------------------------------

# Runs of commands on one handle, sent back to back on its port
RUNS = ((fmt.RESTART, fmt.RESTART), (fmt.RESTART, fmt.STOP), (fmt.STOP, fmt.STOP),
        (fmt.RESTART, fmt.RESTART, fmt.STOP), (fmt.STOP, fmt.RESTART))


class HotTraffic:
    """START, STOP and RESTART with most STOPs and RESTARTs on the few
    blocks that hold the most live timers.

    Some STOPs and RESTARTs come as runs on one handle, back to back on its
    port, and some as pairs on two handles of one block on two ports in the
    same cycle. Every command on one handle goes to one port, so that port
    order is the order in which they take effect. Durations are short
    enough for timers of the hot blocks to fall due while commands on them
    are in flight.
    """

    def __init__(self, bench, owners, blocks=3, hot=0.85, runs=0.25, pairs=0.15,
                 start=0.3, stale=0.04, foreign=0.03, durations=(0, 60), long=(200, 4000),
                 depth=4, consume_every=256):
        self.bench = bench
        self.random = bench.random
        self.owners = owners
        self.count = blocks
        self.hot = hot
        self.runs = runs
        self.pairs = pairs
        self.start = start
        self.stale = stale
        self.foreign = foreign
        self.durations = durations
        self.long = long
        self.depth = depth
        self.consume_every = consume_every
        self.route = {}
        self.ended = []
        self.blocks = []
        self.sent = 0
        self.chooser = None
        self.counts = {"runs": 0, "pairs": 0, "hot": 0, "cold": 0}

    def duration(self):
        low, high = self.durations if self.random.random() < 0.6 else self.long
        return self.random.randint(low, high)

    def refresh(self):
        by_block = {}
        for timer in self.bench.model.live.values():
            if not timer.frozen:
                by_block.setdefault(timer.slot // self.bench.geo.d, []).append(timer)
        ranked = sorted(by_block, key=lambda block: (-len(by_block[block]), block))
        self.blocks = ranked[:self.count]
        return by_block

    def target(self):
        model = self.bench.model
        if self.chooser is not None:
            timer = self.chooser(self)
            if timer is not None:
                return timer
        if not model.live:
            return None
        if self.blocks and self.random.random() < self.hot:
            d = self.bench.geo.d
            block = self.random.choice(self.blocks)
            timers = [model.timers.get(model.slot_handle.get(slot))
                      for slot in range(block * d, block * d + d)]
            timers = [timer for timer in timers if timer is not None and timer.state == "live"]
            if timers:
                self.counts["hot"] += 1
                return self.random.choice(timers)
        self.counts["cold"] += 1
        return model.live.peekitem(self.random.randrange(len(model.live)))[1]

    def command(self, port, opcode, timer, owner=None):
        owner = timer.owner if owner is None else owner
        port = self.route.setdefault(timer.handle, port)
        if opcode == fmt.STOP:
            self.ended.append(timer.handle)
            del self.ended[:-256]
        self.bench.send(port, opcode, owner, timer.handle, self.duration())
        self.sent += 1

    def one(self, port):
        bench = self.bench
        rand = self.random.random
        if rand() < self.start or not bench.model.live:
            owner = self.random.choice(self.owners)
            bench.send(port, fmt.START, owner, 0, self.duration(), self.random.getrandbits(12))
            self.sent += 1
            return
        if self.ended and rand() < self.stale:
            handle = self.random.choice(self.ended)
            port = self.route.setdefault(handle, port)
            bench.send(port, self.random.choice((fmt.STOP, fmt.RESTART)),
                       self.random.choice(self.owners), handle, self.duration())
            self.sent += 1
            return
        timer = self.target()
        owner = None
        if rand() < self.foreign and len(self.owners) > 1:
            owner = self.random.choice([o for o in self.owners if o != timer.owner])
        choice = rand()
        if choice < self.runs:
            self.counts["runs"] += 1
            for opcode in self.random.choice(RUNS):
                self.command(port, opcode, timer, owner)
            return
        if choice < self.runs + self.pairs:
            # two handles of one block on two ports in one cycle
            d = bench.geo.d
            block = timer.slot // d
            model = bench.model
            mates = [model.timers.get(model.slot_handle.get(slot))
                     for slot in range(block * d, block * d + d)]
            mates = [mate for mate in mates
                     if mate is not None and mate.state == "live" and mate is not timer]
            if mates:
                self.counts["pairs"] += 1
                mate = self.random.choice(mates)
                other = (port + 1) % bench.geo.ports
                self.command(port, fmt.RESTART, timer, owner)
                self.command(other, self.random.choice((fmt.STOP, fmt.RESTART)), mate)
                return
        self.command(port, self.random.choice((fmt.STOP, fmt.RESTART, fmt.RESTART)), timer, owner)

    async def run(self, commands):
        bench = self.bench
        edge = RisingEdge(bench.dut.clk)
        next_consume = bench.cycle + self.consume_every
        goal = self.sent + commands
        ports = list(range(bench.geo.ports))
        while self.sent < goal:
            await edge
            if self.sent % 64 < 8:
                self.refresh()
            self.random.shuffle(ports)
            for port in ports:
                if self.sent >= goal:
                    break
                if bench.streams.queued(port) < self.depth:
                    self.one(port)
            if bench.cycle >= next_consume:
                next_consume = bench.cycle + self.consume_every
                await bench.consume_all()


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

OWNERS = list(range(8))


def squeeze(bench, rsp_ready=0.5, mem_ready=0.5, jitter=40):
    """Random ready on every response port and on the memory's address,
    data and read channels, so event writes and fills wait too."""
    ports = bench.geo.ports
    bench.streams.ready_chance = [rsp_ready] * ports
    bench.memory.ready_chance = mem_ready
    bench.memory.jitter = jitter


def release(bench):
    bench.streams.ready_chance = [1.0] * bench.geo.ports
    bench.memory.ready_chance = 1.0
    bench.memory.jitter = 0


class HotTest(UtmTest):
    watchdog_cycles = 1_500_000

    async def bring_up(self, bench, prescale=4, reset=True):
        await bench.bring_up(prescale=prescale, owners=OWNERS, quota=48, ring_log2=6,
                             reset=reset)
        bench.check_counters = True
        await bench.write_ok(fmt.REG_IRQ_ENABLE, 1)


@pyuvm.test()
class HotBlocks(HotTest):
    """Hot-block traffic with ready withheld on responses and memory."""

    async def body(self, bench):
        await self.bring_up(bench)
        traffic = HotTraffic(bench, OWNERS)
        await traffic.run(size(150, 600))
        squeeze(bench)
        await traffic.run(size(900, 6000))
        await bench.drain(limit=400_000)
        release(bench)
        await bench.expire_all(limit=400_000)
        await bench.quiesce()
        bench.log.info("hot traffic: %d commands, %s, statuses %s", traffic.sent, traffic.counts,
                       {f"{fmt.OPCODE_NAMES.get(op, op)} {fmt.STATUS_NAMES.get(st, st)}": n
                        for (op, st), n in sorted(bench.model.status_seen.items())})
        seen = bench.model.status_seen
        bench.check(traffic.counts["runs"] > 20 and traffic.counts["pairs"] > 10,
                    f"too few runs and pairs on one block: {traffic.counts}")
        bench.check(seen.get((fmt.STOP, fmt.STALE), 0) + seen.get((fmt.RESTART, fmt.STALE), 0) > 0,
                    "no STOP or RESTART met an ended timer")


@pyuvm.test()
class HotFillErrors(HotTest):
    """Hot-block traffic while fills of the hot blocks fail, with commands
    aimed at the frozen timers, then fence clears."""

    async def body(self, bench):
        await self.bring_up(bench)
        traffic = HotTraffic(bench, OWNERS)
        geo = bench.geo
        small = geo.cache_blocks <= 4
        if not small:
            # A cache that holds every block this traffic touches reads each
            # one once, so the first reads are the ones failed.
            rule = bench.memory.inject("read", SLVERR, LEAF_BASE, LEAF_BASE + geo.leaf_bytes,
                                       count=2, rate=0.5)
        await traffic.run(size(150, 600))

        def hot_block(burst):
            return (burst.addr - LEAF_BASE) // geo.block_bytes in traffic.blocks

        if small:
            rule = bench.memory.inject("read", SLVERR, LEAF_BASE, LEAF_BASE + geo.leaf_bytes,
                                       count=size(2, 6), rate=0.1, match=hot_block)
        traffic.chooser = frozen_chooser(0.1)
        squeeze(bench, rsp_ready=0.7, mem_ready=0.7)
        await traffic.run(size(900, 5000))
        await bench.drain(limit=400_000)
        release(bench)
        bench.memory.clear_errors()
        fenced = sorted(block for block in bench.model.fences if bench.model.fence(block) is not None)
        bench.log.info("fill errors at %s, fenced blocks %s", rule.hits, fenced)
        bench.check(rule.hits, "no fill error was injected")
        await bench.quiesce()
        for block in fenced:
            bench.check(await bench.fence_clear(block), f"block {block} not fenced in the model")
        await settle_lost(bench)
        await bench.quiesce()
        await bench.clear_irq_error()
        await bench.expire_all(limit=400_000)
        await bench.quiesce()
        bench.log.info("%d LOST events", bench.model.stats.get("lost", 0))


@pyuvm.test()
class HotReset(HotTest):
    """Reset with hot-block traffic in flight, transfers offered during the
    reset and in the first cycle after it, then traffic again."""

    async def body(self, bench):
        await self.bring_up(bench)
        for round_number in range(2):
            traffic = HotTraffic(bench, OWNERS)
            squeeze(bench, rsp_ready=0.6, mem_ready=0.8)
            await traffic.run(size(300, 1500) + 100 * round_number)
            await bench.cycles(bench.random.randrange(40))
            old = [(handle, bench.model.timers[handle].owner)
                   for handle in bench.live_handles()[:8]]
            release(bench)
            start = await reset_in_traffic(bench)
            await self.bring_up(bench, reset=False)
            await bench.drain()
            reply = bench.answers.get((0, start.cookie))
            bench.check(reply is not None and reply[0].status == fmt.OK,
                        f"START offered in the first cycle after reset answered "
                        f"{reply and fmt.STATUS_NAMES.get(reply[0].status)}")
            for handle, owner in old:
                await bench.expect(1 % bench.geo.ports, fmt.STOP, fmt.STALE, owner, handle)
            await HotTraffic(bench, OWNERS).run(size(300, 1500))
            await bench.drain()
            await bench.expire_all(limit=400_000)
            await bench.quiesce()
