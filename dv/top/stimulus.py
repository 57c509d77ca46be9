# ============================================================================
# stimulus.py
# Command traffic generators for the top-level tests
# ============================================================================

from collections import deque
from dataclasses import dataclass

from cocotb.triggers import ClockCycles, RisingEdge

from bench import LEAF_BASE
from utm_model import formats as fmt


@dataclass
class Mix:
    start: float = 0.3
    stop: float = 0.3
    restart: float = 0.4
    faults: float = 0.0          # bad opcode, owner, handle or horizon
    stale: float = 0.0           # STOP or RESTART of an ended timer
    foreign: float = 0.0         # STOP or RESTART from another owner
    durations: tuple = (200, 20_000)
    short: float = 0.1           # chance of a duration under 64 ticks


class Traffic:
    """Keeps every port fed from the model's view of live timers."""

    def __init__(self, bench, mix, owners=None, ports=None, depth=2, consume_every=256):
        self.bench = bench
        self.mix = mix
        self.random = bench.random
        self.owners = owners if owners is not None else list(range(bench.geo.owners))
        self.ports = ports if ports is not None else list(range(bench.geo.ports))
        self.depth = depth
        self.consume_every = consume_every
        self.ended = deque(maxlen=256)
        self.sent = 0
        self.chooser = None
        self.route = {}

    def duration(self):
        if self.random.random() < self.mix.short:
            return self.random.randrange(64)
        low, high = self.mix.durations
        return self.random.randint(low, high)

    def pick_live(self, owner=None):
        live = self.bench.model.live
        if not live:
            return None
        if self.chooser is not None:
            timer = self.chooser(self)
            if timer is not None:
                return timer
        return live.peekitem(self.random.randrange(len(live)))[1]

    def port_for(self, owner):
        mask = self.bench.model.owners[owner].port_mask
        ports = [port for port in self.ports if (mask >> port) & 1]
        return self.random.choice(ports or self.ports)

    def one(self, port):
        bench = self.bench
        mix = self.mix
        rand = self.random.random
        owner = self.random.choice(self.owners)
        if rand() < mix.faults:
            kind = self.random.randrange(4)
            if kind == 0:
                return bench.send(port, self.random.choice([0, 4, 0x7F, 0xFF]), owner,
                                  self.random.getrandbits(32), self.duration())
            if kind == 1:
                return bench.send(port, fmt.START, bench.geo.owners + self.random.randrange(4),
                                  0, self.duration())
            if kind == 2 and bench.geo.slot_bits < 20:
                handle = self.random.getrandbits(32) | (1 << (19 - self.random.randrange(20 - bench.geo.slot_bits)))
                return bench.send(port, fmt.STOP, owner, handle)
            return bench.send(port, self.random.choice([fmt.START, fmt.RESTART]), owner,
                              0, (1 << 31) + self.random.getrandbits(31))
        choice = rand() * (mix.start + mix.stop + mix.restart)
        if choice < mix.start:
            return bench.send(port, fmt.START, owner, self.random.getrandbits(32),
                              self.duration(), self.random.getrandbits(12),
                              self.random.getrandbits(20))
        opcode = fmt.STOP if choice < mix.start + mix.stop else fmt.RESTART
        if self.ended and rand() < mix.stale:
            handle = self.random.choice(self.ended)
            port = self.route.setdefault(handle, port)
            return bench.send(port, opcode, owner, handle, self.duration())
        timer = self.pick_live()
        if timer is None:
            return bench.send(port, fmt.START, owner, 0, self.duration())
        owner = timer.owner
        if rand() < mix.foreign and len(self.owners) > 1:
            owner = self.random.choice([o for o in self.owners if o != timer.owner])
        if opcode == fmt.STOP:
            self.ended.append(timer.handle)
        # Every command on one handle goes to one port, so that port order is
        # the order in which they take effect.
        port = self.route.setdefault(timer.handle, port)
        return bench.send(port, opcode, owner, timer.handle, self.duration(),
                          self.random.getrandbits(12))

    async def run(self, commands, rate=None):
        """Send commands; rate limits to one command per rate cycles."""
        bench = self.bench
        edge = RisingEdge(bench.dut.clk)
        next_consume = bench.cycle + self.consume_every
        budget = 0.0
        while self.sent < commands:
            await edge
            if rate:
                budget = min(budget + 1.0 / rate, 8.0)
            for port in self.ports:
                if self.sent >= commands:
                    break
                if rate and budget < 1.0:
                    break
                if bench.streams.queued(port) < self.depth:
                    self.one(port)
                    self.sent += 1
                    budget -= 1.0
            if bench.cycle >= next_consume:
                next_consume = bench.cycle + self.consume_every
                await bench.consume_all()


async def start_many(bench, count, owner=0, duration=100_000, ports=None, tag=None,
                     spread=0):
    """START count timers and wait for every answer."""
    ports = ports if ports is not None else list(range(bench.geo.ports))
    mask = bench.model.owners[owner].port_mask
    ports = [port for port in ports if (mask >> port) & 1] or ports
    sent = 0
    while sent < count:
        for port in ports:
            if sent < count and bench.streams.queued(port) < 4:
                extra = bench.random.randrange(spread) if spread else 0
                bench.send(port, fmt.START, owner, 0, duration + extra,
                           bench.random.getrandbits(12) if tag is None else tag)
                sent += 1
        await ClockCycles(bench.dut.clk, 1)
    await bench.drain()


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


# ----------------------------------------------------------------------------
# Measured traffic
# ----------------------------------------------------------------------------

class HotBlocks:
    """Leaf blocks of the latest STARTs, as many as the cache holds."""

    def __init__(self, bench, count):
        self.bench = bench
        self.count = count
        self.blocks = []
        latest = sorted(bench.model.live.values(), key=lambda timer: timer.created_cycle)
        for timer in latest[-4 * bench.geo.d:]:
            self.landed(timer.handle)

    def landed(self, handle):
        block = fmt.handle_slot(handle) // self.bench.geo.d
        if block in self.blocks:
            self.blocks.remove(block)
        self.blocks.insert(0, block)
        del self.blocks[self.count:]

    def timers(self):
        model = self.bench.model
        d = self.bench.geo.d
        for block in self.blocks:
            for slot in range(block * d, block * d + d):
                timer = model.timers.get(model.slot_handle.get(slot))
                if timer is not None and timer.state == "live":
                    yield timer


@dataclass
class Window:
    """What was answered between two response counts."""

    first: int
    last: int
    start_cycle: int = None
    end_cycle: int = None
    start_reads: int = 0
    end_reads: int = 0
    statuses: dict = None
    starved: int = 0

    @property
    def commands(self):
        return self.last - self.first

    @property
    def cycles(self):
        return self.end_cycle - self.start_cycle

    @property
    def per_command(self):
        return self.cycles / self.commands

    @property
    def fills(self):
        return (self.end_reads - self.start_reads) / self.commands

    def status_mix(self):
        parts = []
        for opcode in (fmt.RESTART, fmt.START, fmt.STOP):
            seen = sorted((status, count) for (op, status), count in self.statuses.items()
                          if op == opcode)
            text = " ".join(f"{fmt.STATUS_NAMES.get(status, status)} {count}"
                            for status, count in seen)
            parts.append(f"{fmt.OPCODE_NAMES[opcode]} {text or 'none'}")
        return ", ".join(parts)


class LiveTraffic:
    """RESTART, START and STOP in exact shares, every STOP and RESTART aimed
    at a live timer that has no STOP in flight.

    Shares are dealt from a shuffled deck of ten. A card whose target cannot
    be sent on any port with room is held, and the cycles spent holding are
    counted. A hot card held for HOLD_LIMIT cycles is aimed at any live timer
    instead, so that an emptied hot set cannot stop the STARTs that refill
    it. A STOP or RESTART card still held after STALL_LIMIT cycles, when no
    live timer is eligible (every one overdue, inside the guard or with a
    STOP in flight), is replaced by a START, so that the run cannot stop
    while the block catches up with its expiries. Commands on one handle
    stay on one port while any is in flight, so that they take effect in
    port order.
    """

    HOLD_LIMIT = 64
    STALL_LIMIT = 1024

    def __init__(self, bench, durations, shares=(4, 3, 3), hot=None, hot_shares=(0.0, 0.0),
                 depth=4, guard_ticks=0):
        self.bench = bench
        self.random = bench.random
        self.durations = durations
        self.shares = shares
        self.hot = hot
        self.hot_shares = dict(zip((fmt.RESTART, fmt.STOP), hot_shares))
        self.depth = depth
        self.guard_ticks = guard_ticks
        self.deck = []
        self.card = None
        self.flight = {}
        self.sent = {}
        self.answered = 0
        self.held = 0
        self.waited = 0
        self.reaimed = 0
        self.replaced = 0
        self.deferred = 0
        self.again = False
        self.window = None
        self.stopped = False
        self.avoid = set()
        bench.response_listeners.append(self._answered)

    # ------------------------------------------------------------------------
    # Cards and targets
    # ------------------------------------------------------------------------

    def _shuffle(self):
        restart, start, stop = self.shares
        self.deck = [fmt.RESTART] * restart + [fmt.START] * start + [fmt.STOP] * stop
        self.random.shuffle(self.deck)

    def _deal(self):
        if not self.deck:
            self._shuffle()
        opcode = self.deck.pop()
        self.again = isinstance(opcode, tuple)
        if self.again:
            opcode = opcode[0]
        hot = self.random.random() < self.hot_shares.get(opcode, 0.0)
        return opcode, hot

    def _reaim(self, card):
        """A hot card held too long goes to any live timer."""
        self.reaimed += 1
        return card[0], False

    def _defer(self, card):
        """Put a held card back at the bottom of the deck, so that the
        shares stay exact and the cards above it go first."""
        if not self.deck:
            self._shuffle()
        self.deck.insert(0, (card[0],))
        self.deferred += 1
        return None

    def stop(self):
        """End an open-ended run at the next cycle."""
        self.stopped = True

    def _eligible(self, timer, port):
        if self.avoid and timer.slot // self.bench.geo.d in self.avoid:
            return False
        state = self.flight.get(timer.handle)
        if state is not None and (state[2] or state[0] != port):
            return False
        if self.guard_ticks:
            _, now_hi = self.bench.time.now_range(self.bench.cycle)
            if fmt.serial_diff(timer.dl_lo, now_hi) <= self.guard_ticks:
                return False
        return True

    def _target(self, hot, port):
        if hot:
            timers = [timer for timer in self.hot.timers() if self._eligible(timer, port)]
            return self.random.choice(timers) if timers else None
        live = self.bench.model.live
        for _ in range(32):
            if not live:
                return None
            timer = live.peekitem(self.random.randrange(len(live)))[1]
            if self._eligible(timer, port):
                return timer
        return None

    def _send(self, port, card):
        bench = self.bench
        opcode, hot = card
        duration = self.random.randint(*self.durations)
        if opcode == fmt.START:
            owner = self.random.randrange(bench.geo.owners)
            cmd = bench.send(port, fmt.START, owner, 0, duration, self.random.getrandbits(12))
            self.sent[(port, cmd.cookie)] = None
            return True
        timer = self._target(hot, port)
        if timer is None:
            return False
        cmd = bench.send(port, opcode, timer.owner, timer.handle, duration)
        state = self.flight.setdefault(timer.handle, [port, 0, False])
        state[1] += 1
        state[2] = state[2] or opcode == fmt.STOP
        self.sent[(port, cmd.cookie)] = timer.handle
        return True

    # ------------------------------------------------------------------------
    # Responses and the measured window
    # ------------------------------------------------------------------------

    def _answered(self, port, cmd, rsp, accepted, cycle):
        if (port, cmd.cookie) not in self.sent:
            return
        handle = self.sent.pop((port, cmd.cookie))
        if handle is not None:
            state = self.flight[handle]
            state[1] -= 1
            if not state[1]:
                del self.flight[handle]
        elif rsp.status == fmt.OK and self.hot is not None:
            self.hot.landed(rsp.handle)
        self.answered += 1
        window = self.window
        if window is None:
            return
        if self.answered == window.first:
            window.start_cycle = cycle
            window.start_reads = self.bench.memory.counts["reads"]
        elif window.first < self.answered <= window.last:
            key = (cmd.opcode, rsp.status)
            window.statuses[key] = window.statuses.get(key, 0) + 1
            if self.answered == window.last:
                window.end_cycle = cycle
                window.end_reads = self.bench.memory.counts["reads"]

    async def run(self, warmup, measured, rate=None):
        """Offer traffic until measured commands after warmup are answered.

        With rate, at most one command per rate cycles is offered.
        """
        bench = self.bench
        self.window = Window(first=self.answered + warmup,
                             last=self.answered + warmup + measured, statuses={})
        edge = RisingEdge(bench.dut.clk)
        ports = list(range(bench.geo.ports))
        budget = 0.0
        window = self.window
        while window.end_cycle is None and not self.stopped:
            await edge
            if window.start_cycle is not None and not bench.streams.queued():
                if int(bench.dut.s_cmd_tready.value):
                    window.starved += 1
            if rate:
                budget = min(budget + 1.0 / rate, 1.0)
            room = [port for port in ports if bench.streams.queued(port) < self.depth]
            self.random.shuffle(room)
            for port in room:
                if rate and budget < 1.0:
                    break
                if self.card is None:
                    self.card = self._deal()
                if self._send(port, self.card):
                    self.card = None
                    self.waited = 0
                    budget -= 1.0
            if self.card is not None and room:
                self.held += 1
                self.waited += 1
                if self.card[1] and self.waited >= self.HOLD_LIMIT:
                    self.card = self._reaim(self.card)
                    if self.card is None:
                        self.waited = 0
                elif self.waited >= self.STALL_LIMIT:
                    self.card = (fmt.START, False)
                    self.replaced += 1
        await bench.drain()
        bench.response_listeners.remove(self._answered)
        return self.window


# ----------------------------------------------------------------------------
# Hit-rate steering
# ----------------------------------------------------------------------------

class ResidentHotBlocks(HotBlocks):
    """Blocks held in the cache, those of the latest STARTs first. A block
    counts as held from its read on the memory port until its writeback,
    and only the latest CACHE_BLOCKS reads are kept, because a clean victim
    leaves without a write."""

    def __init__(self, bench, count):
        super().__init__(bench, count)
        self.resident = []
        self.reads = 0
        memory = bench.memory
        self.chained = (memory.on_read, memory.on_write)
        memory.on_read = self._read
        memory.on_write = self._write

    def close(self):
        self.bench.memory.on_read, self.bench.memory.on_write = self.chained

    def _block(self, address):
        geo = self.bench.geo
        offset = address - LEAF_BASE
        if 0 <= offset < geo.leaf_bytes:
            return offset // geo.block_bytes
        return None

    def _read(self, burst):
        self.chained[0](burst)
        block = self._block(burst.addr)
        if block is None:
            return
        self.reads += 1
        if block in self.resident:
            self.resident.remove(block)
        self.resident.insert(0, block)
        del self.resident[self.bench.geo.cache_blocks:]

    def _write(self, burst):
        self.chained[1](burst)
        block = self._block(burst.addr)
        if block in self.resident:
            self.resident.remove(block)

    def _timers(self, blocks):
        model = self.bench.model
        d = self.bench.geo.d
        for block in blocks:
            for slot in range(block * d, block * d + d):
                timer = model.timers.get(model.slot_handle.get(slot))
                if timer is not None and timer.state == "live":
                    yield timer

    def groups(self):
        """Held blocks of the latest STARTs, then the other held blocks, one
        fewer in all than the cache holds. The way left over takes the
        fills, so that a miss need not evict a block that traffic is aimed
        at."""
        latest = [block for block in self.blocks if block in self.resident]
        others = [block for block in self.resident if block not in latest]
        aimed = (latest + others)[:self.bench.geo.cache_blocks - 1]
        return [list(self._timers([block for block in latest if block in aimed])),
                list(self._timers([block for block in others if block in aimed]))]

    def timers(self):
        for group in self.groups():
            yield from group

    def held_timers(self):
        return list(self._timers(self.resident))


# mark of a hot card sent to any held block
WIDE = "wide"


class SteeredTraffic(LiveTraffic):
    """The 40/30/30 traffic with its STOPs and RESTARTs aimed at blocks that
    the cache holds, and some RESTARTs aimed at any live timer, so that the
    window runs at the hit rate that the target names whatever the seed.

    The cold RESTARTs are planned over the rest of the window. The reads
    still to come are forecast as one for each cold card in flight, and
    for every other command in flight or still to be offered, the reads per
    command of the other commands answered so far, whose misses include the
    held blocks that cold fills evict. Whatever the forecast leaves short of
    the miss share is spread over the RESTARTs still to be dealt. A hot card
    that finds no target for HOLD_LIMIT cycles goes to any block that the
    bench takes as held, the way left for fills included, and after twice
    that to any live timer. Either step is taken only while the forecast is
    short of the miss share, or for a card that was put back before.
    Otherwise the card is put back under the deck, because a card sent cold
    then would push the window past its share with no planned RESTART left
    to give up."""

    HOLD_LIMIT = 16

    def __init__(self, bench, durations, miss_share):
        self.resident = ResidentHotBlocks(bench, bench.geo.cache_blocks)
        super().__init__(bench, durations, hot=self.resident, hot_shares=(1.0, 1.0))
        self.miss_share = miss_share
        self.offered = 0
        self.base = None
        self.cold = 0
        self.cold_reaimed = 0
        self.widened = 0
        self.cold_flight = set()
        self.cold_answered = 0
        self.hot_answered = 0

    def _cold_share(self):
        """Chance that the next RESTART is aimed at any live timer."""
        window = self.window
        if self.base is None:
            if window is None or window.start_cycle is None:
                return 0.0
            self.base = (self.resident.reads, self.offered)
            self.cold_answered = self.hot_answered = 0
        reads = self.resident.reads - self.base[0]
        offered = self.offered - self.base[1]
        # half the share until enough answers are in
        rate = self.miss_share / 2
        if self.hot_answered >= 64:
            rate = max(0.0, reads - self.cold_answered) / self.hot_answered
        remaining = max(window.commands - offered, 1)
        hot_flight = len(self.sent) - len(self.cold_flight)
        forecast = reads + len(self.cold_flight) + rate * (hot_flight + remaining)
        short = self.miss_share * (offered + remaining) - forecast
        restarts = remaining * self.shares[0] / sum(self.shares)
        return min(max(short / max(restarts, 1.0), 0.0), 1.0)

    def _deal(self):
        opcode, hot = super()._deal()
        if opcode == fmt.RESTART and self.random.random() < self._cold_share():
            self.cold += 1
            return opcode, False
        return opcode, hot

    def _reaim(self, card):
        opcode, hot = card
        if hot == WIDE and self.waited < 2 * self.HOLD_LIMIT:
            return card
        # The warm-up finds no held blocks yet and must be let miss. A card
        # is put back once only, because the held blocks can stay without
        # a free target for as long as the commands in flight cover them.
        if self.base is not None and not self.again and self._cold_share() <= 0.0:
            return self._defer(card)
        if hot != WIDE:
            self.widened += 1
            self.reaimed += 1
            return opcode, WIDE
        self.cold_reaimed += 1
        return opcode, False

    def _target(self, hot, port):
        if not hot:
            return super()._target(hot, port)
        groups = self.resident.groups() if hot != WIDE else [self.resident.held_timers()]
        for group in groups:
            timers = [timer for timer in group if self._eligible(timer, port)]
            if timers:
                return self.random.choice(timers)
        return None

    def _send(self, port, card):
        sent = super()._send(port, card)
        self.offered += int(sent)
        if sent and card[0] != fmt.START and not card[1]:
            self.cold_flight.add((port, self.bench.cookie))
        return sent

    def _answered(self, port, cmd, rsp, accepted, cycle):
        key = (port, cmd.cookie)
        if key in self.sent and self.base is not None:
            if key in self.cold_flight:
                self.cold_answered += 1
            else:
                self.hot_answered += 1
        self.cold_flight.discard(key)
        super()._answered(port, cmd, rsp, accepted, cycle)


# ----------------------------------------------------------------------------
# Memory port records
# ----------------------------------------------------------------------------

class ReadLog:
    """Start and data cycles of every leaf block read on the memory port."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = {}
        memory = bench.memory
        self.chained = (memory.on_read, memory.on_rresp)
        memory.on_read = self._read
        memory.on_rresp = self._rresp

    def close(self):
        self.bench.memory.on_read, self.bench.memory.on_rresp = self.chained

    def _block(self, burst):
        geo = self.bench.geo
        offset = burst.addr - LEAF_BASE
        return offset // geo.block_bytes if 0 <= offset < geo.leaf_bytes else None

    def _read(self, burst):
        self.chained[0](burst)
        block = self._block(burst)
        if block is not None:
            self.reads.setdefault(block, []).append([burst.cycle, None])

    def _rresp(self, burst, cycle):
        self.chained[1](burst, cycle)
        block = self._block(burst)
        for read in reversed(self.reads.get(block, [])):
            if read[0] == burst.cycle and read[1] is None:
                read[1] = cycle
                break

    def started(self, block, first, last):
        """Whether a read of block started inside [first, last]."""
        return any(first <= read[0] <= last for read in self.reads.get(block, []))

    def latest_before(self, block, cycle):
        found = None
        for read in self.reads.get(block, []):
            if read[0] < cycle:
                found = read
        return found
