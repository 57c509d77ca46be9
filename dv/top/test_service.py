# ============================================================================
# test_service.py
# Service of commands and expiry under scarce memory
# ============================================================================

import bisect
import itertools
import os

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from bench import size
from env import UtmTest
from stimulus import Mix, ReadLog, Traffic, start_many
from test_expiry import by_block, hold, report, wait_ended
from utm_model import formats as fmt

LONG = 1_000_000

# A never-used handle carries a generation from here up, which no slot
# reaches within a test, so it answers STALE even after its slot is taken.
COLD_GENERATION = 0x800


# ----------------------------------------------------------------------------
# Commands that miss
# ----------------------------------------------------------------------------

class ColdCommands:
    """STOPs and RESTARTs of never-used handles in chosen blocks, so that
    each one reads its block from memory unless the cache holds it."""

    def __init__(self, bench, owners, blocks, avoid=(), restart_share=0.3):
        self.bench = bench
        self.owners = owners
        self.blocks = blocks
        self.avoid = set(avoid)
        self.restart_share = restart_share
        self.sent = 0

    def handle(self):
        bench = self.bench
        geo = bench.geo
        while True:
            block = bench.random.choice(self.blocks)
            if block in self.avoid:
                continue
            slot = block * geo.d + bench.random.randrange(geo.d)
            if slot not in bench.model.slot_gen:
                return fmt.handle_of(slot, bench.random.randrange(COLD_GENERATION, fmt.GEN_MOD))

    def send(self, port):
        bench = self.bench
        opcode = fmt.RESTART if bench.random.random() < self.restart_share else fmt.STOP
        self.sent += 1
        return bench.send(port, opcode, bench.random.choice(self.owners), self.handle(),
                          LONG + bench.random.randrange(1000))


class PortFeed:
    """Keeps each chosen port offering commands in a share of its cycles
    until stopped. make(port) queues one command, on that port or on the
    port that its handle is bound to."""

    def __init__(self, bench, make, ports=None, valid=1.0, depth=2):
        self.bench = bench
        self.make = make
        self.ports = ports if ports is not None else list(range(bench.geo.ports))
        self.depth = depth
        self.running = True
        for port in self.ports:
            bench.streams.valid_chance[port] = valid
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        edge = RisingEdge(bench.dut.clk)
        while self.running:
            for port in self.ports:
                if bench.streams.queued(port) < self.depth:
                    self.make(port)
            await edge

    async def stop(self):
        self.running = False
        await self.task
        for port in self.ports:
            self.bench.streams.valid_chance[port] = 1.0


class Consumer:
    """Consumes every ring at a fixed interval, beside the traffic."""

    def __init__(self, bench, every=256):
        self.bench = bench
        self.every = every
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await self.bench.cycles(self.every)
            await self.bench.consume_all()

    async def stop(self):
        self.running = False
        await self.task


class ResponseTimes:
    """Longest time from acceptance to response of the commands answered."""

    def __init__(self, bench):
        self.bench = bench
        self.longest = (0, None)
        self.count = 0
        bench.response_listeners.append(self._answered)

    def _answered(self, port, cmd, rsp, accepted, cycle):
        self.count += 1
        if cycle - accepted > self.longest[0]:
            self.longest = (cycle - accepted, (port, fmt.OPCODE_NAMES.get(cmd.opcode),
                                               cmd.handle, accepted, cycle))

    def close(self):
        self.bench.response_listeners.remove(self._answered)

    def text(self):
        time, where = self.longest
        if where is None:
            return "no response"
        port, name, handle, accepted, cycle = where
        return (f"longest response {time} cycles ({name} {handle:#010x} on port {port}, "
                f"accepted at cycle {accepted}, answered at {cycle})")


def lateness_text(bench):
    stats = bench.model.stats
    latency = max(bench.read_latency, bench.write_latency, bench.memory.max_read_latency,
                  bench.memory.max_write_latency)
    return (f"{stats['events']} events, largest lateness {stats['late_max']} cycles, memory "
            f"answers up to {latency} cycles (bound {1024 + 4 * latency} cycles with no "
            f"backlog)")


# ----------------------------------------------------------------------------
# Blocks of one deadline pushed out of the cache
# ----------------------------------------------------------------------------

async def spread_timers(bench, owners, count, cold):
    """START count long timers, each beside a miss, so that the timers
    spread over the blocks that the misses bring into the cache."""
    ports = bench.geo.ports
    for index in range(count):
        port = index % ports
        bench.send(port, fmt.START, owners[index % len(owners)], 0,
                   LONG + bench.random.randrange(1000), bench.random.getrandbits(12))
        cold.send((port + 1) % ports)
        if index % 32 == 31:
            await bench.drain()
    await bench.drain()
    return by_block(bench)


async def push_out(bench, targets, touched, cold, rounds=8):
    """Misses on every port until each target block has been written back
    after its last command. Returns the targets still held."""
    geo = bench.geo
    left = {block for block in targets if bench.leaf_writes.get(block, 0) <= touched[block]}
    for _ in range(rounds):
        if not left:
            break
        for index in range(4 * geo.cache_blocks):
            cold.send(index % geo.ports)
        await bench.drain()
        await bench.cycles(2 * bench.write_latency + 64)
        left = {block for block in left if bench.leaf_writes.get(block, 0) <= touched[block]}
    return left


async def stage_group(bench, cold, owners, count, per_block, ticks, spread=lambda index: 0):
    """count blocks with per_block(index) timers restarted to a deadline
    ticks plus spread(index) ahead, with time held, then pushed out of the
    cache. Returns the blocks, their timers and the first deadline."""
    blocks = await spread_timers(bench, owners, 8 * count, cold)
    chosen = sorted((block for block, timers in blocks.items() if len(timers) >= 2),
                    key=lambda block: bench.random.random())[:count]
    bench.check(len(chosen) == count, f"only {len(chosen)} blocks hold two timers, "
                                      f"{count} wanted")
    now = await hold(bench)
    deadline = (now + ticks) & fmt.MASK32
    timers = []
    wanted = {}
    sent = []
    for index, block in enumerate(chosen):
        port = index % bench.geo.ports
        for timer in blocks[block][:per_block(index)]:
            timers.append(timer)
            wanted[timer.handle] = (deadline + spread(index)) & fmt.MASK32
            cmd = bench.send(port, fmt.RESTART, timer.owner, timer.handle,
                             (wanted[timer.handle] - now) & fmt.MASK32)
            sent.append((block, port, cmd.cookie))
    await bench.drain()
    moved = [timer for timer in timers
             if timer.state != "live" or timer.dl_lo != wanted[timer.handle]]
    bench.check(not moved, f"{len(moved)} timers not restarted to their deadlines")

    # last command of each block, from its response cycle
    touched = {}
    for block, port, cookie in sent:
        touched[block] = max(touched.get(block, 0), bench.answers[(port, cookie)][2])
    cold.avoid |= set(chosen)
    resident = await push_out(bench, chosen, touched, cold)
    bench.check(not resident, f"blocks {sorted(resident)} still held in the cache")
    return chosen, timers, deadline


class GroupReads(ReadLog):
    """Reads of every leaf block, with the read ID of each, and a log line
    at the address and last data handshakes of each read of the group's
    blocks, so that a failing run shows where the group's fills waited."""

    def __init__(self, bench, blocks):
        super().__init__(bench)
        self.blocks = set(blocks)
        self.ids = {}
        self.due = {}

    def _read(self, burst):
        super()._read(burst)
        block = self._block(burst)
        self.ids[(block, burst.cycle)] = burst.id
        if block in self.blocks:
            self.bench.log.info(f"cycle {burst.cycle}: read of block {block}{self._due(block)} "
                                f"issued with ID {burst.id}")

    def _rresp(self, burst, cycle):
        super()._rresp(burst, cycle)
        block = self._block(burst)
        if block in self.blocks:
            self.bench.log.info(f"cycle {cycle}: read of block {block}{self._due(block)} with "
                                f"ID {burst.id} returned, issued at cycle {burst.cycle}")

    def _due(self, block):
        due = self.due.get(block)
        return "" if due is None else f" (due at cycle {due})"

    def text(self, blocks, first, last, due):
        """Issue and return cycles of each block's reads inside [first,
        last], from the due cycle, with the read ID."""
        found = group_reads(self, blocks, first, last)
        return {block: [(read[0] - due, None if read[1] is None else read[1] - due,
                         self.ids.get((block, read[0]))) for read in reads]
                for block, reads in found.items()}


def group_reads(log, blocks, first, last):
    """Reads of each block started inside [first, last]."""
    return {block: [read for read in log.reads.get(block, []) if first <= read[0] <= last]
            for block in blocks}


# ----------------------------------------------------------------------------
# Random traffic with misses while memory takes few reads at a time
# ----------------------------------------------------------------------------

# cap on open reads, from the target
READ_CAP = int(os.environ.get("UTM_READ_CAP", "4"))


@pyuvm.test()
class ScarceReads(UtmTest):
    """Every port offers commands in 60% of cycles, 35% of them STOPs and
    RESTARTs of never-used handles in blocks 0 to 999, the rest STARTs of up
    to 800 ticks and STOPs and RESTARTs of live timers. Memory answers reads
    in 20 to 90 cycles, with arready held low while READ_CAP reads are open,
    and write responses in 5 to 40 cycles. Every command must be answered
    and every event written within the lateness bound."""

    read_latency = 20
    write_latency = 5
    reads_in_flight = READ_CAP
    watchdog_cycles = 600_000

    async def body(self, bench):
        bench.memory.read_jitter = 70
        bench.memory.write_jitter = 35
        owners = [0, 1, 2, 3]
        await bench.bring_up(prescale=2, owners=owners, quota=1024, ring_log2=10)
        cold = ColdCommands(bench, owners, range(min(1000, bench.geo.blocks)))
        mix = Mix(start=0.45, stop=0.2, restart=0.3, faults=0.02, stale=0.05, foreign=0.05,
                  durations=(64, 800), short=0.1)
        traffic = Traffic(bench, mix, owners=owners)
        share = 0.35

        def make(port):
            if bench.random.random() < share:
                cold.send(port)
            else:
                traffic.one(port)

        times = ResponseTimes(bench)
        consumer = Consumer(bench)
        first = bench.cycle
        reads = bench.memory.counts["reads"]
        feed = PortFeed(bench, make, valid=0.6)
        await bench.cycles(size(10_000, 20_000))
        await feed.stop()
        offered = bench.cycle
        await bench.drain(limit=200_000)
        await consumer.stop()
        times.close()
        report(bench, f"ScarceReads at {READ_CAP} open reads: {times.count} commands answered, "
                      f"{cold.sent} of them misses on never-used handles, traffic from cycle "
                      f"{first} to {offered}, last response at cycle {bench.cycle}, "
                      f"{times.text()}, {bench.memory.counts['reads'] - reads} block reads, "
                      f"{lateness_text(bench)}")
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# Small due groups while every port sends misses at full rate
# ----------------------------------------------------------------------------

# fewest and most open reads, and the cycles between draws, from the target
CAP_SCHEDULE = tuple(int(value) for value in
                     os.environ.get("UTM_CAP_SCHEDULE", "8,8,1000").split(","))

# groups, blocks in each, timers in each block and ticks between groups,
# from the target
DUE_GROUPS = int(os.environ.get("UTM_DUE_GROUPS", "6"))
DUE_BLOCKS = int(os.environ.get("UTM_DUE_BLOCKS", "2"))
DUE_TIMERS = int(os.environ.get("UTM_DUE_TIMERS", "1"))
DUE_SPACING = int(os.environ.get("UTM_DUE_SPACING", "192"))


@pyuvm.test()
class ExpiryBehindMisses(UtmTest):
    """Small groups due one after another (6 groups of 2 blocks with one
    timer each, 192 ticks apart at PRESCALE 16), pushed out of the cache,
    while every port offers STOPs and RESTARTs of never-used handles in
    every cycle. Reads take 100 to 300 cycles, and the cap on open reads is
    drawn from CAP_SCHEDULE (held at 8). A small group keeps the lateness
    bound tight, so a fill that waits behind command fills for a few
    thousand cycles fails it. Every event must be written within the
    bound."""

    read_latency = 100
    reads_in_flight = 16
    watchdog_cycles = 800_000

    async def vary_cap(self, bench):
        low, high, period = CAP_SCHEDULE
        while True:
            bench.memory.reads_in_flight = bench.random.randint(low, high)
            await bench.cycles(period)

    async def body(self, bench):
        bench.memory.read_jitter = 200
        owners = [0, 1, 2, 3]
        await bench.bring_up(prescale=0, owners=owners, quota=1024, ring_log2=10)
        cold = ColdCommands(bench, owners, range(bench.geo.blocks))
        blocks, timers, deadline = await stage_group(
            bench, cold, owners, DUE_GROUPS * DUE_BLOCKS, lambda index: DUE_TIMERS, 64,
            lambda index: index // DUE_BLOCKS * DUE_SPACING)
        groups = [blocks[index:index + DUE_BLOCKS]
                  for index in range(0, len(blocks), DUE_BLOCKS)]
        deadlines = [(deadline + index * DUE_SPACING) & fmt.MASK32
                     for index in range(DUE_GROUPS)]
        log = GroupReads(bench, blocks)
        events = {}
        bench.event_listeners.append(
            lambda owner, event, cycle: events.setdefault(event.handle, cycle))
        times = ResponseTimes(bench)
        consumer = Consumer(bench)
        cap = cocotb.start_soon(self.vary_cap(bench))
        feed = PortFeed(bench, cold.send, valid=1.0, depth=4)
        await bench.cycles(1000)
        mark = bench.cycle
        await bench.set_prescale(16)
        dues = [bench.time.cycle_reaching(value) for value in deadlines]
        for group, due, value in zip(groups, dues, deadlines):
            log.due.update(dict.fromkeys(group, due))
            bench.log.info(f"blocks {group} due at cycle {due}, timers "
                           f"{[hex(timer.handle) for timer in timers if timer.dl_lo == value]}")
        await wait_ended(bench, timers, size(40_000, 80_000), "timers of the groups")
        end = bench.cycle
        await feed.stop()
        cap.cancel()
        bench.memory.reads_in_flight = 16
        await bench.drain(limit=200_000)
        await consumer.stop()
        times.close()
        lines = []
        for group, due, value in zip(groups, dues, deadlines):
            late = sorted(events[timer.handle] - due for timer in timers
                          if timer.dl_lo == value)
            lines.append(f"due at cycle {due}, reads (issue, data, ID from the deadline) "
                         f"{log.text(group, mark, end, due)}, events {late} cycles after it")
        log.close()
        report(bench, f"ExpiryBehindMisses: {DUE_GROUPS} groups of {DUE_BLOCKS} blocks, "
                      f"{'; '.join(lines)}; {cold.sent} misses sent, {times.text()}, "
                      f"{lateness_text(bench)}")
        await bench.quiesce(limit=600_000)


# ----------------------------------------------------------------------------
# Weighted round-robin under saturation
# ----------------------------------------------------------------------------

# cycles without a response taken after which a port that waits for room
# for its responses may be passed over
PASS_WINDOW = 64

# a pause in the grants at least this long, at the turn of a port that could
# not be passed over, is counted as the grant waiting with that port
HELD_PAUSE = 8


class GrantModel:
    """Grant order of the weighted round-robin, checked grant by grant.

    Each busy port keeps s_cmd_tvalid asserted, so once its two-command
    queue is full (a cycle with tvalid high and tready low) it accepts in
    the cycle after each of its grants and in no other. A grant in cycle g
    is then seen as an acceptance in cycle g + 1. The arbiter state is a
    set of (port, run) pairs, the last port granted and the grants of its
    run so far, which starts as every state and is narrowed at each grant.

    The port whose turn it is must take the grant, except that a grant may
    pass over it, and then over each following busy port in index order,
    when that port's m_rsp_tvalid was high with m_rsp_tready low in cycle
    g - 1, or no response of it was taken in cycles g - 64 to g - 1. The
    bench cannot see whether a port waits for room for its responses, so
    either case is enough for a pass-over here.
    """

    def __init__(self, bench, weights, ports):
        self.bench = bench
        self.weights = weights
        self.ports = sorted(ports)
        self.states = {(port, run) for port in self.ports for run in range(1, weights[port] + 1)}
        self.synced = {}
        self.taken = {port: [] for port in self.ports}
        self.held = {port: set() for port in self.ports}
        self.start = None
        self.grants = []
        self.passes = 0
        self.held_turns = dict.fromkeys(self.ports, 0)
        self.failure = None
        self.closed = False
        self.streams = bench.streams
        self.streams.on_cycle = self._cycle

    def _after(self, port):
        return self.ports[(self.ports.index(port) + 1) % len(self.ports)]

    def passable(self, port, grant):
        if grant - 1 in self.held[port]:
            return True
        taken = self.taken[port]
        index = bisect.bisect_left(taken, grant - PASS_WINDOW)
        return index == len(taken) or taken[index] >= grant

    def successors(self, state, grant):
        """States after one grant from state, each with whether the grant
        passed over a port to reach it. The first is the strict rule's."""
        port, run = state
        turn = port if run < self.weights[port] else self._after(port)
        options = []
        candidate = turn
        passed = False
        while True:
            if candidate == port and candidate == turn:
                options.append(((port, run + 1), passed))
            else:
                options.append(((candidate, 1), passed))
            if not self.passable(candidate, grant):
                break
            passed = True
            candidate = self._after(candidate)
            if candidate == turn:
                break
        return options

    def advance(self, states, port, grant):
        following = {}
        for state in states:
            for after, passed in self.successors(state, grant):
                if after[0] == port:
                    following[after] = following.get(after, True) and passed
        return following

    def explain(self, port, grant):
        turns = sorted({self.successors(state, grant)[0][0][0] for state in self.states})
        answers = ", ".join(f"port {other} last answered at cycle "
                            f"{self.taken[other][-1] if self.taken[other] else 'never'}"
                            for other in self.ports)
        recent = " ".join(f"{cycle}:{granted}" for cycle, granted in self.grants[-10:])
        return (f"cycle {grant}: grant to port {port} where the rule gives the turn to port "
                f"{' or '.join(map(str, turns))} and allows no pass-over ({answers}; "
                f"grants before, as cycle:port, {recent})")

    def _cycle(self, cycle, cmd_valid, cmd_ready, rsp_valid, rsp_ready):
        for port in self.ports:
            if (rsp_valid >> port) & 1:
                if (rsp_ready >> port) & 1:
                    self.taken[port].append(cycle)
                else:
                    self.held[port].add(cycle)
        if self.closed or self.failure is not None:
            return

        # each port in step from its first full queue
        accepted = []
        for port in self.ports:
            valid = (cmd_valid >> port) & 1
            ready = (cmd_ready >> port) & 1
            if port not in self.synced:
                if valid and not ready:
                    self.synced[port] = cycle
                continue
            if not valid:
                self.failure = f"cycle {cycle}: port {port} dropped s_cmd_tvalid"
                return
            if ready:
                accepted.append(port)
        if self.start is None:
            if len(self.synced) == len(self.ports):
                self.start = cycle + 1
            return
        if cycle < self.start or not accepted:
            return

        # grants of the cycle before, in any order among themselves
        grant = cycle - 1
        following = {}
        for order in itertools.permutations(accepted):
            states = self.states
            passes = {}
            for port in order:
                passes = self.advance(states, port, grant)
                states = passes
            for state, passed in passes.items():
                following[state] = following.get(state, True) and passed
        if not following:
            self.failure = self.explain(accepted[0], grant)
            return
        if all(following.values()):
            self.passes += 1
        turns = {self.successors(state, grant)[0][0][0] for state in self.states}
        if (len(accepted) == 1 and turns == {accepted[0]} and self.grants
                and grant - self.grants[-1][0] >= HELD_PAUSE
                and not self.passable(accepted[0], grant)):
            self.held_turns[accepted[0]] += 1
        self.states = set(following)
        self.grants.extend((grant, port) for port in accepted)

    def longest_gap(self, port):
        """Longest time between two responses of a port while grants were
        checked, with the cycles of the first answer and the one after."""
        taken = [cycle for cycle in self.taken[port]
                 if self.grants and self.grants[0][0] <= cycle <= self.grants[-1][0]]
        gaps = [(later - earlier, earlier, later) for earlier, later in zip(taken, taken[1:])]
        return max(gaps, default=None)

    def close(self):
        self.streams.on_cycle = None
        if self.failure is None and self.start is None:
            self.failure = (f"ports {sorted(set(self.ports) - set(self.synced))} never filled "
                            f"their command queues, so no grant was seen")


class SharesTest(UtmTest):
    """STOPs naming one of 16 resident slots with a wrong generation, from
    every busy port in every cycle, with m_rsp_tready high. The slow ports
    send STOPs of never-used handles in blocks that the cache does not
    hold instead, read in slow_latency cycles. Every grant of 1,200 cycles
    is checked against the round-robin rule (Uglich-TMU Interface
    Specification, section 4.4)."""

    weights = 0x11111111
    busy = None
    slow = ()
    slow_latency = 200
    cycles = 1200

    async def body(self, bench):
        await bench.bring_up(prescale=16, owners=[0], quota=64, ring_log2=6)
        geo = bench.geo
        await bench.write_ok(fmt.REG_WRR_WEIGHT, self.weights)
        await start_many(bench, 16, owner=0, duration=LONG)
        await bench.cycles(64)
        handles = []
        for timer in bench.model.live.values():
            wrong = (timer.handle >> 20) + bench.random.randrange(1, fmt.GEN_MOD)
            handles.append(fmt.handle_of(timer.slot, wrong))
        blocks = sorted({timer.slot // geo.d for timer in bench.model.live.values()})

        busy = self.busy if self.busy is not None else list(range(geo.ports))
        weights = [max((self.weights >> (4 * port)) & 0xF, 1) for port in range(geo.ports)]
        check = GrantModel(bench, weights, busy)

        cold = ColdCommands(bench, [0], range(geo.blocks), avoid=blocks, restart_share=0.0)
        if self.slow:
            bench.check(geo.blocks > len(blocks) + geo.cache_blocks,
                        f"{geo.blocks} blocks, too few for misses beside the cache")
            bench.memory.read_latency = self.slow_latency

        def make(port):
            if port in self.slow:
                cold.send(port)
            else:
                bench.send(port, fmt.STOP, 0, bench.random.choice(handles))

        first = bench.cycle
        feed = PortFeed(bench, make, ports=busy, valid=1.0, depth=8)
        await bench.cycles(self.cycles)
        check.closed = True
        await feed.stop()
        await bench.drain()
        check.close()
        counted = {port: sum(1 for _, granted in check.grants if granted == port) for port in busy}
        total = max(len(check.grants), 1)
        shares = ", ".join(f"port {port} {counted[port]} ({100.0 * counted[port] / total:.1f}%)"
                           for port in busy)
        gaps = ", ".join(f"port {port} {check.longest_gap(port)}" for port in self.slow)
        held = ", ".join(f"port {port} {count}" for port, count in check.held_turns.items() if count)
        bench.memory.read_latency = bench.read_latency
        report(bench, f"{type(self).__name__}: WRR_WEIGHT {self.weights:#010x}, blocks "
                      f"{blocks}, slow ports {list(self.slow)}, {len(check.grants)} grants seen "
                      f"in {self.cycles} cycles from cycle {first}, {check.passes} of them past "
                      f"a port: {shares}; longest gaps between responses, as (cycles, from, "
                      f"to): {gaps or 'none'}; grants that waited at a turn that could not be "
                      f"passed: {held or 'none'}")
        bench.check(check.failure is None, f"round-robin: {check.failure}")
        await bench.quiesce()


@pyuvm.test()
class WeightedShares(SharesTest):
    """Port 0 at weight 3 and the other ports at weight 1, all busy: port 0
    gets 3 of every 10 grants."""

    weights = 0x11111113


@pyuvm.test()
class EqualShares(SharesTest):
    """Weight 1 everywhere with ports 2, 4, 5, 6 and 7 busy: runs of exactly
    one grant in index order. Port 5's commands miss and are read in 300
    cycles, 16 at a time, so its responses come in bursts. Between bursts
    less than 64 cycles apart it waits for room with its responses still
    taken, and must keep its turn."""

    weights = 0x11111111
    busy = [2, 4, 5, 6, 7]
    slow = (5,)
    slow_latency = 300


# ----------------------------------------------------------------------------
# Prefetched groups under misses on every port
# ----------------------------------------------------------------------------

# prefetch lead in cycles, blocks, deadlines that the blocks take in turn,
# ticks between deadlines and the share of cycles in which each port offers
# a command, from the target
PREFETCH_LEAD = int(os.environ.get("UTM_PREFETCH_LEAD", "600"))
GROUP_BLOCKS = int(os.environ.get("UTM_GROUP_BLOCKS", "50"))
GROUP_DEADLINES = int(os.environ.get("UTM_GROUP_DEADLINES", "10"))
GROUP_SPACING = int(os.environ.get("UTM_GROUP_SPACING", "20"))
MISS_RATE = float(os.environ.get("UTM_MISS_RATE", "0.6"))


@pyuvm.test()
class GroupUnderMisses(UtmTest):
    """Blocks with one or two timers each (50 blocks taking 10 deadlines
    20 ticks apart in turn), pushed out of the cache, at PRESCALE 4 with
    PREFETCH_LEAD 600. Reads take 150 to 250 cycles, 16 at a time. Every
    port offers commands in 60% of cycles: STOPs and RESTARTs of never-used
    handles in random blocks, with RESTARTs of live timers to far deadlines
    among them. Each group runs past the next deadline, so the next group
    is decided while its prefetch reads return, and held prefetch fills
    are given up to waiting commands and EXPIREs. No checker assertion may
    fire, and the model checks every event. Reads of the groups' blocks
    are counted from the read address channel."""

    read_latency = 150
    reads_in_flight = 16
    watchdog_cycles = 800_000

    async def body(self, bench):
        bench.memory.read_jitter = 100
        owners = [0, 1, 2, 3]
        await bench.bring_up(prescale=0, owners=owners, quota=1024, ring_log2=10)
        cold = ColdCommands(bench, owners, range(bench.geo.blocks))
        group, timers, deadline = await stage_group(
            bench, cold, owners, GROUP_BLOCKS, lambda index: 1 + bench.random.randrange(2), 400,
            lambda index: index % GROUP_DEADLINES * GROUP_SPACING)
        if PREFETCH_LEAD != fmt.PREFETCH_LEAD_RESET:
            await bench.write_ok(fmt.REG_PREFETCH_LEAD, PREFETCH_LEAD)
        lead = await bench.read_ok(fmt.REG_PREFETCH_LEAD)
        bench.check(lead == PREFETCH_LEAD, f"PREFETCH_LEAD reads {lead}, {PREFETCH_LEAD} written")
        group_handles = {timer.handle for timer in timers}
        route = {}

        def make(port):
            if bench.random.random() < 0.1:
                live = [timer for timer in bench.model.live.values()
                        if timer.handle not in group_handles]
                if live:
                    timer = bench.random.choice(live)
                    port = route.setdefault(timer.handle, port)
                    bench.send(port, fmt.RESTART, timer.owner, timer.handle,
                               LONG + bench.random.randrange(1000))
                    return
            cold.send(port)

        log = GroupReads(bench, group)
        times = ResponseTimes(bench)
        consumer = Consumer(bench)
        feed = PortFeed(bench, make, valid=MISS_RATE, depth=2)
        await bench.cycles(256)
        mark = bench.cycle
        await bench.set_prescale(4)
        due = bench.time.cycle_reaching(deadline)
        for index, block in enumerate(group):
            log.due[block] = bench.time.cycle_reaching(
                (deadline + index % GROUP_DEADLINES * GROUP_SPACING) & fmt.MASK32)
        await wait_ended(bench, timers, size(40_000, 80_000), "timers of the groups")
        end = bench.cycle
        await bench.cycles(2000)
        await feed.stop()
        await bench.drain(limit=200_000)
        await consumer.stop()
        times.close()
        reads = group_reads(log, group, mark, end)
        twice = {block: log.text([block], mark, end, log.due[block])[block] for block in group
                 if len(reads[block]) > 1}
        log.close()
        report(bench, f"GroupUnderMisses: {len(group)} blocks and {len(timers)} timers due on "
                      f"{GROUP_DEADLINES} deadlines from cycle {due}, PREFETCH_LEAD {lead}, "
                      f"{sum(len(item) for item in reads.values())} reads of them on the read "
                      f"address channel up to the last event at cycle {end}, blocks read more "
                      f"than once (issue, data, ID from the block's deadline) {twice}, "
                      f"{cold.sent} misses sent, {times.text()}, {lateness_text(bench)}")
        await bench.quiesce(limit=600_000)
