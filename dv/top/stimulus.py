# ============================================================================
# stimulus.py
# Command traffic generators for the top-level tests
# ============================================================================

from collections import deque
from dataclasses import dataclass

from cocotb.triggers import ClockCycles, RisingEdge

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
